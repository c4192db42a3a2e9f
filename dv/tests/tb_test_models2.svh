// The counterexamples of the migration, maintenance and pipeline rules of the protocol models,
// replayed at the top level as far as the ports allow, with the timing of the racing step swept.

// victim_nack: two migrations in opposite directions between the yards of cores 0 and 1 at one
// set index, while held snoops keep transactions open on ways of both sets
class tb_test_model_victim_nack extends tb_test_migration_base;
  localparam int unsigned BUSY_LINES = 4;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 32;
  endfunction

  task body();
    int unsigned starts;
    int unsigned ends;
    enable_migration();
    starts = env.ctrl.migration_starts;
    ends   = env.ctrl.migration_commits + env.ctrl.migration_cancels;
    for (int round = 0; round < 6; round++) begin
      tb_addr_t    movers    [2];
      tb_addr_t    busy      [$];
      tb_op        ops       [$];
      tb_op        op;
      cm_served_e  served;
      int unsigned set_index;
      set_index = (round * 11 + 5) % cfg.bank_kb;

      // the line static in the yard of core 0 is used by core 1, and the other way round
      for (int bank = 0; bank < 2; bank++) begin
        tb_addr_t lines[$];
        movers[bank] = geometry.find_line(0, set_index, bank, 20000 + round * 500);
        set_lines(lines, 0, set_index, bank, 20100 + round * 500, WAYS - 1);
        foreach (lines[index]) begin
          if (index < BUSY_LINES) begin
            do_store(2, lines[index], op);
            busy.push_back(lines[index]);
          end else begin
            make_resident(lines[index], 2);
          end
        end
      end
      touch(1, movers[0], served);
      touch(0, movers[1], served);
      for (int unsigned access = 1; access < THRESHOLD; access ++) begin
        touch(1, movers[0], served);
        touch(0, movers[1], served);
      end

      // transactions held open on both sets, then the accesses that raise both candidates
      env.agents[2].hold_snoops = 1'b1;
      foreach (busy[index]) ops.push_back(agent(3).load(busy[index]));
      env.wait_cycles(20);
      ops.push_back(agent(1).load(movers[0]));
      env.wait_cycles(round);
      ops.push_back(agent(0).load(movers[1]));
      env.wait_cycles(100 + round * 40);
      env.agents[2].hold_snoops = 1'b0;
      wait_ops(ops);
      env.wait_idle();
      env.wait_cycles(COMMIT_WAIT);

      // both lines must still be readable by every core
      for (int core = 0; core < 4; core++) begin
        do_load(core, movers[0], op);
        do_load(core, movers[1], op);
      end
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    tb_note($sformatf(
            "victim_nack: %0d migrations started, %0d committed or cancelled",
            env.ctrl.migration_starts - starts,
            env.ctrl.migration_commits + env.ctrl.migration_cancels - ends
            ));
    expect_at_end(env.ctrl.migration_starts - starts >= 2,
                  "victim_nack: fewer than two migrations started");
    env.read_back();
  endtask
endclass

// maint_fence and maint_lock: an invalidation or a clean of a line while its holder lets it go, a
// hub congested by other cores delays the holder's hub probe, and another core misses on the line
class tb_test_model_maint_race extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    disable_migration();
    enable_done_interrupt();
    for (int round = 0; round < 12; round++) begin
      tb_addr_t    addr;
      tb_addr_t    crowd     [$];
      tb_op        ops       [$];
      tb_op        op;
      int unsigned set;
      int unsigned set_index;
      int unsigned maint_op;
      set = round % cfg.num_banksets;
      set_index = (round * 7 + 3) % cfg.bank_kb;
      addr = geometry.find_line(set, set_index, (round % 2 == 0) ? 0 : cfg.num_cores,
                                30000 + round * 300);
      maint_op = (round % 3 == 2) ? MAINT_CLEAN : MAINT_CLEAN_INVALIDATE;

      // lines of the same hub sub-bank keep its queues busy
      for (int index = 0; index < 8; index++) begin
        crowd.push_back(
            geometry.find_line(
            set, (set_index + 4 * (index + 1)) % cfg.bank_kb, cfg.num_cores, 30100 + round * 300));
      end
      if (maint_op == MAINT_CLEAN) do_store(0, addr, op);
      else do_load(0, addr, op);
      foreach (crowd[index]) begin
        if (index % 2 == 0) ops.push_back(agent(2).load(crowd[index]));
        else ops.push_back(agent(3).store(crowd[index]));
      end

      // the holder lets the line go while the operation and a miss from core 1 arrive
      if (maint_op == MAINT_CLEAN) begin
        env.wait_cycles(round % 4);
        set_address(addr);
        start_operation(maint_op, MAINT_TARGET_ADDRESS);
        ops.push_back(agent(1).load(addr));
        wait_operation();
        expect_memory_current(addr, "clean of a line held in M");
      end else begin
        ops.push_back(agent(0).evict(addr, TB_PREFER_EVICT));
        env.wait_cycles(round % 4);
        set_address(addr);
        start_operation(maint_op, MAINT_TARGET_ADDRESS);
        env.wait_cycles(round % 3);
        ops.push_back(agent(1).load(addr));
        wait_operation();
      end
      wait_ops(ops);
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// maint_wait: a miss that evicts a dirty hub line and a clean of that line reach the locator
// close together, and memory must hold the line's data when the clean is done
class tb_test_model_maint_wait extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    disable_migration();
    enable_done_interrupt();
    for (int round = 0; round < 12; round++) begin
      tb_addr_t    lines     [$];
      tb_addr_t    newcomer;
      tb_op        miss;
      tb_op        op;
      int unsigned set;
      int unsigned set_index;
      set = round % cfg.num_banksets;
      set_index = (round * 5 + 2) % cfg.bank_kb;
      set_lines(lines, set, set_index, cfg.num_cores, 40000 + round * 300, WAYS + 1);
      newcomer = lines.pop_back();

      // the dirty line is filled first, so the pseudo-LRU victim is its way
      do_store(1, lines[0], op);
      do_evict(1, lines[0], op, TB_PREFER_WRITEBACK);
      for (int index = 1; index < WAYS; index++) make_resident(lines[index], 2);

      miss = agent(3).load(newcomer);
      env.wait_cycles(round);
      set_address(lines[0]);
      run_operation(MAINT_CLEAN, MAINT_TARGET_ADDRESS);
      expect_memory_current(lines[0], "clean of a line chosen as victim");
      env.wait_op(miss);
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// drop_behind: the transaction table of one hub sub-bank is full, and two cores send near probes
// to one busy line in the same cycle, so the second probe issues behind a rejected one
class tb_test_model_drop_behind extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 8; round++) begin
      tb_addr_t    lines[$];
      tb_op        ops  [$];
      tb_op        op;
      int unsigned set;
      set = round % cfg.num_banksets;
      for (int index = 0; index < 6 + round % 4; index++) begin
        lines.push_back(geometry.find_line(
                        set, (round + 4 * index) % cfg.bank_kb, cfg.num_cores, 50000 + round * 300
                        ));
      end
      foreach (lines[index]) do_store(0, lines[index], op);

      // each store of core 1 opens a transaction that waits for the held snoop of core 0
      env.agents[0].hold_snoops = 1'b1;
      foreach (lines[index]) ops.push_back(agent(1).store(lines[index]));
      env.wait_cycles(40 + round * 5);
      ops.push_back(agent(2).load(lines[0]));
      ops.push_back(agent(3).load(lines[0]));
      env.wait_cycles(round % 3);
      ops.push_back(agent(2).load(lines[lines.size()-1]));
      env.wait_cycles(200);
      env.agents[0].hold_snoops = 1'b0;
      wait_ops(ops);
      env.wait_idle();
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// victim_event: far requests for a line arrive at the locator cycle by cycle around the victim
// report that names it, and must wait and miss after its eviction
class tb_test_model_victim_event extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 0;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 16; round++) begin
      tb_addr_t    lines     [$];
      tb_addr_t    newcomer;
      tb_op        ops       [$];
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      set = round % cfg.num_banksets;
      set_index = (round * 3 + 11) % cfg.bank_kb;
      bank = (round % 2 == 0) ? cfg.num_cores : 2;
      set_lines(lines, set, set_index, bank, 60000 + round * 300, WAYS + 1);
      newcomer = lines.pop_back();
      foreach (lines[index]) make_resident(lines[index], 1);

      // the first line filled is the pseudo-LRU victim
      ops.push_back(agent(0).load(newcomer));
      env.wait_cycles(round / 2);
      ops.push_back(agent(1).load(lines[0]));
      if (round % 2 == 1) env.wait_cycles(1);
      ops.push_back(agent(3).store(lines[0]));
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
