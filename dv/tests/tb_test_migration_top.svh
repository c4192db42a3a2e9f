// Migration at the top level. Expected locations come from the migration policy and a tree
// pseudo-LRU model, data from the reference model, and copies from tb_copy. A race test counts
// the window that each round reached and fails when a window is never reached.
virtual class tb_test_migration_top_base extends tb_test;
  localparam int unsigned COMMIT_LIMIT = 4000;
  localparam int unsigned SETTLE_LIMIT = 20000;
  localparam int unsigned SETTLE_CYCLES = 64;

  string window_names[$];
  int unsigned window_hits[string];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 64;
    tb_copy::start(geometry, env.ref_model);
  endfunction

  function void window(string name);
    window_names.push_back(name);
    window_hits[name] = 0;
  endfunction

  function void reach(string name);
    if (!window_hits.exists(name)) tb_fail({"race window ", name, " is not declared"});
    window_hits[name]++;
  endfunction

  function void report_windows();
    foreach (window_names[index]) begin
      tb_note($sformatf("cover migration.%s %0d", window_names[index],
                        window_hits[window_names[index]]));
    end
    foreach (window_names[index]) begin
      if (window_hits[window_names[index]] == 0) begin
        tb_fail_at_end({"race window not reached: migration.", window_names[index]});
      end
    end
  endfunction

  // thresholds of one, and a bucket that refills every cycle, so each misplaced access starts one
  task set_migration(bit enable);
    bit [APB_DATA_W-1:0] value;
    value = '0;
    value[MIGRATION_ENABLE] = enable;
    value[MIGRATION_YARD_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    value[MIGRATION_HUB_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    reg_write(REG_MIGRATION, value);
    value = '0;
    value[RATE_TOKENS_LSB+:RATE_TOKENS_W] = RATE_TOKENS_W'(15);
    value[RATE_PERIOD_LSB+:RATE_PERIOD_W] = RATE_PERIOD_W'(1);
    reg_write(REG_RATE, value);
  endtask

  function int unsigned in_flight();
    return env.ctrl.migration_starts - env.ctrl.migration_commits - env.ctrl.migration_cancels;
  endfunction

  // no request, migration or install left, then the banks must match the locator tables and
  // every L1 copy must have its L2 copy
  // A core that holds its snoops is never idle, so a settle under a held snoop waits for the
  // migrations alone.
  task settle(string text, bit held = 1'b0);
    int unsigned waited;
    int unsigned lines;
    if (!held) env.wait_idle();
    waited = 0;
    while (in_flight() != 0 || (!held && tb_copy::misses_in_flight() != 0)) begin
      env.wait_cycles(1);
      waited++;
      if (waited > SETTLE_LIMIT) begin
        tb_fail($sformatf("%s: %0d migrations and %0d misses still in flight after %0d cycles",
                          text, in_flight(), tb_copy::misses_in_flight(), SETTLE_LIMIT));
      end
    end
    env.wait_cycles(SETTLE_CYCLES);
    if (!held) env.wait_idle();
    lines = tb_copy::check_quiet(text);
    foreach (env.ref_model.holders_s[addr]) begin
      if (env.ref_model.holders(addr) != 0 && tb_copy::copies_of(addr) != 1) begin
        tb_fail($sformatf("%s: line %h is held by L1s %b and has %0d L2 copies", text, addr,
                          env.ref_model.holders(addr), tb_copy::copies_of(addr)));
      end
    end
    tb_note($sformatf("%s: %0d resident lines, one copy each", text, lines));
  endtask

  task touch(int unsigned core, tb_addr_t addr, output cm_served_e served);
    tb_op op;
    do_load(core, addr, op);
    served = op.last_request().served;
    do_evict(core, addr, op);
  endtask

  task expect_served(tb_op op, cm_served_e expected, string text);
    cm_served_e served;
    served = op.last_request().served;
    expect_true(served == expected, $sformatf(
                "%s: core %0d line %h served from %s, expected %s", text,
                op.last_request().core, op.addr, tb_served_name(served),
                tb_served_name(expected)));
  endtask

  task wait_commit(int unsigned commits_before, string text);
    int unsigned waited = 0;
    while (env.ctrl.migration_commits == commits_before) begin
      env.wait_cycles(1);
      waited++;
      if (waited > COMMIT_LIMIT) begin
        tb_fail($sformatf("%s: no migration committed within %0d cycles", text, COMMIT_LIMIT));
      end
    end
  endtask

  function int bank_of(tb_addr_t addr);
    int bank;
    int way;
    tb_copy::locate(addr, bank, way);
    return bank;
  endfunction

  function int way_of(tb_addr_t addr);
    int bank;
    int way;
    tb_copy::locate(addr, bank, way);
    return way;
  endfunction

  task expect_bank(tb_addr_t addr, int bank, string text);
    expect_true(bank_of(addr) == bank, $sformatf(
                "%s: line %h is in bank %0d, expected bank %0d", text, addr, bank_of(addr), bank));
  endtask

  // Tree pseudo-LRU over 16 ways: every node points away from the subtree of the latest access
  // below it, so the victim follows the subtrees whose latest access is the oldest.
  function int unsigned plru_victim(int unsigned ways[$]);
    int last[WAYS];
    int unsigned low;
    int unsigned high;
    foreach (last[way]) last[way] = -1;
    foreach (ways[index]) last[ways[index]] = index;
    low  = 0;
    high = WAYS;
    while (high - low > 1) begin
      int unsigned middle;
      int left;
      int right;
      middle = (low + high) / 2;
      left = -1;
      right = -1;
      for (int unsigned way = low; way < middle; way++) if (last[way] > left) left = last[way];
      for (int unsigned way = middle; way < high; way++) if (last[way] > right) right = last[way];
      if (left <= right) high = middle;
      else low = middle;
    end
    return low;
  endfunction

  // the line of a full set that the pseudo-LRU chooses, given the order of their last accesses
  function tb_addr_t expected_victim(tb_addr_t lines[$]);
    int unsigned ways[$];
    foreach (lines[index]) ways.push_back(way_of(lines[index]));
    foreach (lines[index]) if (way_of(lines[index]) == int'(plru_victim(ways))) return lines[index];
    tb_fail("no line of the set sits in the pseudo-LRU way");
    return '0;
  endfunction

  // loads and evictions by one core, migration disabled, so the lines stay in their static bank
  task make_lines_resident(tb_addr_t lines[$], int unsigned core);
    foreach (lines[index]) make_resident(lines[index], core);
  endtask

  task start_maint(tb_addr_t addr, cm_maint_e operation);
    reg_write(REG_MAINT_ADDR_LO, {addr[25:0], 6'b0});
    reg_write(REG_MAINT_ADDR_HI, 32'(addr[33:26]));
    reg_write(REG_MAINT_CMD, (32'h1 << MAINT_CMD_START) |
              (32'(MAINT_TARGET_ADDRESS) << MAINT_CMD_TARGET_LSB) |
              (32'(operation) << MAINT_CMD_OP_LSB));
  endtask

  task start_clean(tb_addr_t addr);
    start_maint(addr, MAINT_CLEAN);
  endtask

  task wait_clean(tb_addr_t addr);
    bit [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    do begin
      reg_read(REG_MAINT_STATUS, status);
      waited++;
      if (waited > 5000) tb_fail($sformatf("clean of line %h not done", addr));
    end while (!status[MAINT_STATUS_DONE]);
    reg_write(REG_MAINT_STATUS, 32'h1 << MAINT_STATUS_DONE);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
  endtask

  task clean(tb_addr_t addr);
    start_clean(addr);
    wait_clean(addr);
  endtask

  // An injected tag fault lands on the next valid tag written in the bank, here the fill of
  // each line in turn. The victim choice of the next fill reports the first failing way, whose
  // parity eviction then waits for the Invalidate that the holding core never takes. The later
  // failing ways are reported behind it and dropped, so they stay valid and are never chosen.
  // The caller sets the holder, and the loader keeps the lines.
  task spoil_ways(int unsigned bankset, int unsigned set_index, int unsigned bank,
                  int unsigned count, int unsigned start, int unsigned loader);
    tb_addr_t lines[$];
    set_lines(lines, bankset, set_index, bank, start, count);
    foreach (lines[index]) begin
      arm_injection(2, 0, bank, bankset);
      load_alone(loader, lines[index], 1'b1);
    end
    env.wait_cycles(SETTLE_CYCLES);
    if ($test$plusargs("copy_dump")) tb_copy::dump_set(bankset, set_index % cfg.bank_kb);
    expect_true(tb_copy::parity_ways(bankset, bank, set_index % cfg.bank_kb) == count, $sformatf(
                "%0d ways of set %0d of bank %0d fail parity, expected %0d",
                tb_copy::parity_ways(bankset, bank, set_index % cfg.bank_kb), set_index, bank,
                count));
  endtask

  // a load, and an Evict unless the line is kept, without waiting for the other cores
  task load_alone(int unsigned core, tb_addr_t addr, bit keep);
    tb_op op;
    op = agent(core).load(addr);
    env.wait_op(op);
    if (!keep) begin
      op = agent(core).evict(addr);
      env.wait_op(op);
    end
  endtask

  task evict_alone(int unsigned core, tb_addr_t addr);
    tb_op op;
    if (agent(core).state(addr) == MESI_I) return;
    op = agent(core).evict(addr);
    env.wait_op(op);
  endtask

  // the request of an operation was accepted; the migration state at that moment is kept
  task wait_accept(tb_op op, output int unsigned starts, output int unsigned commits,
                   output int unsigned cancels);
    int unsigned waited = 0;
    while (op.requests.size() == 0 || !op.requests[0].accepted) begin
      if (op.done) break;
      env.wait_cycles(1);
      waited++;
      if (waited > SETTLE_LIMIT) tb_fail($sformatf("request for line %h not accepted", op.addr));
    end
    starts  = env.ctrl.migration_starts;
    commits = env.ctrl.migration_commits;
    cancels = env.ctrl.migration_cancels;
  endtask
endclass

// a private line moves one swap at a time into the yard of the core that uses it, carrying its
// directory, and a line that two cores read moves to the hub with both sharers
class tb_test_migration_steps extends tb_test_migration_top_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t line;
    tb_addr_t yard_lines[$];
    tb_addr_t victim;
    tb_addr_t expected;
    tb_op op;
    int unsigned commits;
    int unsigned moves;
    int unsigned set_index;
    int unsigned in_source;
    int unsigned hub;
    hub = cfg.num_cores;
    set_index = 5;
    set_migration(0);
    line = geometry.find_line(0, set_index, 0, 5000);
    set_lines(yard_lines, 0, set_index, 1, 6000, WAYS);
    make_lines_resident(yard_lines, 1);
    make_resident(line, 0);
    if ($test$plusargs("copy_dump")) begin
      tb_note($sformatf("line %h tag %h, yard line %h tag %h", line, geometry.tag(line),
                        yard_lines[0], geometry.tag(yard_lines[0])));
      tb_copy::dump_set(0, set_index);
    end
    settle("setup");
    expect_bank(line, 0, "setup");
    expected = expected_victim(yard_lines);

    // step 1: core 1 writes the line in core 0's yard and the line swaps into core 1's full yard
    // while core 1 holds it in M
    set_migration(1);
    commits = env.ctrl.migration_commits;
    moves = env.ctrl.migration_moves;
    do_store(1, line, op, TB_PREFER_READ_UNIQUE);
    expect_served(op, SERVED_FAR, "step 1 access");
    wait_commit(commits, "step 1");
    set_migration(0);
    settle("step 1");
    expect_true(env.ctrl.migration_moves == moves, "step 1: the swap found an empty way");
    expect_bank(line, 1, "step 1");
    in_source = 0;
    victim = '0;
    foreach (yard_lines[index]) begin
      if (bank_of(yard_lines[index]) == 0) begin
        in_source++;
        victim = yard_lines[index];
      end else begin
        expect_bank(yard_lines[index], 1, "step 1 yard line");
      end
    end
    expect_true(in_source == 1, $sformatf("step 1: %0d lines moved into the source yard",
                                          in_source));
    expect_true(victim == expected, $sformatf(
                "step 1: victim %h, the pseudo-LRU line is %h", victim, expected));
    expect_true(agent(1).state(line) == MESI_M, "step 1: core 1 lost its M copy");
    do_load(0, victim, op);
    expect_served(op, SERVED_YARD, "step 1 victim");
    do_evict(0, victim, op);

    // the owner moved with the line, so its WriteBack is pulled in the new place
    do_evict(1, line, op, TB_PREFER_WRITEBACK);
    expect_served(op, SERVED_YARD, "step 1 write-back after the swap");

    // step 2: core 3 writes the line alone and it moves into an empty way of core 3's yard
    set_migration(1);
    commits = env.ctrl.migration_commits;
    moves = env.ctrl.migration_moves;
    do_store(3, line, op, TB_PREFER_READ_UNIQUE);
    expect_served(op, SERVED_FAR, "step 2 access");
    wait_commit(commits, "step 2");
    set_migration(0);
    settle("step 2");
    expect_true(env.ctrl.migration_moves == moves + 1, "step 2: the migration was not a move");
    expect_bank(line, 3, "step 2");
    expect_true(agent(3).state(line) == MESI_M, "step 2: core 3 lost its M copy");

    // step 3: core 2 reads while core 3 holds the line in M, which downgrades core 3 and makes
    // the line shared, and the line moves to the hub with both sharers
    set_migration(1);
    commits = env.ctrl.migration_commits;
    do_load(2, line, op);
    expect_served(op, SERVED_FAR, "step 3 shared access");
    wait_commit(commits, "step 3");
    set_migration(0);
    settle("step 3");
    expect_bank(line, int'(hub), "step 3");
    expect_true(agent(2).state(line) == MESI_S && agent(3).state(line) == MESI_S,
                "step 3: the sharers lost their S copies");

    // both sharer bits moved with the line: a write by core 0 invalidates both
    do_store(0, line, op, TB_PREFER_READ_UNIQUE);
    expect_served(op, SERVED_HUB, "step 3 write after the move");
    expect_true(agent(2).state(line) == MESI_I && agent(3).state(line) == MESI_I,
                "step 3: a sharer kept its copy after the write");
    env.drain();
    env.read_back();
    settle("end");
  endtask
endclass

// a hub set full of shared lines takes one more shared line, and its pseudo-LRU line spills to
// the yard slot that the newcomer leaves
class tb_test_migration_hub_full extends tb_test_migration_top_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t hub_lines[$];
    tb_addr_t newcomer;
    tb_addr_t expected;
    tb_addr_t spilled;
    tb_op op;
    int unsigned commits;
    int unsigned moves;
    int unsigned set_index;
    int unsigned hub;
    int newcomer_way;
    int unsigned spills;
    hub = cfg.num_cores;
    set_index = 9;
    set_migration(0);

    // two cores read every hub line, so each is shared and stays in the hub
    set_lines(hub_lines, 0, set_index, hub, 8000, WAYS);
    foreach (hub_lines[index]) begin
      do_load(1, hub_lines[index], op);
      do_load(2, hub_lines[index], op);
      expect_served(op, SERVED_HUB, "setup shared read");
      do_evict(1, hub_lines[index], op);
      do_evict(2, hub_lines[index], op);
    end
    newcomer = geometry.find_line(0, set_index, 0, 9000);
    set_migration(1);
    do_load(0, newcomer, op);
    settle("setup");
    foreach (hub_lines[index]) expect_bank(hub_lines[index], int'(hub), "setup");
    expect_bank(newcomer, 0, "setup");
    newcomer_way = way_of(newcomer);
    expected = expected_victim(hub_lines);

    // core 1 reads the newcomer while core 0 holds it
    commits = env.ctrl.migration_commits;
    moves = env.ctrl.migration_moves;
    do_load(1, newcomer, op);
    expect_served(op, SERVED_FAR, "shared access");
    wait_commit(commits, "hub spill");
    set_migration(0);
    settle("hub spill");
    expect_true(env.ctrl.migration_moves == moves, "hub spill: the full hub set took a move");
    expect_bank(newcomer, int'(hub), "hub spill newcomer");
    spills = 0;
    spilled = '0;
    foreach (hub_lines[index]) begin
      if (bank_of(hub_lines[index]) != int'(hub)) begin
        spills++;
        spilled = hub_lines[index];
        expect_bank(hub_lines[index], 0, "hub spill line");
        expect_true(way_of(hub_lines[index]) == newcomer_way, $sformatf(
                    "hub spill: line %h in way %0d, the newcomer left way %0d", spilled,
                    way_of(hub_lines[index]), newcomer_way));
      end
    end
    expect_true(spills == 1, $sformatf("hub spill: %0d hub lines left the hub", spills));
    expect_true(spilled == expected, $sformatf(
                "hub spill: line %h spilled, the pseudo-LRU line is %h", spilled, expected));
    tb_note($sformatf("hub spill: line %h went to way %0d of the yard of core 0", spilled,
                      newcomer_way));

    // the port sees the same places
    do_load(3 % cfg.num_cores, newcomer, op);
    expect_served(op, SERVED_HUB, "newcomer after the spill");
    expect_true(agent(0).state(newcomer) == MESI_S && agent(1).state(newcomer) == MESI_S,
                "hub spill: a sharer of the newcomer lost its copy");
    do_load(0, spilled, op);
    expect_served(op, SERVED_YARD, "spilled line");
    env.drain();
    env.read_back();
    settle("end");
  endtask
endclass

// A core's own yard probe races the departure of its line, which core 1 pulls into its yard.
// The probe is sent at a swept delay after the acceptance of the request that raises the
// candidate.
class tb_test_migration_probe_race extends tb_test_migration_top_base;
  localparam int unsigned ROUNDS = 32;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    window("probe_race.before_start");
    window("probe_race.in_flight");
    window("probe_race.after_commit");
    window("probe_race.cancelled");
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      tb_addr_t line;
      tb_op op;
      tb_op probe;
      int unsigned starts;
      int unsigned commits;
      int unsigned cancels;
      int unsigned accept_starts;
      int unsigned accept_commits;
      int unsigned accept_cancels;
      set_migration(0);
      line = geometry.find_line(round % cfg.num_banksets, 40 + round, 0, 20000 + round * 50);
      make_resident(line, 0);
      set_migration(1);
      starts = env.ctrl.migration_starts;
      commits = env.ctrl.migration_commits;
      cancels = env.ctrl.migration_cancels;
      op = agent(1).load(line);
      wait_accept(op, accept_starts, accept_commits, accept_cancels);
      env.wait_cycles(round * 2);
      if (round % 2 == 0) probe = agent(0).load(line);
      else probe = agent(0).store(line, TB_PREFER_READ_UNIQUE);
      wait_accept(probe, accept_starts, accept_commits, accept_cancels);
      env.wait_op(probe);
      env.wait_op(op);
      expect_served(op, SERVED_FAR, "probe race access");
      settle($sformatf("probe race round %0d", round));
      if (accept_starts == starts) reach("probe_race.before_start");
      else if (accept_commits == commits && accept_cancels == cancels) reach("probe_race.in_flight");
      else if (accept_commits != commits) reach("probe_race.after_commit");
      if (env.ctrl.migration_cancels != cancels) reach("probe_race.cancelled");
      tb_note($sformatf(
              "probe race round %0d: delay %0d, served %s, %0d started, %0d committed, %0d cancelled, line in bank %0d",
              round, round * 2, tb_served_name(probe.last_request().served),
              env.ctrl.migration_starts - starts, env.ctrl.migration_commits - commits,
              env.ctrl.migration_cancels - cancels, bank_of(line)));
      do_evict(0, line, op);
      do_evict(1, line, op);
    end
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// The victim of a swap is held in M by core 1, which writes back every line of the full yard set
// at a swept delay after the access that raises the candidate. Then sixteen moves empty one yard
// set and sixteen fills must find its ways free.
class tb_test_migration_writeback extends tb_test_migration_top_base;
  localparam int unsigned ROUNDS = 12;

  function new(tb_env env);
    super.new(env);
  endfunction

  task swap_rounds();
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      tb_addr_t line;
      tb_addr_t yard_lines[$];
      tb_addr_t expected;
      tb_op op;
      tb_op writebacks[$];
      int unsigned set_index;
      int unsigned commits;
      int unsigned accept_starts;
      int unsigned accept_commits;
      int unsigned accept_cancels;
      int unsigned victim_index;
      set_index = 60 + round;
      set_migration(0);
      line = geometry.find_line(round % cfg.num_banksets, set_index, 0, 30000 + round * 40);
      set_lines(yard_lines, round % cfg.num_banksets, set_index, 1, 31000 + round * 40, WAYS);
      foreach (yard_lines[index]) do_store(1, yard_lines[index], op, TB_PREFER_READ_UNIQUE);
      make_resident(line, 0);
      settle($sformatf("write-back round %0d setup", round));
      expected = expected_victim(yard_lines);
      victim_index = 0;
      foreach (yard_lines[index]) if (yard_lines[index] == expected) victim_index = index;

      set_migration(1);
      commits = env.ctrl.migration_commits;
      do_load(1, line, op);
      env.wait_cycles(round * 6);
      writebacks.push_back(agent(1).evict(expected, TB_PREFER_WRITEBACK));
      foreach (yard_lines[index]) begin
        if (index != victim_index) writebacks.push_back(agent(1).evict(yard_lines[index]));
      end
      wait_accept(writebacks[0], accept_starts, accept_commits, accept_cancels);
      wait_ops(writebacks);
      settle($sformatf("write-back round %0d", round));
      if (accept_commits == commits && env.ctrl.migration_commits != commits) begin
        reach("writeback.victim_written_before_commit");
      end
      if (accept_commits != commits) reach("writeback.victim_written_after_commit");
      tb_note($sformatf(
              "write-back round %0d: victim %h written back %s the commit, served %s, line in bank %0d",
              round, expected, accept_commits == commits ? "before" : "after",
              tb_served_name(writebacks[0].last_request().served), bank_of(expected)));
      env.drain();
    end
  endtask

  // every line of one yard set moves out into empty ways, and fills then take the freed ways
  task release_round();
    tb_addr_t movers[$];
    tb_addr_t fills[$];
    tb_op ops[$];
    tb_op op;
    int unsigned moves;
    set_migration(0);
    set_lines(movers, 1 % cfg.num_banksets, 90, 0, 40000, WAYS);
    make_lines_resident(movers, 0);
    settle("release setup");
    set_migration(1);
    moves = env.ctrl.migration_moves;
    foreach (movers[index]) begin
      int unsigned commits;
      commits = env.ctrl.migration_commits;
      do_load(1, movers[index], op);
      wait_commit(commits, "release move");
      do_evict(1, movers[index], op);
    end
    set_migration(0);
    settle("release moves");
    expect_true(env.ctrl.migration_moves == moves + WAYS, $sformatf(
                "release: %0d of %0d migrations were moves", env.ctrl.migration_moves - moves,
                WAYS));
    foreach (movers[index]) expect_bank(movers[index], 1, "release mover");
    reach("writeback.sixteen_moves");
    set_lines(fills, 1 % cfg.num_banksets, 90, 0, 41000, WAYS);
    foreach (fills[index]) ops.push_back(agent(2).load(fills[index]));
    wait_ops(ops);
    settle("release fills");
    foreach (fills[index]) expect_bank(fills[index], 0, "release fill");
    env.drain();
  endtask

  task body();
    window("writeback.victim_written_before_commit");
    window("writeback.victim_written_after_commit");
    window("writeback.sixteen_moves");
    swap_rounds();
    release_round();
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// A demand request for the moving line or for its victim, or a clean of the moving line, reaches
// the locator at a swept delay after the acceptance of the access that raises the candidate. Requests to both lines
// are queued during the swap, and every request completes with current data. The rounds with a
// clean come last.
class tb_test_migration_cancel_cases extends tb_test_migration_top_base;
  localparam int unsigned SWEEP = 48;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned step;
    int unsigned delays;
    step = length_arg("delay_step", 4);
    delays = SWEEP / step;
    window("cancel.demand_moving_line");
    window("cancel.demand_victim");
    window("cancel.clean_moving_line");
    window("cancel.requests_queued_across_commit");
    for (int unsigned round = 0; round < 3 * delays; round++) begin
      tb_addr_t line;
      tb_addr_t yard_lines[$];
      tb_addr_t victim;
      tb_op op;
      tb_op demands[$];
      int unsigned kind;
      int unsigned set_index;
      int unsigned bankset;
      int unsigned starts;
      int unsigned commits;
      int unsigned cancels;
      int unsigned delay;
      int unsigned accept_starts;
      int unsigned accept_commits;
      int unsigned accept_cancels;
      kind = round < 2 * delays ? round % 2 : 2;
      delay = round < 2 * delays ? (round / 2) * step : (round - 2 * delays) * step;
      bankset = round % cfg.num_banksets;
      set_index = 100 + round;
      set_migration(0);
      line = geometry.find_line(bankset, set_index, 0, 50000 + round * 40);
      set_lines(yard_lines, bankset, set_index, 1, 51000 + round * 40, WAYS);
      make_lines_resident(yard_lines, 1);
      make_resident(line, 0);
      settle($sformatf("cancel round %0d setup", round));
      victim = expected_victim(yard_lines);

      set_migration(1);
      starts = env.ctrl.migration_starts;
      commits = env.ctrl.migration_commits;
      cancels = env.ctrl.migration_cancels;
      op = agent(1).load(line);
      wait_accept(op, accept_starts, accept_commits, accept_cancels);
      env.wait_cycles(delay);
      case (kind)
        0: begin
          demands.push_back(agent(2).load(line));
          demands.push_back(agent(3).store(line, TB_PREFER_READ_UNIQUE));
        end
        1: begin
          demands.push_back(agent(2).load(victim));
          demands.push_back(agent(3).store(line, TB_PREFER_READ_UNIQUE));
        end
        default: clean(line);
      endcase
      if (demands.size() != 0) begin
        wait_accept(demands[0], accept_starts, accept_commits, accept_cancels);
      end
      wait_ops(demands);
      env.wait_op(op);
      settle($sformatf("cancel round %0d", round));
      if (env.ctrl.migration_cancels != cancels) begin
        case (kind)
          0: reach("cancel.demand_moving_line");
          1: reach("cancel.demand_victim");
          default: reach("cancel.clean_moving_line");
        endcase
      end else if (demands.size() != 0 && env.ctrl.migration_commits != commits &&
                   accept_starts != starts && accept_commits == commits) begin
        reach("cancel.requests_queued_across_commit");
      end
      tb_note($sformatf(
              "cancel round %0d: kind %0d delay %0d, %0d committed, %0d cancelled, line in bank %0d",
              round, kind, delay, env.ctrl.migration_commits - commits,
              env.ctrl.migration_cancels - cancels, bank_of(line)));
      env.drain();
    end
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// Line A of a full set of core 0's yard moves into an empty way of core 1's yard, and core 2
// reads and core 3 writes A at a swept delay after the start. Requests that reach the locator
// before the commit cancel the move and wait in the conflict queue, and later ones are forwarded
// behind the Install. A move that commits releases A's way, so a fill to the set must take that
// way and leave the other fifteen lines in place.
class tb_test_migration_move_queued extends tb_test_migration_top_base;
  localparam int unsigned SWEEP = 48;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned step;
    int unsigned rounds;
    step = length_arg("delay_step", 2);
    rounds = SWEEP / step;
    window("move_queued.cancelled_with_requests_queued");
    window("move_queued.committed_with_requests_in_flight");
    window("move_queued.released_way_filled");
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_addr_t line;
      tb_addr_t others[$];
      tb_addr_t fill;
      tb_op op;
      tb_op demands[$];
      bit accepted_before_end[2];
      bit ended;
      bit committed;
      bit moved;
      int unsigned bankset;
      int unsigned set_index;
      int unsigned source_way;
      int unsigned delay;
      int unsigned waited;
      int unsigned starts;
      int unsigned commits;
      int unsigned moves;
      int unsigned cancels;
      int unsigned nacks;
      int unsigned victim_cancels;
      delay = round * step;
      bankset = round % cfg.num_banksets;
      set_index = 140 + round;
      set_migration(0);
      line = geometry.find_line(bankset, set_index, 0, 60000 + round * 40);
      set_lines(others, bankset, set_index, 0, 61000 + round * 40, WAYS - 1);
      make_lines_resident(others, 0);
      make_resident(line, 0);
      settle($sformatf("move round %0d setup", round));
      foreach (others[index]) expect_bank(others[index], 0, "move setup");
      expect_bank(line, 0, "move setup");
      source_way = way_of(line);

      // core 1 raises the candidate, and the demands follow the start
      set_migration(1);
      starts = env.ctrl.migration_starts;
      commits = env.ctrl.migration_commits;
      moves = env.ctrl.migration_moves;
      cancels = env.ctrl.migration_cancels;
      nacks = env.ctrl.migration_source_nacks + env.ctrl.migration_destination_nacks;
      victim_cancels = env.ctrl.migration_fill_victim_cancels +
          env.ctrl.migration_lock_victim_cancels;
      op = agent(1).load(line);
      waited = 0;
      while (env.ctrl.migration_starts == starts) begin
        env.wait_cycles(1);
        waited++;
        if (waited > COMMIT_LIMIT) begin
          tb_fail($sformatf("move round %0d: no migration started", round));
        end
      end
      expect_true(env.ctrl.migration_starts == starts + 1, $sformatf(
                  "move round %0d: %0d migrations started", round,
                  env.ctrl.migration_starts - starts));
      env.wait_cycles(delay);
      demands.push_back(agent(2).load(line));
      demands.push_back(agent(3).store(line, TB_PREFER_READ_UNIQUE));
      accepted_before_end = '{default: 1'b0};

      // The first commit or cancellation after the start ends the move, because no other
      // migration can start before the line is unlocked.
      ended = 1'b0;
      committed = 1'b0;
      moved = 1'b0;
      waited = 0;
      while (!ended || !demands[0].done || !demands[1].done || !op.done) begin
        if (!ended && env.ctrl.migration_commits != commits) begin
          ended = 1'b1;
          committed = 1'b1;
          moved = env.ctrl.migration_moves != moves;
        end else if (!ended && env.ctrl.migration_cancels != cancels) begin
          ended = 1'b1;
        end
        foreach (demands[index]) begin
          if (!ended && demands[index].requests.size() != 0 &&
              demands[index].requests[0].accepted) begin
            accepted_before_end[index] = 1'b1;
          end
        end
        env.wait_cycles(1);
        waited++;
        if (waited > SETTLE_LIMIT) tb_fail($sformatf("move round %0d: requests not done", round));
      end
      expect_true(!committed || moved, $sformatf(
                  "move round %0d: the migration into an empty way was a swap", round));

      // the fill check needs the set quiet
      set_migration(0);
      settle($sformatf("move round %0d", round));
      if (accepted_before_end[0] && accepted_before_end[1]) begin
        if (committed) begin
          reach("move_queued.committed_with_requests_in_flight");
        end else if (env.ctrl.migration_source_nacks + env.ctrl.migration_destination_nacks ==
                     nacks && env.ctrl.migration_fill_victim_cancels +
                     env.ctrl.migration_lock_victim_cancels == victim_cancels) begin
          reach("move_queued.cancelled_with_requests_queued");
        end
      end

      // a fill takes the released way, and a way left locked would evict one of the others
      if (bank_of(line) != 0) begin
        fill = geometry.find_line(bankset, set_index, 0, 62000 + round * 40);
        do_load(2, fill, op);
        settle($sformatf("move round %0d fill", round));
        expect_bank(fill, 0, "move fill");
        expect_true(way_of(fill) == int'(source_way), $sformatf(
                    "move round %0d: fill %h in way %0d, the line left way %0d", round, fill,
                    way_of(fill), source_way));
        foreach (others[index]) expect_bank(others[index], 0, "move fill neighbour");
        if (committed) reach("move_queued.released_way_filled");
      end
      tb_note($sformatf(
              "move round %0d: delay %0d after the start, %s, requests accepted before the end %b%b, %0d committed, %0d cancelled, line in bank %0d",
              round, delay, committed ? "committed" : "cancelled", accepted_before_end[0],
              accepted_before_end[1], env.ctrl.migration_commits - commits,
              env.ctrl.migration_cancels - cancels, bank_of(line)));
      env.drain();
    end
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// Fifteen ways of one set of core 0's yard fail tag parity, so the line in the last way is the
// only victim that a fill or a LockVictim can choose there. Core 1 reads that line, which starts
// its move to core 1's yard, and at a swept offset either core 2 misses on another line of the
// set (kind 0) or core 0 reads a line of the same set in core 2's yard, which starts a LockVictim
// in the set (kind 1). A victim report that names the moving line cancels its migration, and a
// LockVictim that finds the way locked by the Lock is answered with a Nack.
class tb_test_migration_victim_race extends tb_test_migration_top_base;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned OFFSETS = ROUNDS / 2;
  localparam int OFFSET_STEP = 3;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned bankset;
    int unsigned set_index;
    int unsigned holder;
    window("victim.fill_names_moving_line");
    window("victim.lock_victim_names_moving_line");
    window("nack.destination_no_way");
    bankset = 1 % cfg.num_banksets;
    set_index = 20;
    holder = 3;
    set_migration(0);
    agent(holder).hold_snoops = 1'b1;
    spoil_ways(bankset, set_index, 0, WAYS - 1, 80000, 2);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      tb_addr_t line;
      tb_addr_t other;
      tb_op op;
      tb_op other_op;
      int unsigned kind;
      int unsigned other_core;
      int offset;
      int unsigned starts;
      int unsigned cancels;
      int unsigned fill_cancels;
      int unsigned lock_cancels;
      int unsigned nacks;
      kind = round % 2;
      other_core = kind == 0 ? 2 : 0;
      offset = (int'(round / 2) - int'(OFFSETS / 2)) * OFFSET_STEP;
      set_migration(0);
      line = geometry.find_line(bankset, set_index, 0, 81000 + round * 40);
      load_alone(0, line, 1'b0);
      if (kind == 0) begin
        other = geometry.find_line(bankset, set_index, 0, 82000 + round * 40);
      end else begin
        other = geometry.find_line(bankset, set_index, 2, 83000 + round * 40);
        load_alone(2, other, 1'b0);
      end
      settle($sformatf("victim race round %0d setup", round), 1'b1);
      expect_true(bank_of(line) == 0 && way_of(line) == WAYS - 1, $sformatf(
                  "victim race round %0d: line %h in bank %0d way %0d, expected the last way of bank 0",
                  round, line, bank_of(line), way_of(line)));

      set_migration(1);
      starts = env.ctrl.migration_starts;
      cancels = env.ctrl.migration_cancels;
      fill_cancels = env.ctrl.migration_fill_victim_cancels;
      lock_cancels = env.ctrl.migration_lock_victim_cancels;
      nacks = env.ctrl.migration_destination_nacks;
      if (offset >= 0) begin
        op = agent(1).load(line);
        env.wait_cycles(offset);
        other_op = agent(other_core).load(other);
      end else begin
        other_op = agent(other_core).load(other);
        env.wait_cycles(-offset);
        op = agent(1).load(line);
      end
      env.wait_op(op);
      env.wait_op(other_op);
      settle($sformatf("victim race round %0d", round), 1'b1);
      if (env.ctrl.migration_fill_victim_cancels != fill_cancels) begin
        reach("victim.fill_names_moving_line");
      end
      if (env.ctrl.migration_lock_victim_cancels != lock_cancels) begin
        reach("victim.lock_victim_names_moving_line");
      end
      if (env.ctrl.migration_destination_nacks != nacks) reach("nack.destination_no_way");
      tb_note($sformatf(
              "victim race round %0d: kind %0d offset %0d, %0d started, %0d cancelled, %0d by a fill victim, %0d by a LockVictim, %0d Nacks, line in bank %0d",
              round, kind, offset, env.ctrl.migration_starts - starts,
              env.ctrl.migration_cancels - cancels,
              env.ctrl.migration_fill_victim_cancels - fill_cancels,
              env.ctrl.migration_lock_victim_cancels - lock_cancels,
              env.ctrl.migration_destination_nacks - nacks, bank_of(line)));
      set_migration(0);
      evict_alone(1, line);
      evict_alone(other_core, other);
    end

    // the parity eviction of the first failing way goes on, and the others are found later
    agent(holder).hold_snoops = 1'b0;
    settle("snoops released");
    env.drain();
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// A candidate waits in the engine's queue while its line leaves its way and is filled into the
// same way again with a tag parity fault, so the Lock of the start finds no valid copy and the
// source bank answers it with a Nack. To hold the queue, every slot is started toward one set of
// core 2's yard in which a fill has no way to choose: fifteen ways fail tag parity and the last
// one is busy with a read that waits for the snoop that core 3 holds. The victim choice of that
// fill stays pending, so no slot can send its Lock.
class tb_test_migration_source_nack extends tb_test_migration_top_base;
  localparam int unsigned BLOCKED_BANK = 2;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t line;
    tb_addr_t busy;
    tb_addr_t parked;
    tb_addr_t movers[$];
    tb_op held;
    tb_op parked_op;
    int unsigned bankset;
    int unsigned blocked_set;
    int unsigned set_index;
    int unsigned starts;
    int unsigned nacks;
    int unsigned cancels;
    int unsigned holder;
    window("nack.source_tag_parity");
    holder = 3;
    bankset = 1 % cfg.num_banksets;
    blocked_set = 24;
    set_index = 12;
    set_migration(0);

    // the line alone in way 0 of its set, the movers in core 1's yard and the busy line in way 0
    // of the blocked set, owned by the holder
    busy = geometry.find_line(bankset, blocked_set, BLOCKED_BANK, 91000);
    parked = geometry.find_line(bankset, blocked_set, BLOCKED_BANK, 92000);
    set_lines(movers, bankset, blocked_set, 1, 93000, MIGRATION_SLOTS);
    make_lines_resident(movers, 1);
    line = geometry.find_line(bankset, set_index, 0, 94000);
    make_resident(line, 0);
    begin
      tb_op op;
      do_store(holder, busy, op, TB_PREFER_READ_UNIQUE);
    end
    settle("source nack setup");
    expect_true(way_of(line) == 0 && way_of(busy) == 0, $sformatf(
                "line %h in way %0d and busy line %h in way %0d, expected way 0", line,
                way_of(line), busy, way_of(busy)));

    // the fill of the parked line waits for a way
    agent(holder).hold_snoops = 1'b1;
    spoil_ways(bankset, blocked_set, BLOCKED_BANK, WAYS - 1, 90000, 1);
    held = agent(0).load(busy);
    env.wait_cycles(200);
    parked_op = agent(1).load(parked);
    env.wait_cycles(200);
    // The parked fill reaches core 1 as a forwarded fill, but its Allocate finds no way, so the
    // line is installed nowhere and the victim choice of the set stays pending.
    expect_true(!held.done && bank_of(parked) < 0, $sformatf(
                "the blocked set did not hold its requests (busy read done %0b, parked line in bank %0d)",
                held.done, bank_of(parked)));

    // Every slot waits for the victim choice in the blocked set. Core 2 keeps the lines, because
    // its Evict would cancel their migrations.
    set_migration(1);
    starts = env.ctrl.migration_starts;
    foreach (movers[index]) load_alone(2, movers[index], 1'b1);
    env.wait_cycles(200);
    expect_true(env.ctrl.migration_starts == starts + MIGRATION_SLOTS, $sformatf(
                "%0d migrations started toward the blocked set, expected %0d",
                env.ctrl.migration_starts - starts, MIGRATION_SLOTS));

    // the candidate of the line waits while the line leaves way 0 and comes back with a bad tag
    load_alone(2, line, 1'b0);
    env.wait_cycles(200);
    expect_true(env.ctrl.migration_starts == starts + MIGRATION_SLOTS,
                "the line started while every slot was taken");
    set_migration(0);
    start_maint(line, MAINT_INVALIDATE);
    wait_clean(line);
    arm_injection(2, 0, 0, bankset);
    load_alone(2, line, 1'b1);
    expect_true(way_of(line) == 0 && tb_copy::parity_ways(bankset, 0, set_index % cfg.bank_kb) == 1,
                $sformatf("line %h came back to way %0d with %0d failing ways, expected way 0",
                          line, way_of(line),
                          tb_copy::parity_ways(bankset, 0, set_index % cfg.bank_kb)));

    // the slots end, the queued start is taken and its Lock is refused
    set_migration(1);
    nacks = env.ctrl.migration_source_nacks;
    cancels = env.ctrl.migration_cancels;
    agent(holder).hold_snoops = 1'b0;
    env.wait_op(held);
    env.wait_op(parked_op);
    settle("source nack");
    set_migration(0);
    if (env.ctrl.migration_source_nacks != nacks) reach("nack.source_tag_parity");
    tb_note($sformatf(
            "source nack: %0d started, %0d cancelled, %0d source Nacks, line in bank %0d",
            env.ctrl.migration_starts - starts, env.ctrl.migration_cancels - cancels,
            env.ctrl.migration_source_nacks - nacks, bank_of(line)));

    // the bad tag is found by a forwarded read and the line is evicted
    begin
      tb_op op;
      do_load(1, line, op);
    end
    env.drain();
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// A single-bit error and a double-bit error are injected in the data of a line in core 2's yard,
// which then moves into the yard of core 1. The first is corrected and logged by each bank read
// before the move and by none after it, the second stays poisoned and is never delivered clean.
// Last, the same single-bit error is injected in the yard of core 0 without a migration.
class tb_test_migration_ecc extends tb_test_migration_top_base;
  localparam int unsigned SOURCE = 2;

  function new(tb_env env);
    super.new(env);
  endfunction

  task migrate(tb_addr_t line, string text);
    tb_op op;
    int unsigned commits;
    set_migration(1);
    commits = env.ctrl.migration_commits;
    do_load(1, line, op);
    expect_served(op, SERVED_FAR, text);
    wait_commit(commits, text);
    set_migration(0);
    settle(text);
    expect_bank(line, 1, text);
    do_evict(1, line, op);
  endtask

  // The filling core must leave with an Evict. Its copy came clean from the fill buffer, so a
  // WriteBack would overwrite the flipped line in the bank and leave no error to find.
  task make_resident_flipped(tb_addr_t line, int unsigned core);
    tb_op op;
    do_load(core, line, op);
    do_evict(core, line, op, TB_PREFER_EVICT);
  endtask

  // a read with migration disabled logs the error before anything moves
  task read_corrected(int unsigned core, tb_addr_t line, string text);
    tb_op op;
    do_load(core, line, op);
    expect_true(op.value.poison == 0, {text, ": corrected line delivered poisoned"});
    do_evict(core, line, op);
    env.wait_cycles(4);
    expect_error(ERROR_CORRECTABLE, line, text);
  endtask

  task body();
    tb_addr_t line;
    tb_op op;
    bit valid;
    int unsigned logged_before;
    int unsigned logged_after;
    tb_addr_t logged;
    set_migration(0);

    // correctable: the forwarded read that raises the candidate and the Lock read each correct
    // the beat
    line = geometry.find_line(1, 70, SOURCE, 60000);
    arm_injection(0, 77, SOURCE, 1);
    make_resident_flipped(line, 0);
    read_error(ERROR_CORRECTABLE, valid, logged_before, logged);
    migrate(line, "correctable");
    env.wait_cycles(4);
    read_error(ERROR_CORRECTABLE, valid, logged_after, logged);
    expect_true(valid && logged == line, $sformatf(
                "correctable: error record valid %b line %h, expected line %h", valid, logged,
                line));
    expect_true(logged_after == logged_before + 2, $sformatf(
                "correctable: %0d errors logged by the access and the move, expected 2",
                logged_after - logged_before));
    for (int unsigned read = 0; read < 3; read++) begin
      do_load(1, line, op);
      expect_true(op.value.poison == 0, "correctable: corrected line delivered poisoned");
      expect_served(op, SERVED_YARD, "correctable after the move");
      do_evict(1, line, op);
    end
    env.wait_cycles(4);
    read_error(ERROR_CORRECTABLE, valid, logged_before, logged);
    expect_true(logged_before == logged_after, $sformatf(
                "correctable: %0d errors logged by reads of the moved line",
                logged_before - logged_after));
    expect_no_error(ERROR_UNCORRECTABLE, "correctable");

    // uncorrectable: the poisoned beat moves with the line
    line = geometry.find_line(1, 71, SOURCE, 61000);
    arm_injection(1, 300, SOURCE, 1);
    make_resident_flipped(line, 0);
    migrate(line, "uncorrectable");
    env.wait_cycles(4);
    expect_error(ERROR_UNCORRECTABLE, line, "uncorrectable");
    for (int unsigned core = 0; core < 3; core++) begin
      do_load(core, line, op);
      expect_true(op.value.poison == 2'b10, $sformatf(
                  "uncorrectable: core %0d read the moved line with poison %b, expected 10", core,
                  op.value.poison));
    end
    do_store(2, line, op, TB_PREFER_READ_UNIQUE);
    expect_true(op.value.poison == 2'b10, "uncorrectable: M grant lost the poison");
    env.drain();

    // the yard of core 0, filled by core 0 itself
    clear_error(ERROR_CORRECTABLE);
    line = geometry.find_line(1, 72, 0, 62000);
    arm_injection(0, 77, 0, 1);
    make_resident_flipped(line, 0);
    read_corrected(3, line, "correctable in the yard of core 0");
    env.read_back();
    settle("end");
  endtask
endclass

// random traffic with migration at thresholds of one, checked by the reference model and by the
// copy invariants, and required to commit and cancel migrations
class tb_test_migration_random extends tb_test_random;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    tb_copy::start(geometry, env.ref_model);
  endfunction

  task body();
    bit [APB_DATA_W-1:0] value;
    int unsigned lines;
    value = '0;
    value[MIGRATION_ENABLE] = 1'b1;
    value[MIGRATION_YARD_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    value[MIGRATION_HUB_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    reg_write(REG_MIGRATION, value);
    value = '0;
    value[RATE_TOKENS_LSB+:RATE_TOKENS_W] = RATE_TOKENS_W'(8);
    value[RATE_PERIOD_LSB+:RATE_PERIOD_W] = RATE_PERIOD_W'(8);
    reg_write(REG_RATE, value);
    super.body();
    env.wait_idle();
    env.wait_cycles(2000);
    lines = tb_copy::check_quiet("end of random traffic");
    tb_note($sformatf(
            "migration random: since the last reset %0d committed, %0d moves, %0d cancelled; %0d locator writes, %0d resident lines, at most %0d bank copies of a line",
            env.ctrl.migration_commits, env.ctrl.migration_moves, env.ctrl.migration_cancels,
            tb_copy::locator_writes, lines, tb_copy::most_bank_copies));
    expect_at_end(env.ctrl.migration_commits != 0, "migration random: no migration committed");
    expect_at_end(env.ctrl.migration_cancels != 0, "migration random: no migration cancelled");
  endtask
endclass

// Core 0 reads a shared line in its own yard while its hub probe is stuck in the near-probe queue
// of a hub sub-bank whose transaction table is full. The read makes the line a candidate for the
// hub, so the line must wait for the fence, which waits for the stuck probe, before it leaves the
// yard and is placed in that sub-bank. Owners of the busy lines hold their snoops to keep the
// table full.
class tb_test_migration_delayed_probe extends tb_test_migration_top_base;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned HOLD_CYCLES = 400;

  function new(tb_env env);
    super.new(env);
  endfunction

  // Eight cores: cores 4 to 7 own two busy lines each, cores 1 to 4 take the eight entries and
  // core 5 waits at the head of the near-probe queue.
  task fill_eight(int unsigned bankset, int unsigned set_index, int unsigned round,
                  ref tb_op blockers[$], ref int unsigned owners[$]);
    tb_addr_t busy[$];
    tb_op op;
    for (int unsigned owner = 0; owner < 4; owner++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        busy.push_back(geometry.find_line(bankset, set_index + 4 * (1 + 2 * owner + index) %
                                          cfg.bank_kb, cfg.num_cores, 71000 + round * 40));
        do_store(4 + owner, busy[$], op, TB_PREFER_READ_UNIQUE);
      end
      owners.push_back(4 + owner);
    end
    settle($sformatf("delayed probe round %0d setup", round));
    foreach (owners[index]) agent(owners[index]).hold_snoops = 1'b1;
    for (int unsigned index = 0; index < 8; index++) begin
      int unsigned core;
      core = index < 6 ? 1 + index / 2 : 4;
      blockers.push_back(agent(core).load(busy[index < 6 ? index + 2 : index - 6 + 4]));
    end
    env.wait_cycles(30);
    blockers.push_back(agent(5).load(busy[6]));
    env.wait_cycles(10);
  endtask

  // Four cores hold only eight hub credits per sub-bank, one of which core 0 keeps for the
  // probe. Commands take the missing entries, so they go first while two entries are free: a
  // clean of a busy line and the Allocates of two misses whose memory reads are held.
  task fill_four(int unsigned bankset, int unsigned set_index, int unsigned round,
                 ref tb_op blockers[$], ref int unsigned owners[$], output tb_addr_t cleaned);
    tb_addr_t busy[$];
    tb_op op;
    int unsigned cores[$];
    int unsigned lines[$];
    for (int unsigned index = 0; index < 4; index++) begin
      busy.push_back(geometry.find_line(bankset, set_index + 4 * (1 + index) % cfg.bank_kb,
                                        cfg.num_cores, 71000 + round * 40));
      do_store(2 + index / 2, busy[$], op, TB_PREFER_READ_UNIQUE);
    end
    owners = '{2, 3};
    settle($sformatf("delayed probe round %0d setup", round));
    foreach (owners[index]) agent(owners[index]).hold_snoops = 1'b1;
    cleaned = busy[3];
    start_clean(cleaned);
    env.wait_cycles(40);
    hold_reads(1'b1);
    for (int unsigned index = 0; index < 2; index++) begin
      blockers.push_back(agent(1 + index).load(geometry.find_line(
          bankset, set_index + 4 * (5 + index) % cfg.bank_kb, cfg.num_cores,
          72000 + round * 40)));
    end
    env.wait_cycles(60);
    cores = '{1, 3, 2, 1, 3, 2, 0};
    lines = '{0, 0, 2, 2, 1, 3, 1};
    foreach (cores[index]) blockers.push_back(agent(cores[index]).load(busy[lines[index]]));
    env.wait_cycles(40);
  endtask

  function void release_owners(int unsigned owners[$]);
    foreach (owners[index]) agent(owners[index]).hold_snoops = 1'b0;
    hold_reads(1'b0);
  endfunction

  task body();
    window("delayed_probe.started_while_stuck");
    window("delayed_probe.committed_after_answer");
    expect_true(cfg.num_cores == 4 || cfg.num_cores == 8,
                "the delayed probe fills a table with four or eight cores");
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      tb_addr_t line;
      tb_addr_t cleaned;
      tb_op op;
      tb_op blockers[$];
      tb_op probe;
      int unsigned owners[$];
      int unsigned bankset;
      int unsigned set_index;
      int unsigned starts;
      int unsigned commits;
      int unsigned accept_starts;
      int unsigned accept_commits;
      int unsigned accept_cancels;
      int unsigned answers;
      int start_wait;
      int answer_wait;
      bankset = round % cfg.num_banksets;
      set_index = 8 * round + 4 + round % 4;
      set_migration(0);

      // the line is shared by cores 0 and 1 in core 0's yard, then held by core 1 alone
      line = geometry.find_line(bankset, set_index, 0, 70000 + round * 40);
      do_load(0, line, op);
      do_load(1, line, op);
      do_evict(0, line, op);

      cleaned = '0;
      if (cfg.num_cores == 8) fill_eight(bankset, set_index, round, blockers, owners);
      else fill_four(bankset, set_index, round, blockers, owners, cleaned);

      // The core sees the yard answer at once, so the wait of the hub probe is taken from the
      // first hub answer to core 0 after the probe is accepted. Any earlier hub probe of core 0
      // is held by the same table, so that answer comes no later than the probe's own.
      set_migration(1);
      starts = env.ctrl.migration_starts;
      commits = env.ctrl.migration_commits;
      probe = agent(0).load(line);
      wait_accept(probe, accept_starts, accept_commits, accept_cancels);
      answers = env.ctrl.hub_answers[0];
      start_wait = -1;
      answer_wait = -1;
      for (int cycle = 0; cycle < int'(HOLD_CYCLES) || answer_wait < 0; cycle++) begin
        if (cycle == int'(HOLD_CYCLES)) release_owners(owners);
        if (start_wait < 0 && env.ctrl.migration_starts != starts) start_wait = cycle;
        if (answer_wait < 0 && env.ctrl.hub_answers[0] != answers) answer_wait = cycle;
        if (cycle > int'(SETTLE_LIMIT)) tb_fail("core 0 got no hub answer");
        env.wait_cycles(1);
      end
      release_owners(owners);
      env.wait_op(probe);
      wait_ops(blockers);
      if (cleaned != '0) wait_clean(cleaned);
      settle($sformatf("delayed probe round %0d", round));
      if (start_wait >= 0 && start_wait < answer_wait && answer_wait > int'(HOLD_CYCLES / 2)) begin
        reach("delayed_probe.started_while_stuck");
      end
      if (env.ctrl.migration_commits != commits && bank_of(line) == int'(cfg.num_cores)) begin
        reach("delayed_probe.committed_after_answer");
      end
      tb_note($sformatf(
              "delayed probe round %0d: core 0 answered from %s, started after %0d cycles, first hub answer after %0d cycles, line in bank %0d",
              round, tb_served_name(probe.last_request().served), start_wait, answer_wait,
              bank_of(line)));
      env.drain();
    end
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass

// A fill's victim keeps its tag in its locked way until the fill installs. The victim line is
// filled again into another way of the set and starts a migration from there, while the first
// fill's memory read is held, so the old tag is still in the locked way at the start.
class tb_test_migration_locked_victim extends tb_test_migration_top_base;
  localparam int unsigned START_LIMIT = 4000;

  function new(tb_env env);
    super.new(env);
  endfunction

  // the way of a bank and set in which the locator table names a line, or -1
  function int named_way(int unsigned bankset, int unsigned bank, int unsigned set_index,
                         tb_addr_t line);
    for (int way = 0; way < WAYS; way++) begin
      if (tb_copy::named_here(tb_copy::place_key(bankset, bank, way, set_index % cfg.bank_kb),
                              tb_copy::addr_key(line))) begin
        return way;
      end
    end
    return -1;
  endfunction

  task body();
    int unsigned bankset;
    int unsigned set_index;
    int unsigned holder;
    int unsigned port;
    int unsigned starts;
    int unsigned waited;
    tb_addr_t lines[$];
    tb_addr_t filling;
    tb_addr_t victim;
    tb_op fill_op;
    tb_op op;
    bankset = 1 % cfg.num_banksets;
    set_index = 24;
    holder = cfg.num_cores - 1;
    set_migration(0);

    // two usable ways, the others held in tag parity error
    agent(holder).hold_snoops = 1'b1;
    spoil_ways(bankset, set_index, 0, WAYS - 2, 84000, 2);
    set_lines(lines, bankset, set_index, 0, 85000, 2);
    foreach (lines[index]) load_alone(0, lines[index], 1'b0);
    settle("locked victim setup", 1'b1);

    // a fill whose memory read is held takes one of them as its victim
    filling = geometry.find_line(bankset, set_index, 0, 86000);
    port = geometry.mem_port(filling);
    env.memories[port].hold_read_lines[filling] = 1'b1;
    fill_op = agent(1).load(filling);
    victim = '0;
    waited = 0;
    while (victim == '0) begin
      env.wait_cycles(1);
      waited++;
      expect_true(waited < START_LIMIT, "the held fill reported no victim");
      foreach (lines[index]) begin
        if (named_way(bankset, 0, set_index, lines[index]) < 0 &&
            named_way(bankset, 0, set_index, filling) >= 0) begin
          victim = lines[index];
        end
      end
    end
    env.wait_cycles(SETTLE_CYCLES);

    // the victim comes back into the other way and moves to core 2's yard
    load_alone(0, victim, 1'b0);
    expect_true(tb_copy::copies_of(victim) == 2, $sformatf(
                "line %h has %0d bank copies, expected its live copy and its locked victim way",
                victim, tb_copy::copies_of(victim)));
    set_migration(1);
    starts = env.ctrl.migration_starts;
    op = agent(2).load(victim);
    env.wait_op(op);
    waited = 0;
    while (env.ctrl.migration_starts == starts) begin
      env.wait_cycles(1);
      waited++;
      expect_true(waited < START_LIMIT, "no migration of the refilled victim started");
    end
    tb_note($sformatf("locked victim: line %h migrates with %0d bank copies", victim,
                      tb_copy::copies_of(victim)));

    env.memories[port].hold_read_lines.delete(filling);
    env.wait_op(fill_op);
    agent(holder).hold_snoops = 1'b0;
    set_migration(0);
    settle("locked victim end");
    env.read_back();
  endtask
endclass
