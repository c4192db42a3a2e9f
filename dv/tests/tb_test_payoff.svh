// one row of Table 1 of "Nahalal: Memory Organization for Chip Multiprocessors" (Section III),
// in percent of accesses and of lines
class tb_workload;
  string name;
  real   shared_accesses;
  real   shared_lines;
  real   sharers;
  real   rw_accesses;
  real   rw_lines;

  function new(string name, real shared_accesses, real shared_lines, real sharers, real rw_accesses,
               real rw_lines);
    this.name = name;
    this.shared_accesses = shared_accesses;
    this.shared_lines = shared_lines;
    this.sharers = sharers;
    this.rw_accesses = rw_accesses;
    this.rw_lines = rw_lines;
  endfunction
endclass

// reads of one measurement window, by served location and line class
class tb_payoff_result;
  // uncontended yard hit at zero hops and hub hit at one hop, from the latency budget of the
  // Architecture chapter
  localparam real BANK_CYCLES = 6.0;
  localparam real HOP_CYCLES = 4.0;

  string label;
  longint unsigned reads;
  longint unsigned latency;
  longint unsigned served[4];
  longint unsigned served_latency[4];
  longint unsigned private_hits;
  longint unsigned shared_hits;
  longint unsigned shared_writes;
  longint unsigned private_hops;
  longint unsigned shared_hops;
  longint unsigned ops;
  longint unsigned shared_ops;
  longint unsigned rw_ops;
  int unsigned commits;
  int unsigned window_commits;
  int unsigned cancels;

  function new(string label);
    this.label = label;
  endfunction

  function real ratio(longint unsigned part, longint unsigned whole);
    if (whole == 0) return 0.0;
    return real'(part) / real'(whole);
  endfunction

  function real average();
    return ratio(latency, reads);
  endfunction

  function longint unsigned hits();
    return private_hits + shared_hits;
  endfunction

  // Equation 1 of the reference document (Section 5.2.2)
  function real equation();
    real private_part;
    real shared_part;
    real write_part;
    private_part = ratio(private_hits, hits()) * ratio(private_hops, private_hits);
    shared_part  = ratio(shared_hits, hits()) * ratio(shared_hops, shared_hits);
    write_part   = ratio(shared_writes, hits()) * ratio(shared_hops, shared_hits);
    return BANK_CYCLES + 2.0 * HOP_CYCLES * (private_part + shared_part + write_part);
  endfunction

  function real share(cm_served_e location);
    return 100.0 * ratio(served[location], reads);
  endfunction

  function real mean(cm_served_e location);
    return ratio(served_latency[location], served[location]);
  endfunction

  function void report(string name);
    real private_fraction;
    real shared_fraction;
    real write_fraction;
    real private_hops_mean;
    real shared_hops_mean;
    private_fraction = ratio(private_hits, hits());
    shared_fraction = ratio(shared_hits, hits());
    write_fraction = ratio(shared_writes, hits());
    private_hops_mean = ratio(private_hops, private_hits);
    shared_hops_mean = ratio(shared_hops, shared_hits);
    $display(
        "payoff %s, %s: %0d reads, served own yard %0.1f%%, hub %0.1f%%, far yard %0.1f%%, memory %0.1f%%",
        name, label, reads, share(SERVED_YARD), share(SERVED_HUB), share(SERVED_FAR), share(
        SERVED_MEMORY));
    $display(
        "payoff %s, %s: average latency %0.1f cycles in the own yard, %0.1f in the hub, %0.1f in a far yard, %0.1f from memory",
        name, label, mean(SERVED_YARD), mean(SERVED_HUB), mean(SERVED_FAR), mean(SERVED_MEMORY));
    $display(
        "payoff %s, %s: accesses %0.2f%% to shared lines and %0.2f%% to read-write shared lines over %0d accesses, reads %0.2f%% to shared lines",
        name, label, 100.0 * ratio(shared_ops, ops), 100.0 * ratio(rw_ops, ops), ops,
        100.0 * shared_fraction);
    $display(
        "payoff %s, %s: Equation 1 T_L = %0.1f + 2 x %0.1f x (%0.3f x %0.2f + %0.3f x %0.2f + %0.3f x %0.2f) = %0.1f cycles, measured average %0.1f cycles",
        name, label, BANK_CYCLES, HOP_CYCLES, private_fraction, private_hops_mean, shared_fraction,
        shared_hops_mean, write_fraction, shared_hops_mean, equation(), average());
    $display(
        "payoff %s, %s: %0d migrations committed in the phase, %0d in the window, %0d cancelled",
        name, label, commits, window_commits, cancels);
  endfunction
endclass

// Eight cores run the sharing pattern of one workload row, first with migration disabled and then,
// after a reset, with the migration registers at their reset values. The average read latency of
// the second run must be at least 20% lower for the apache row.
class tb_test_payoff extends tb_test;
  localparam real TARGET_PERCENT = 20.0;
  // reset values of MIGRATION and RATE in the Registers chapter
  localparam bit [31:0] MIGRATION_DEFAULT = 32'h0000_0221;
  localparam bit [31:0] RATE_DEFAULT = 32'h0080_0004;
  // mesh router of each core slot, from the mesh node map of the Architecture chapter
  localparam int SLOT_X[MAX_CORES] = '{1, 2, 3, 3, 2, 1, 0, 0};
  localparam int SLOT_Y[MAX_CORES] = '{0, 0, 1, 2, 3, 3, 2, 1};

  tb_workload workload;
  bit enforce;
  int unsigned private_lines = 16;
  int unsigned warmup = 6000;
  int unsigned window = 4000;
  int unsigned issue_percent = 20;
  int unsigned store_percent = 30;
  int unsigned outstanding = 4;

  tb_rng rng;
  tb_addr_t private_pool[MAX_CORES][$];
  tb_addr_t read_pool[MAX_CORES][$];
  tb_addr_t write_pool[MAX_CORES][$];
  bit shared[tb_addr_t];
  int unsigned shared_count;
  int unsigned rw_count;
  int unsigned sharer_slots;
  longint unsigned ops;
  longint unsigned shared_ops;
  longint unsigned rw_ops;

  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    string name;
    int unsigned value;
    if (!$value$plusargs("workload=%s", name)) name = "apache";
    case (name)
      "apache": workload = new("apache", 58.25, 34.33, 3.69, 47.91, 25.26);
      "ocean":  workload = new("ocean", 6.99, 2.48, 5.68, 3.01, 2.30);
      default:  tb_fail($sformatf("unknown workload %s", name));
    endcase
    // the Verification chapter reports the ocean row without a threshold
    enforce = name == "apache";
    if ($value$plusargs("private=%d", value)) private_lines = value;
    if ($value$plusargs("warmup=%d", value)) warmup = value;
    if ($value$plusargs("window=%d", value)) window = value;
    if ($value$plusargs("issue=%d", value)) issue_percent = value;
    if ($value$plusargs("stores=%d", value)) store_percent = value;
    if ($value$plusargs("outstanding=%d", value)) outstanding = value;
    if ($value$plusargs("l1_lines=%d", value)) cfg.l1_lines = value;
    cfg.keep_history = 1;
    // A store to a line held in S is sent as ReadUnique, so that every access that reaches the L2
    // has a first data beat to time.
    cfg.upgrade_percent = 0;
  endfunction

  // k distinct cores drawn at random
  function void draw_sharers(int unsigned count, ref int unsigned chosen[$]);
    int unsigned cores[$];
    for (int unsigned core = 0; core < cfg.num_cores; core++) cores.push_back(core);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned pick;
      pick = rng.range(index, cfg.num_cores - 1);
      chosen.push_back(cores[pick]);
      cores[pick] = cores[index];
    end
  endfunction

  // The shared pool is sized so that shared lines are the row's fraction of all lines, and each
  // shared line gets the row's average number of sharers, rounded up or down at random. Every core
  // then shares at least one line of each kind, so that each core follows the row's access
  // fractions.
  function void build_pools();
    real fraction;
    tb_addr_t base;
    int unsigned fewest;
    int unsigned above;
    fraction = workload.shared_lines / 100.0;
    shared_count = int'(real'(private_lines * cfg.num_cores) * fraction / (1.0 - fraction));
    rw_count = int'(real'(shared_count) * workload.rw_lines / workload.shared_lines);
    if (rw_count == 0) rw_count = 1;
    if (rw_count >= shared_count) rw_count = shared_count - 1;
    fewest = int'($floor(workload.sharers));
    above = int'(100.0 * (workload.sharers - real'(fewest)));
    sharer_slots = 0;
    base = 34'h0_0100_0000 + tb_addr_t'(rng.range(0, 1 << 20));
    for (int unsigned index = 0; index < shared_count; index++) begin
      tb_addr_t addr;
      int unsigned chosen[$];
      int unsigned count;
      addr = base + tb_addr_t'(index);
      shared[addr] = 1'b1;
      count = fewest + int'(rng.range(0, 99) < above);
      if (count < 2) count = 2;
      if (count > cfg.num_cores) count = cfg.num_cores;
      draw_sharers(count, chosen);
      sharer_slots += count;
      foreach (chosen[pick]) begin
        if (index < rw_count) write_pool[chosen[pick]].push_back(addr);
        else read_pool[chosen[pick]].push_back(addr);
      end
    end
    for (int unsigned core = 0; core < cfg.num_cores; core++) begin
      tb_addr_t addr;
      addr = base + tb_addr_t'(rng.range(0, rw_count - 1));
      if (write_pool[core].size() == 0) begin
        write_pool[core].push_back(addr);
        sharer_slots++;
      end
      addr = base + tb_addr_t'(rng.range(rw_count, shared_count - 1));
      if (read_pool[core].size() == 0) begin
        read_pool[core].push_back(addr);
        sharer_slots++;
      end
    end
    for (int unsigned core = 0; core < cfg.num_cores; core++) begin
      base = 34'h1_0000_0000 + (tb_addr_t'(core) << 24) + tb_addr_t'(rng.range(0, 1 << 16));
      fill_pool(private_pool[core], base, private_lines);
    end
    $display(
        "payoff %s: %0d private lines per core, %0d shared lines (%0.2f%% of all lines), %0d of them read-write (%0.2f%%), %0.2f sharers per shared line",
        workload.name, private_lines, shared_count,
        100.0 * real'(shared_count) / real'(shared_count + private_lines * cfg.num_cores),
        rw_count, 100.0 * real'(rw_count) / real'(shared_count + private_lines * cfg.num_cores),
        real'(sharer_slots) / real'(shared_count));
  endfunction

  function tb_addr_t pick(ref tb_addr_t pool[$]);
    return pool[rng.range(0, pool.size()-1)];
  endfunction

  // one load or store of a core, with the row's access fractions in hundredths of a percent
  function void issue(int unsigned core);
    int unsigned draw;
    bit to_shared;
    bit to_rw;
    tb_addr_t addr;
    draw = rng.range(0, 9999);
    to_rw = draw < int'(100.0 * workload.rw_accesses);
    to_shared = draw < int'(100.0 * workload.shared_accesses);
    if (!to_shared) addr = pick(private_pool[core]);
    else if (to_rw) addr = pick(write_pool[core]);
    else addr = pick(read_pool[core]);
    ops++;
    if (to_shared) shared_ops++;
    if (to_shared && to_rw) rw_ops++;
    if ((!to_shared || to_rw) && rng.chance(store_percent)) void'(agent(core).store(addr));
    else void'(agent(core).load(addr));
  endfunction

  // each core keeps at most a few requests in flight and waits on a line it already reads
  task traffic(int unsigned cycles);
    repeat (cycles) begin
      for (int unsigned core = 0; core < cfg.num_cores; core++) begin
        if (agent(
                core
            ).op_queue.size() == 0 && agent(
                core
            ).in_flight() < outstanding && rng.chance(
                issue_percent
            )) begin
          issue(core);
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // mesh hops from a core to the bank that served it, along the XY route between edge routers
  function int unsigned hops(int unsigned core, cm_served_e served, int unsigned node);
    int unsigned other;
    int unsigned slot;
    int unsigned other_slot;
    case (served)
      SERVED_YARD: return 0;
      SERVED_HUB:  return 1;
      default: begin
        other = (node - geometry.ep_yard(0, 0)) / 4;
        slot = (cfg.num_cores == 4) ? 2 * core : core;
        other_slot = (cfg.num_cores == 4) ? 2 * other : other;
        return int'(tb_abs(
            SLOT_X[slot] - SLOT_X[other_slot]
        ) + tb_abs(
            SLOT_Y[slot] - SLOT_Y[other_slot]
        ));
      end
    endcase
  endfunction

  function int tb_abs(int value);
    return (value < 0) ? -value : value;
  endfunction

  function void collect(tb_payoff_result result, longint unsigned start, longint unsigned stop);
    foreach (env.agents[core]) begin
      foreach (env.agents[core].history[index]) begin
        tb_request request;
        request = env.agents[core].history[index];
        if (request.op != REQ_READ_SHARED && request.op != REQ_READ_UNIQUE) continue;
        if (request.accept_cycle < start || request.accept_cycle >= stop) continue;
        result.reads++;
        result.latency += request.first_beat_cycle - request.accept_cycle;
        result.served[request.served]++;
        result.served_latency[request.served] += request.first_beat_cycle - request.accept_cycle;
        if (request.served == SERVED_MEMORY) continue;
        if (shared.exists(request.addr)) begin
          result.shared_hits++;
          result.shared_hops += hops(core, request.served, int'(request.node));
          if (request.op == REQ_READ_UNIQUE) result.shared_writes++;
        end else begin
          result.private_hits++;
          result.private_hops += hops(core, request.served, int'(request.node));
        end
      end
    end
  endfunction

  // the placement policy is the run's own, local placement unless +placement=static
  task expect_defaults();
    bit [APB_DATA_W-1:0] migration;
    bit [APB_DATA_W-1:0] rate;
    bit [APB_DATA_W-1:0] placement;
    reg_read(REG_MIGRATION, migration);
    reg_read(REG_RATE, rate);
    reg_read(REG_PLACEMENT, placement);
    expect_true(migration == MIGRATION_DEFAULT && rate == RATE_DEFAULT, $sformatf(
                "MIGRATION %h and RATE %h are not at their reset values", migration, rate));
    expect_true(placement[PLACEMENT_STATIC] == env.placement_static, $sformatf(
                "PLACEMENT %h is not the run's policy", placement));
    if (env.placement_static) $display("payoff %s: static placement", workload.name);
    else $display("payoff %s: local placement", workload.name);
  endtask

  // warm-up, then a window whose reads are measured after they complete
  task run_phase(tb_payoff_result result);
    longint unsigned start;
    longint unsigned stop;
    int unsigned commits;
    foreach (env.agents[core]) env.agents[core].history.delete();
    ops = 0;
    shared_ops = 0;
    rw_ops = 0;
    traffic(warmup);
    start   = tb_cycle;
    commits = env.ctrl.migration_commits;
    traffic(window);
    stop = tb_cycle;
    result.window_commits = env.ctrl.migration_commits - commits;
    result.commits = env.ctrl.migration_commits;
    result.cancels = env.ctrl.migration_cancels;
    result.ops = ops;
    result.shared_ops = shared_ops;
    result.rw_ops = rw_ops;
    env.wait_idle();
    collect(result, start, stop);
    result.report(workload.name);
    expect_true(result.reads != 0, $sformatf("%s: no read completed in the window", result.label));
  endtask

  // a drawn fraction within four standard deviations of the row, plus half a point
  function bit follows(longint unsigned part, longint unsigned whole, real percent);
    real expected;
    real drawn;
    real margin;
    expected = percent / 100.0;
    drawn = real'(part) / real'(whole);
    margin = 4.0 * $sqrt(expected * (1.0 - expected) / real'(whole)) + 0.005;
    return drawn >= expected - margin && drawn <= expected + margin;
  endfunction

  function void expect_shape(tb_payoff_result result);
    expect_true(result.ops != 0 && follows(result.shared_ops, result.ops, workload.shared_accesses
                ) && follows(result.rw_ops, result.ops, workload.rw_accesses), $sformatf(
                "%s: access fractions %0.2f%% and %0.2f%% over %0d accesses do not follow the %s row",
                result.label,
                100.0 * result.ratio(
                    result.shared_ops, result.ops
                ),
                100.0 * result.ratio(
                    result.rw_ops, result.ops
                ),
                result.ops,
                workload.name
                ));
  endfunction

  task body();
    tb_payoff_result without;
    tb_payoff_result with_migration;
    real reduction;
    string note;
    rng = new(cfg.seed, 64'h700);
    build_pools();

    // migration disabled
    expect_defaults();
    reg_write(REG_MIGRATION, MIGRATION_DEFAULT & ~(32'h1 << MIGRATION_ENABLE));
    without = new("migration disabled");
    run_phase(without);
    env.drain();

    // the same build from reset, migration registers untouched
    env.reset();
    env.wait_init();
    expect_defaults();
    with_migration = new("migration enabled");
    run_phase(with_migration);
    env.drain();
    env.read_back();

    reduction = 100.0 * (1.0 - with_migration.average() / without.average());
    note = "";
    if (!enforce) note = ", not required for this row";
    $display(
        "payoff %s: average read latency %0.1f cycles with migration disabled and %0.1f enabled, %0.1f%% lower (target at least %0.0f%%%s)",
        workload.name, without.average(), with_migration.average(), reduction, TARGET_PERCENT,
        note);
    expect_shape(without);
    expect_shape(with_migration);
    if (enforce) expect_at_end(reduction >= TARGET_PERCENT, "migration payoff target missed");
  endtask
endclass
