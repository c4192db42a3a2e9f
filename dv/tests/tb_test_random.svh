// random loads, stores and evictions over a pool mixing shared, private and conflicting lines
class tb_test_random extends tb_test;
  int unsigned cycles = 20000;
  int unsigned shared_lines = 16;
  int unsigned private_lines = 24;
  int unsigned conflict_lines = 24;
  int unsigned wide_lines = 0;
  int unsigned conflict_sets = 1;
  int unsigned write_stall_max = 0;
  int unsigned read_stall_max = 0;
  bit migration = 1;
  int unsigned inject_period = 0;
  int unsigned stall_parity_period = 0;
  int unsigned resets = 0;
  int unsigned placement_period = 0;
  bit stalls = 0;

  // bank of the conflict set of each bankset
  int unsigned conflict_banks[int unsigned];

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    int unsigned value;
    if ($value$plusargs("cycles=%d", value)) cycles = value;
    if ($value$plusargs("shared=%d", value)) shared_lines = value;
    if ($value$plusargs("private=%d", value)) private_lines = value;
    if ($value$plusargs("conflict=%d", value)) conflict_lines = value;
    if ($value$plusargs("wide=%d", value)) wide_lines = value;
    if ($value$plusargs("conflict_sets=%d", value)) conflict_sets = value;
    if ($value$plusargs("write_stalls=%d", value)) write_stall_max = value;
    if ($value$plusargs("read_stalls=%d", value)) read_stall_max = value;
    if ($value$plusargs("l1_lines=%d", value)) cfg.l1_lines = value;
    if ($value$plusargs("issue=%d", value)) cfg.issue_percent = value;
    if ($value$plusargs("read_errors=%d", value)) cfg.read_error_permille = value;
    if ($value$plusargs("write_errors=%d", value)) cfg.write_error_permille = value;
    if ($value$plusargs("latency_max=%d", value)) cfg.mem_latency_max = value;
    if ($value$plusargs("migration=%d", value)) migration = value != 0;
    if ($value$plusargs("inject=%d", value)) inject_period = value;
    if ($value$plusargs("stall_parity=%d", value)) stall_parity_period = value;
    if ($value$plusargs("resets=%d", value)) resets = value;
    if ($value$plusargs("placement_switch=%d", value)) placement_period = value;
    if ($test$plusargs("stalls")) stalls = 1;
    if ($test$plusargs("backpressure")) cfg.backpressure();
  endfunction

  // Correctable data errors and tag parity errors are armed in random banks. Uncorrectable data
  // errors are left to the directed tests, because an L1 may keep a clean copy of a line whose
  // L2 copy a Downgrade's data write has just poisoned.
  task inject(tb_rng rng);
    int unsigned bank;
    int unsigned bankset;
    int unsigned bit_index;
    bit parity;
    bank = rng.range(0, cfg.num_cores);
    bankset = rng.range(0, cfg.num_banksets - 1);
    parity = rng.chance(50);
    bit_index = rng.range(0, parity ? 30 : 511);
    if (cfg.trace) begin
      tb_note($sformatf(
              "arm %s bit %0d in bank %0d of bankset %0d",
              parity ? "tag parity flip" : "data flip",
              bit_index,
              bank,
              bankset
              ));
    end
    arm_injection(parity ? 2 : 0, bit_index, bank, bankset);
  endtask

  // While a port holds its write responses, victims fill every write-back credit but the one that
  // each locator keeps for parity evictions. A tag parity flip armed in a bankset of that port
  // leads to a parity eviction, which takes the kept credit. Every bankset of the port is armed,
  // because the last entry of a port shared by two locators needs a parity eviction in each. The
  // conflict bank of a bankset is chosen half of the time, because its set sees a victim choice
  // at every fill.
  task stall_parity(tb_rng rng);
    for (int unsigned port = 0; port < MEM_PORTS; port++) begin
      if (!env.memories[port].write_stalls.response_held &&
          !env.memories[port].hold_responses) begin
        continue;
      end
      for (int unsigned bankset = port; bankset < cfg.num_banksets; bankset += MEM_PORTS) begin
        int unsigned bank;
        bank = rng.range(0, cfg.num_cores);
        if (conflict_banks.exists(bankset) && rng.chance(50)) bank = conflict_banks[bankset];
        if (cfg.trace) begin
          tb_note($sformatf(
                  "arm tag parity flip in bank %0d of bankset %0d while port %0d holds B",
                  bank,
                  bankset,
                  port
                  ));
        end
        arm_injection(2, rng.range(0, 30), bank, bankset);
      end
    end
  endtask

  // stretches of full write-back buffers and stalled response channels
  task stall(tb_rng rng);
    int unsigned port;
    int unsigned core;
    port = rng.range(0, MEM_PORTS - 1);
    core = rng.range(0, cfg.num_cores - 1);
    if (rng.chance(50)) env.memories[port].hold_writes = 1'b1;
    else env.memories[port].hold_responses = 1'b1;
    agent(core).hold_responses = 1'b1;
    env.wait_cycles(rng.range(100, 600));
    env.memories[port].hold_writes = 1'b0;
    env.memories[port].hold_responses = 1'b0;
    agent(core).hold_responses = 1'b0;
  endtask

  // Lines that share one set of one bank, so that fills choose valid victims. Further sets go to
  // the next banksets in turn, so that write-backs reach both memory ports.
  function void conflict_pool(ref tb_addr_t pool[$], input int unsigned count);
    int unsigned set;
    int unsigned set_index;
    int unsigned bank;
    int unsigned start;
    tb_rng rng;
    rng = new(cfg.seed, 64'h300);
    for (int unsigned group = 0; group < conflict_sets; group++) begin
      int unsigned drawn;
      drawn = rng.range(0, cfg.num_banksets - 1);
      set = group == 0 ? drawn : (set + 1) % cfg.num_banksets;
      set_index = rng.range(0, cfg.bank_kb - 1);
      bank = rng.range(0, cfg.num_cores);
      start = rng.range(1, 1000);
      if (count != 0) conflict_banks[set] = bank;
      for (int unsigned index = 0; index < count; index++) begin
        tb_addr_t addr;
        addr = geometry.find_line(set, set_index, bank, start);
        pool.push_back(addr);
        start = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
      end
    end
  endfunction

  task body();
    tb_addr_t shared[$];
    tb_addr_t conflict[$];
    tb_rng rng;
    tb_rng parity_rng;
    tb_rng placement_rng;
    int unsigned placement_switches;
    rng = new(cfg.seed, 64'h301);
    parity_rng = new(cfg.seed, 64'h302);
    placement_rng = new(cfg.seed, 64'h303);
    placement_switches = 0;
    if (!migration) disable_migration();
    foreach (env.memories[port]) begin
      env.memories[port].write_stalls.max_cycles = write_stall_max;
      env.memories[port].read_stalls.max_cycles  = read_stall_max;
    end
    fill_pool(shared, 34'h0_0100_0000 + tb_addr_t'(rng.range(0, 1 << 20)), shared_lines);
    conflict_pool(conflict, conflict_lines);
    foreach (env.agents[core]) begin
      tb_addr_t base;
      base = 34'h1_0000_0000 + (tb_addr_t'(core) << 24) + tb_addr_t'(rng.range(0, 1 << 16));
      env.agents[core].pool = shared;
      foreach (conflict[index]) env.agents[core].pool.push_back(conflict[index]);
      fill_pool(env.agents[core].pool, base, private_lines);
      fill_pool(env.agents[core].pool, 34'h2_0000_0000 + tb_addr_t'(rng.range(0, 1 << 20)),
                wide_lines, 7);
    end
    env.random_traffic(1);
    begin
      longint unsigned start;
      longint unsigned reset_at[$];
      start = tb_cycle;
      for (int index = 0; index < resets; index++) begin
        reset_at.push_back(start + 64'(rng.range(cycles / 4, cycles - cycles / 4)));
      end
      reset_at.sort();
      while (tb_cycle < start + 64'(cycles)) begin
        env.wait_cycles(100);
        if (inject_period != 0 && rng.range(0, inject_period / 100) == 0) inject(rng);
        if (stall_parity_period != 0 && parity_rng.range(0, stall_parity_period / 100) == 0) begin
          stall_parity(parity_rng);
        end
        if (stalls && rng.chance(5)) stall(rng);
        if (placement_period != 0 && placement_rng.range(0, placement_period / 100) == 0) begin
          env.set_placement(!geometry.placement_static);
          placement_switches++;
        end
        if (reset_at.size() != 0 && tb_cycle >= reset_at[0]) begin
          void'(reset_at.pop_front());
          tb_note($sformatf("reset with %0d requests outstanding", env.scoreboard.total_pending()));
          env.coverage.hit("reset.traffic");
          env.reset(rng.range(1, 8));
          env.wait_init();
          if (!migration) disable_migration();
          env.random_traffic(1);
        end
      end
    end
    if (placement_period != 0) begin
      tb_note($sformatf("placement policy changed %0d times under traffic", placement_switches));
      expect_at_end(placement_switches != 0, "the placement policy never changed");
    end
    foreach (env.memories[port]) begin
      env.memories[port].write_stalls.max_cycles = 0;
      env.memories[port].read_stalls.max_cycles  = 0;
    end
    env.drain();
    env.read_back();
  endtask
endclass
