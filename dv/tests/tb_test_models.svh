// The counterexamples of the protocol models, replayed at the top level. Each test drives the
// sequence of its counterexample as far as the ports allow and sweeps the timing of the racing
// step, so that the race window is crossed in several rounds.

// fill ids: misses and victims in one hub set while the responses of the requesting cores stall
class tb_test_model_fill_id extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 4;
    cfg.l1_lines = 8;
  endfunction

  task body();
    tb_addr_t lines[$];
    disable_migration();
    set_lines(lines, 1 % cfg.num_banksets, 17 % cfg.bank_kb, cfg.num_cores, 700, WAYS + 6);
    for (int core = 1; core <= 2; core++) agent(core).pool = lines;
    env.random_traffic(1);
    for (int stretch = 0; stretch < 40; stretch++) begin
      agent(1).hold_responses = stretch % 2 == 0;
      agent(2).hold_responses = stretch % 4 < 2;
      env.wait_cycles(40 + (stretch % 5) * 20);
    end
    hold_responses(0);
    env.drain();
    env.read_back();
  endtask
endclass

// Model tests that start from a line in its user's yard. Each read keeps the line in the L1 until
// a migration that it may have started has committed, because an Evict that reaches the locator
// before the commit cancels the migration.
virtual class tb_test_model_yard_base extends tb_test;
  localparam int unsigned SETTLE_CYCLES = 400;

  function new(tb_env env);
    super.new(env);
  endfunction

  task place_in_yard(tb_addr_t addr, int unsigned core, int unsigned tries = 8);
    tb_op op;
    for (int attempt = 0; attempt < tries; attempt++) begin
      int unsigned commits;
      int unsigned waited;
      commits = env.ctrl.migration_commits;
      do_load(core, addr, op);
      if (op.last_request().served == SERVED_YARD) begin
        do_evict(core, addr, op);
        return;
      end
      waited = 0;
      while (env.ctrl.migration_commits == commits && waited < SETTLE_CYCLES) begin
        env.wait_cycles(1);
        waited++;
      end
      do_evict(core, addr, op);
    end
    tb_fail($sformatf("line %h is not served from the yard of core %0d after %0d private reads",
                      addr, core, tries));
  endtask
endclass

// victim_fence: a delayed hub probe of core 0 while its line leaves the yard of core 0 and is
// refilled into the hub
class tb_test_model_victim_fence extends tb_test_model_yard_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 8; round++) begin
      tb_addr_t target;
      tb_addr_t others[$];
      tb_op probe;
      tb_op op;
      int unsigned set;
      int unsigned set_index;
      set = round % cfg.num_banksets;
      set_index = (round * 5 + 9) % cfg.bank_kb;
      target = geometry.find_line(set, set_index, cfg.num_cores, 900 + round * 200);
      place_in_yard(target, 0);

      // lines of the yard of core 0 push the target out while core 0 asks for it
      set_lines(others, set, set_index, 0, 5000 + round * 200, WAYS);
      foreach (others[index]) begin
        void'(agent(1).load(others[index]));
        void'(agent(1).evict(others[index], TB_PREFER_EVICT));
      end
      env.wait_cycles(round * 6);
      probe = agent(0).load(target);
      env.wait_op(probe);
      env.wait_idle();
      do_evict(0, target, op);
    end
    env.read_back();
  endtask
endclass

// parity_fence: as victim_fence, with the line leaving the yard by a parity eviction
class tb_test_model_parity_fence extends tb_test_model_yard_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 8; round++) begin
      tb_addr_t target;
      tb_op probe;
      tb_op racer;
      tb_op op;
      int unsigned set;
      set = round % cfg.num_banksets;
      target = geometry.find_line(set, (round * 3 + 2) % cfg.bank_kb, cfg.num_cores,
                                  1200 + round * 200);
      arm_injection(2, round % 8, 0, set);
      place_in_yard(target, 0);
      racer = agent(1).load(target);
      env.wait_cycles(round * 3);
      probe = agent(0).load(target);
      env.wait_op(probe);
      env.wait_op(racer);
      env.wait_idle();
      do_evict(0, target, op);
      do_evict(1, target, op);
    end
    env.read_back();
  endtask
endclass

// inv_ordered: the ordered Invalidate of a parity eviction meets requests of the holder and of
// other cores to the same line. A tag error can only be injected when the line is installed, and
// its first lookup finds it, so no core can hold the line in S for an Upgrade at that point.
class tb_test_model_inv_ordered extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 8;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 12; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      tb_op op;
      int unsigned set;
      int unsigned bank;
      set = round % cfg.num_banksets;
      bank = (round % 2 == 0) ? cfg.num_cores : 1;
      addr = geometry.find_line(set, (round * 7 + 1) % cfg.bank_kb, bank, 1500 + round * 100);
      arm_injection(2, round % 5, bank, set);
      if (round % 3 == 0) do_load(0, addr, op);
      else do_store(0, addr, op);
      clear_error(ERROR_TAG_PARITY);

      // the holder lets the line go while the others ask for it
      case (round % 3)
        0: ops.push_back(agent(0).evict(addr, TB_PREFER_EVICT));
        1: ops.push_back(agent(0).evict(addr, TB_PREFER_WRITEBACK));
        default: ops.push_back(agent(0).load(addr));
      endcase
      env.wait_cycles(round % 4);
      ops.push_back(agent(1).load(addr));
      ops.push_back(agent(2).store(addr, TB_PREFER_READ_UNIQUE));
      wait_ops(ops);
      env.wait_idle();
      env.wait_cycles(4);
      expect_error(ERROR_TAG_PARITY, addr, "tag parity on a held line");
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// wb_credit: victims of every kind in one set while the write-back buffer is full, twice, so
// that a lost or doubled write-back credit shows as a hang or an overflow
class tb_test_model_wb_credit extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 40;
  endfunction

  // clean in the L2, dirty in the L2, E at core 0 written and unwritten, M at core 1
  task prepare(tb_addr_t lines[$], ref tb_addr_t written[$]);
    tb_op op;
    foreach (lines[index]) begin
      case (index % 5)
        0: make_resident(lines[index], 3);
        1: begin
          do_store(3, lines[index], op);
          do_evict(3, lines[index], op, TB_PREFER_WRITEBACK);
          written.push_back(lines[index]);
        end
        2: begin
          do_load(0, lines[index], op);
          do_store(0, lines[index], op);
          written.push_back(lines[index]);
        end
        3: do_load(0, lines[index], op);
        default: begin
          do_store(1, lines[index], op);
          written.push_back(lines[index]);
        end
      endcase
    end
  endtask

  task body();
    disable_migration();
    for (int round = 0; round < 4; round++) begin
      tb_addr_t written[$];
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned port;
      set = round % cfg.num_banksets;
      set_index = (round * 13 + 4) % cfg.bank_kb;
      bank = (round % 2 == 0) ? 2 % cfg.num_cores : cfg.num_cores;
      for (int offset = 0; offset < 2; offset++) begin
        tb_addr_t lines[$];
        set_lines(lines, set, (set_index + offset) % cfg.bank_kb, bank, 2000 + round * 300, WAYS);
        prepare(lines, written);
      end
      port = geometry.mem_port(written[0]);

      // the writes wait for AWREADY in even rounds and for their B responses in odd rounds
      if (round % 2 == 0) env.memories[port].hold_writes = 1'b1;
      else env.memories[port].hold_responses = 1'b1;
      for (int offset = 0; offset < 2; offset++) begin
        fill_set(set, (set_index + offset) % cfg.bank_kb, bank, 6000 + round * 300, WAYS + 4, 2);
      end
      env.wait_cycles(2000);
      env.memories[port].hold_writes = 1'b0;
      env.memories[port].hold_responses = 1'b0;
      env.wait_idle();

      // the block may still hold write-backs in its buffer when the ports fall idle
      foreach (written[index]) begin
        int unsigned waited;
        waited = 0;
        while (writes_of(written[index]) == 0 && waited < 5000) begin
          env.wait_cycles(1);
          waited++;
        end
        expect_true(writes_of(written[index]) != 0, $sformatf(
                    "line %h written by an L1 did not reach memory within 5000 cycles",
                    written[index]));
      end
    end
    env.read_back();
  endtask
endclass

// migration_fence: the yard probe of core 0 waits while its line moves from the hub into the yard
// of core 0
class tb_test_model_migration_fence extends tb_test_model_yard_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 8; round++) begin
      tb_addr_t target;
      tb_op ops[$];
      int unsigned set;
      set = round % cfg.num_banksets;
      target = geometry.find_line(set, (round * 9 + 6) % cfg.bank_kb, cfg.num_cores,
                                  2500 + round * 100);
      place_in_yard(target, 0);
      for (int access = 0; access < 6; access++) begin
        ops.push_back(agent(0).load(target));
        ops.push_back(agent(0).evict(target, TB_PREFER_EVICT));
      end
      env.wait_cycles(round * 2);
      ops.push_back(agent(1).load(target));
      wait_ops(ops);
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// release: sixteen lines move out of one hub set into empty yard ways, then fills target that set
class tb_test_model_release extends tb_test_model_yard_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 32;
  endfunction

  task body();
    tb_addr_t lines[$];
    tb_addr_t newcomers[$];
    tb_op ops[$];
    set_lines(lines, 0, 21 % cfg.bank_kb, cfg.num_cores, 3000, WAYS);
    foreach (lines[index]) make_resident(lines[index], 1);
    foreach (lines[index]) place_in_yard(lines[index], 0);
    set_lines(newcomers, 0, 21 % cfg.bank_kb, cfg.num_cores, 9000, WAYS);
    foreach (newcomers[index]) ops.push_back(agent(2).load(newcomers[index]));
    wait_ops(ops);
    env.drain();
    env.read_back();
  endtask
endclass

// park: a fill to a yard set whose ways are being locked by migrations into that yard
class tb_test_model_park extends tb_test_model_yard_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 32;
  endfunction

  task body();
    tb_addr_t movers[$];
    tb_addr_t residents[$];
    tb_op ops[$];
    set_lines(residents, 1 % cfg.num_banksets, 12, 0, 3500, WAYS);
    foreach (residents[index]) make_resident(residents[index], 1);
    set_lines(movers, 1 % cfg.num_banksets, 12, cfg.num_cores, 9500, 4);
    foreach (movers[index]) make_resident(movers[index], 1);
    place_in_yard(movers[0], 0);
    foreach (movers[index]) begin
      for (int access = 0; access < 4; access++) begin
        ops.push_back(agent(0).load(movers[index]));
        ops.push_back(agent(0).evict(movers[index], TB_PREFER_EVICT));
      end
    end
    ops.push_back(agent(2).load(geometry.find_line(1 % cfg.num_banksets, 12, 0, 20000)));
    wait_ops(ops);
    env.drain();
    env.read_back();
  endtask
endclass

// pulled_data: a WriteBack racing a parity eviction of its line and another core's ReadUnique;
// the later reads must see the newest value
class tb_test_model_pulled_data extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 8;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 12; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      tb_op op;
      int unsigned set;
      int unsigned bank;
      set = round % cfg.num_banksets;
      bank = (round % 2 == 0) ? cfg.num_cores : 0;
      addr = geometry.find_line(set, (round * 5 + 3) % cfg.bank_kb, bank, 4000 + round * 100);
      if (round % 3 != 2) arm_injection(2, round % 7, bank, set);
      do_store(0, addr, op);
      ops.push_back(agent(0).evict(addr, TB_PREFER_WRITEBACK));
      env.wait_cycles(round % 5);
      ops.push_back(agent(1).store(addr, TB_PREFER_READ_UNIQUE));
      wait_ops(ops);
      env.wait_idle();
      do_load(2, addr, op);
      do_load(3, addr, op);
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// parity_wait: the first lookups of a line installed with a bad tag come right behind its fill
class tb_test_model_parity_wait extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 0;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 12; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      int unsigned set;
      int unsigned bank;
      set = round % cfg.num_banksets;
      bank = (round % 2 == 0) ? cfg.num_cores : 2 % cfg.num_cores;
      addr = geometry.find_line(set, (round * 3 + 7) % cfg.bank_kb, bank, 4500 + round * 100);
      arm_injection(2, round % 9, bank, set);
      ops.push_back(agent(0).load(addr));
      env.wait_cycles(2 + round);
      for (int core = 1; core < cfg.num_cores; core++) begin
        if (core % 2 == 0) ops.push_back(agent(core).load(addr));
        else ops.push_back(agent(core).store(addr));
      end
      wait_ops(ops);
      env.wait_idle();
      env.wait_cycles(4);
      expect_error(ERROR_TAG_PARITY, addr, "tag parity found right after the fill");
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// wb_reserve: a parity eviction while misses hold every write-back credit and wait for ways of
// the set that holds the bad tag
class tb_test_model_wb_reserve extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 40;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 2; round++) begin
      tb_addr_t bad;
      tb_addr_t lines[$];
      tb_addr_t newcomers[$];
      tb_op ops[$];
      tb_op op;
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned port;
      set = round % cfg.num_banksets;
      set_index = (round * 17 + 8) % cfg.bank_kb;
      bank = (round % 2 == 0) ? 1 : cfg.num_cores;
      bad = geometry.find_line(set, set_index, bank, 5000 + round * 500);
      arm_injection(2, round % 6, bank, set);
      do_load(0, bad, op);

      // every other way dirty in the L2
      set_lines(lines, set, set_index, bank, 5100 + round * 500, WAYS - 1);
      foreach (lines[index]) begin
        do_store(1, lines[index], op);
        do_evict(1, lines[index], op, TB_PREFER_WRITEBACK);
      end

      // a dirty line in each of twelve other sets, pushed out by fills while the writes are held
      for (int other = 1; other <= 12; other++) begin
        tb_addr_t dirty[$];
        set_lines(dirty, set, (set_index + other) % cfg.bank_kb, bank, 5200 + round * 500, 1);
        do_store(3 % cfg.num_cores, dirty[0], op);
        do_evict(3 % cfg.num_cores, dirty[0], op, TB_PREFER_WRITEBACK);
      end
      port = geometry.mem_port(bad);
      env.memories[port].hold_writes = 1'b1;
      for (int other = 1; other <= 12; other++) begin
        fill_set(set, (set_index + other) % cfg.bank_kb, bank, 7000 + round * 500, WAYS + 1, 3);
      end

      // misses to the bad set and a lookup of the bad line
      set_lines(newcomers, set, set_index, bank, 8000 + round * 500, 4);
      foreach (newcomers[index]) ops.push_back(agent(2).load(newcomers[index]));
      ops.push_back(agent(0).evict(bad, TB_PREFER_EVICT));
      ops.push_back(agent(1).load(bad));
      env.wait_cycles(3000);
      env.memories[port].hold_writes = 1'b0;
      wait_ops(ops);
      env.wait_idle();
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// dir_bypass: every core hits lines of one set of one bank in the same cycle, so that the
// directory read of one request follows the write of the one before it
class tb_test_model_dir_bypass extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_rng rng;
    disable_migration();
    rng = new(cfg.seed, 64'h700);
    for (int round = 0; round < 12; round++) begin
      tb_addr_t lines[$];
      tb_op ops[$];
      int unsigned set;
      int unsigned bank;
      set = round % cfg.num_banksets;
      bank = (round % 3 == 0) ? cfg.num_cores : round % cfg.num_cores;
      set_lines(lines, set, (round * 3) % cfg.bank_kb, bank, 10000 + round * 40, 3);
      foreach (lines[index]) make_resident(lines[index], index % cfg.num_cores);
      for (int step = 0; step < 4; step++) begin
        foreach (env.agents[core]) begin
          tb_addr_t addr;
          addr = lines[rng.range(0, lines.size() - 1)];
          case (rng.range(0, 3))
            0, 1: ops.push_back(agent(core).load(addr));
            2: ops.push_back(agent(core).store(addr));
            default: ops.push_back(agent(core).evict(addr));
          endcase
        end
        wait_ops(ops);
      end
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// busy_ahead: owners hold their snoops, so that requests to their lines keep transactions open
// and fill the transaction table of one bank while more requests arrive
class tb_test_model_busy_ahead extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 6; round++) begin
      tb_addr_t lines[$];
      tb_op ops[$];
      tb_op op;
      int unsigned bank;
      int unsigned owners;
      bank = (round % 2 == 0) ? cfg.num_cores : 1;
      owners = cfg.num_cores / 2;
      for (int index = 0; index < 12; index++) begin
        lines.push_back(geometry.find_line(round % cfg.num_banksets, (index * 5) % cfg.bank_kb, bank,
                                           11000 + round * 500));
      end
      foreach (lines[index]) do_store(index % owners, lines[index], op);

      for (int core = 0; core < owners; core++) agent(core).hold_snoops = 1'b1;
      foreach (lines[index]) begin
        int unsigned core;
        core = owners + index % (cfg.num_cores - owners);
        if (index % 3 == 0) ops.push_back(agent(core).store(lines[index]));
        else ops.push_back(agent(core).load(lines[index]));
      end
      env.wait_cycles(200 + round * 50);
      for (int core = 0; core < owners; core++) agent(core).hold_snoops = 1'b0;
      wait_ops(ops);
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// table_bypass: lookups of a filled line and of its victim arrive as the fill completes and the
// locator writes its table
class tb_test_model_table_bypass extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 0;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 10; round++) begin
      tb_addr_t lines[$];
      tb_addr_t newcomer;
      tb_op ops[$];
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      set = round % cfg.num_banksets;
      set_index = (round * 7 + 2) % cfg.bank_kb;
      bank = (round % 2 == 0) ? cfg.num_cores : 3 % cfg.num_cores;
      set_lines(lines, set, set_index, bank, 13000 + round * 300, WAYS + 1);
      for (int index = 0; index < WAYS; index++) make_resident(lines[index], 1);
      newcomer = lines[WAYS];
      ops.push_back(agent(0).load(newcomer));
      env.wait_cycles(round * 3);
      for (int core = 1; core < cfg.num_cores; core++) begin
        if (core % 2 == 0) ops.push_back(agent(core).load(newcomer));
        else ops.push_back(agent(core).load(lines[0]));
      end
      wait_ops(ops);
      env.wait_idle();
      expect_true(reads_of(newcomer) == 1, $sformatf(
                  "line %h read %0d times from memory", newcomer, reads_of(newcomer)));
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// mshr_ahead: every core misses on one line in consecutive cycles, which must start one fill
class tb_test_model_mshr_ahead extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 24; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      addr = fresh_line(round % (cfg.num_cores + 1));
      foreach (env.agents[core]) begin
        if ((core + round) % 3 == 0) ops.push_back(agent(core).store(addr));
        else ops.push_back(agent(core).load(addr));
        if (round % 3 != 0) env.wait_cycles(round % 3);
      end
      wait_ops(ops);
      env.wait_idle();
      expect_true(reads_of(addr) == 1, $sformatf(
                  "line %h read %0d times from memory", addr, reads_of(addr)));
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
