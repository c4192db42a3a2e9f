// uncontended read hits in the own yard and in the hub, for every core
class tb_test_latency extends tb_test;
  localparam int unsigned YARD_TARGET = 10;
  localparam int unsigned HUB_TARGET = 14;

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  // The hub line is placed through the static policy, and every hit is timed with the run's own
  // policy, local placement unless +placement=static.
  task measure(int unsigned core, tb_addr_t addr, cm_served_e served, output int unsigned latency);
    tb_op op;
    tb_request request;
    if (served == SERVED_HUB) make_resident_static(addr, core);
    else make_resident(addr, core);
    env.wait_cycles(50);
    do_load(core, addr, op);
    request = op.last_request();
    expect_true(request.served == served, $sformatf(
                "core %0d line %h served from %s", core, addr, tb_served_name(request.served)));
    latency = int'(request.first_beat_cycle - request.accept_cycle);
    do_evict(core, addr, op);
  endtask

  task body();
    int unsigned worst_yard;
    int unsigned worst_hub;
    disable_migration();
    worst_yard = 0;
    worst_hub  = 0;
    for (int core = 0; core < cfg.num_cores; core++) begin
      int unsigned yard;
      int unsigned hub;
      measure(core, fresh_line(core), SERVED_YARD, yard);
      measure(core, fresh_line(cfg.num_cores), SERVED_HUB, hub);
      $display("latency: core %0d yard hit %0d cycles, hub hit %0d cycles", core, yard, hub);
      if (yard > worst_yard) worst_yard = yard;
      if (hub > worst_hub) worst_hub = hub;
    end
    $display(
        "latency: worst yard hit %0d cycles (target %0d), worst hub hit %0d cycles (target %0d)",
        worst_yard, YARD_TARGET, worst_hub, HUB_TARGET);
    expect_at_end(worst_yard <= YARD_TARGET, "yard hit latency target missed");
    expect_at_end(worst_hub <= HUB_TARGET, "hub hit latency target missed");
  endtask
endclass

// every core streams misses over its own aligned region against a fixed 50-cycle memory, with
// full L1s, so that every miss also carries an Evict or a WriteBack
class tb_test_bandwidth extends tb_test;
  localparam int unsigned L1_LINES = 16;
  localparam int unsigned TARGET_PERCENT = 85;
  localparam real TARGET_LINES_PER_CYCLE = 0.85;
  int unsigned lines_per_core = 1500;
  int unsigned warmup = 1500;
  int unsigned window = 6000;
  longint unsigned window_start;
  bit missed;
  bit target = 1;

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.fixed_latency = 1;
    cfg.l1_lines = L1_LINES;
    cfg.max_outstanding = 64;
    target = length_arg("target", 1) != 0;
  endfunction

  // where a load spends its time, over the loads accepted inside the window
  function void report_loads(tb_op loads[$]);
    real waiting = 0.0;
    real serving = 0.0;
    int unsigned count = 0;
    foreach (loads[index]) begin
      tb_request request;
      request = loads[index].last_request();
      if (request == null || request.accept_cycle < window_start ||
          request.accept_cycle >= window_start + window) begin
        continue;
      end
      waiting += real'(request.accept_cycle - request.present_cycle);
      serving += real'(request.done_cycle - request.accept_cycle);
      count++;
    end
    if (count == 0) return;
    $display(
        "bandwidth: %0d loads accepted in the window, %0.1f cycles presented before accepted, %0.1f cycles accepted to done",
        count, waiting / real'(count), serving / real'(count));
  endfunction

  function real lines_per_cycle();
    real lines = 0.0;
    foreach (env.memories[port]) begin
      lines += real'(env.memories[port].window_beats) / real'(BEATS) /
          real'(env.memories[port].window_cycles);
    end
    return lines;
  endfunction

  task run_window();
    window_start = tb_cycle;
    foreach (env.memories[port]) env.memories[port].start_window();
    tb_lifetime::start(window);
    tb_steps::start(window);
    tb_load::start(window);
    env.wait_cycles(window);
    foreach (env.memories[port]) env.memories[port].stop_window();
    missed = 0;
    foreach (env.memories[port]) begin
      real occupancy;
      occupancy = 100.0 * real'(env.memories[port].window_beats) /
          real'(env.memories[port].window_cycles);
      $display("bandwidth: port %0d read data occupancy %0.1f%% over %0d cycles (target %0d%%)",
               port, occupancy, env.memories[port].window_cycles, TARGET_PERCENT);
      if (occupancy < real'(TARGET_PERCENT)) missed = 1;
    end
    foreach (env.agents[core]) begin
      expect_at_end(env.agents[core].op_queue.size() != 0 || env.agents[core].in_flight() != 0,
                    $sformatf("core %0d ran out of misses inside the window", core));
    end
  endtask

  function void report(tb_op loads[$]);
    tb_lifetime::report();
    tb_steps::report();
    report_loads(loads);
    tb_load::report(lines_per_cycle(), TARGET_LINES_PER_CYCLE);
  endfunction

  task body();
    tb_op loads[$];
    for (int core = 0; core < cfg.num_cores; core++) begin
      for (int unsigned index = 0; index < lines_per_core; index++) begin
        loads.push_back(agent(core).load((tb_addr_t'(core + 1) << 22) + tb_addr_t'(index)));
      end
    end
    env.wait_cycles(warmup);
    run_window();
    env.wait_idle(400000);
    report(loads);
    expect_at_end(!missed || !target, "memory bandwidth target missed");
  endtask
endclass

// The same streams over a few sets of every bankset, run until every bank set that takes fills
// is full of valid lines, so that every fill in the window evicts. Loads are queued a little
// ahead of each core, so that the stream ends with the window.
class tb_test_bandwidth_full extends tb_test_bandwidth;
  localparam int unsigned AHEAD = 96;
  localparam int unsigned IN_A_ROW = 512;
  int unsigned sets = 16;
  int unsigned preload_limit = 400000;
  int unsigned next_index[MAX_CORES];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    sets = length_arg("sets", sets);
    if (sets > cfg.bank_kb) sets = cfg.bank_kb;
  endfunction

  // consecutive lines over the first sets of every bankset, then the same sets with the next tag
  function tb_addr_t line(int unsigned core, int unsigned index);
    int unsigned row;
    row = sets * cfg.num_banksets;
    return (tb_addr_t'(core + 1) << 22) + tb_addr_t'(index % row) +
        (tb_addr_t'(index / row) * tb_addr_t'(cfg.bank_kb * cfg.num_banksets));
  endfunction

  function void feed(ref tb_op loads[$]);
    for (int core = 0; core < cfg.num_cores; core++) begin
      tb_l1_agent l1;
      l1 = agent(core);
      while (l1.op_queue.size() < AHEAD) begin
        loads.push_back(l1.load(line(core, next_index[core])));
        next_index[core]++;
      end
    end
  endfunction

  task body();
    tb_op loads[$];
    int unsigned waited;
    int unsigned fills;
    int unsigned evicting;
    bit full;
    if (cfg.num_banksets == 3) tb_fail("bandwidth_full needs a power-of-two bankset count");
    disable_migration();
    feed(loads);
    waited = 0;
    full   = tb_load::sets_full(WAYS, IN_A_ROW);
    while (!full) begin
      env.wait_cycles(16);
      feed(loads);
      waited += 16;
      if (waited > preload_limit) begin
        tb_load::fill_report();
        tb_fail($sformatf("bank sets not full after %0d cycles of streaming", waited));
      end
      full = tb_load::sets_full(WAYS, IN_A_ROW);
    end
    $display("bandwidth full: bank sets full after %0d cycles, %0d lines per core", waited,
             next_index[0]);
    fork
      run_window();
      while (tb_cycle < window_start + window || window_start == 0) begin
        env.wait_cycles(16);
        feed(loads);
      end
    join
    env.wait_idle(400000);
    report(loads);
    tb_load::fill_report();
    fills = tb_load::window_fills;
    evicting = tb_load::window_evicting;
    expect_at_end(fills != 0, "no fill allocated in the window");
    expect_at_end(evicting == fills, $sformatf(
                  "%0d of %0d fills in the window found an invalid victim", fills - evicting, fills
                  ));
    expect_true(
        tb_load::unmatched_reports == 0 && tb_load::doubled_commands == 0 &&
                tb_load::pending.size() == 0,
        "victim reports do not pair with their commands");
    expect_at_end(!missed || !target, "memory bandwidth target missed");
  endtask
endclass

// all cores send ReadUnique to one line at once
class tb_test_bounded_wait extends tb_test;
  localparam int unsigned BOUND = 600;
  bit migration = 0;

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    int unsigned value;
    if ($value$plusargs("migration=%d", value)) migration = value != 0;
  endfunction

  task body();
    int unsigned worst;
    if (!migration) disable_migration();
    worst = 0;
    for (int round = 0; round < 3; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      tb_op op;
      // an absent line, a line in the yard of core 0 and a modified line in the hub
      addr = fresh_line((round == 2) ? cfg.num_cores : 0);
      if (round == 1) make_resident(addr, 0);
      if (round == 2) begin
        make_resident_static(addr, 3);
        do_store(3, addr, op);
      end
      for (int core = 0; core < cfg.num_cores; core++) begin
        ops.push_back(agent(core).store(addr, TB_PREFER_READ_UNIQUE));
      end
      foreach (ops[index]) env.wait_op(ops[index]);
      env.wait_idle();
      foreach (ops[index]) begin
        foreach (ops[index].requests[attempt]) begin
          tb_request   request;
          int unsigned latency;
          request = ops[index].requests[attempt];
          latency = int'(request.done_cycle - request.accept_cycle);
          if (latency > worst) worst = latency;
          if (latency > BOUND) begin
            $display("bounded wait: %s took %0d cycles", request.describe(), latency);
          end
        end
      end
      env.drain();
    end
    if (migration) begin
      $display("bounded wait: migration enabled, %0d migrations committed",
               env.ctrl.migration_commits);
    end
    $display("bounded wait: worst ReadUnique completion %0d cycles with %0d cores (bound %0d)",
             worst, cfg.num_cores, BOUND);
    expect_at_end(worst <= BOUND, "bounded wait target missed");
    env.read_back();
  endtask
endclass

// back-to-back hits to one hub sub-bank
class tb_test_hub_throughput extends tb_test;
  localparam int unsigned LINES_PER_CORE = 16;

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.l1_lines = 2 * LINES_PER_CORE;
  endfunction

  function real steady_rate(tb_op ops[$]);
    longint unsigned done[$];
    int unsigned low;
    int unsigned high;
    foreach (ops[index]) done.push_back(ops[index].last_request().done_cycle);
    done.sort();
    low  = done.size() / 8;
    high = done.size() - 1 - done.size() / 8;
    return real'(high - low) / real'(done[high] - done[low]);
  endfunction

  task body();
    tb_addr_t lines[MAX_CORES][$];
    tb_op evicts[$];
    tb_op loads[$];
    real evict_rate;
    real load_rate;
    disable_migration();
    // the lines are filled into the hub through the static policy
    env.set_placement(1'b1);
    for (int core = 0; core < cfg.num_cores; core++) begin
      while (lines[core].size() < LINES_PER_CORE) begin
        tb_addr_t addr;
        addr = fresh_line(cfg.num_cores);
        if (geometry.bankset(addr) == 1 && geometry.subbank(addr) == 2) begin
          lines[core].push_back(addr);
          void'(agent(core).load(addr));
        end
      end
    end
    env.wait_idle();
    env.set_placement(env.placement_static);
    env.wait_cycles(100);
    for (int core = 0; core < cfg.num_cores; core++) begin
      foreach (lines[core][index])
      evicts.push_back(agent(core).evict(lines[core][index], TB_PREFER_EVICT));
    end
    env.wait_idle();
    foreach (evicts[index]) begin
      expect_true(evicts[index].requests.size() == 1, $sformatf(
                  "line %h was not held for its Evict", evicts[index].addr));
      expect_true(evicts[index].last_request().served == SERVED_HUB, "Evict not served by the hub");
    end
    env.wait_cycles(100);
    for (int core = 0; core < cfg.num_cores; core++) begin
      foreach (lines[core][index]) loads.push_back(agent(core).load(lines[core][index]));
    end
    env.wait_idle();
    evict_rate = steady_rate(evicts);
    load_rate  = steady_rate(loads);
    $display("hub throughput: %0d Evict hits to one sub-bank at %0.2f per cycle (target 0.95)",
             evicts.size(), evict_rate);
    $display(
        "hub throughput: %0d ReadShared hits to one sub-bank at %0.2f per cycle, %0.2f data beats per cycle on its response link (target 0.95)",
        loads.size(), load_rate, load_rate * real'(BEATS));
    expect_at_end(evict_rate >= 0.95, "hub sub-bank does not accept a request every cycle");
    expect_at_end(load_rate * real'(BEATS) >= 0.95,
                  "hub sub-bank does not keep its response link busy with data hits");
  endtask
endclass
