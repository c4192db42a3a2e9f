// Directed migration tests. The expected locations follow the migration policy: a line used by one
// core belongs in that core's yard, a line used by two cores belongs in the hub, and a bank raises a
// candidate when the migration counter of a misplaced line reaches the threshold.
virtual class tb_test_migration_base extends tb_test;
  localparam int unsigned THRESHOLD = 2;
  localparam int unsigned COMMIT_WAIT = 3000;

  function new(tb_env env);
    super.new(env);
  endfunction

  task enable_migration();
    bit [APB_DATA_W-1:0] value;
    value = '0;
    value[MIGRATION_ENABLE] = 1'b1;
    value[MIGRATION_YARD_LSB+:THRESHOLD_W] = THRESHOLD_W'(THRESHOLD);
    value[MIGRATION_HUB_LSB+:THRESHOLD_W] = THRESHOLD_W'(THRESHOLD);
    reg_write(REG_MIGRATION, value);
    value = '0;
    value[RATE_TOKENS_LSB+:RATE_TOKENS_W] = RATE_TOKENS_W'(8);
    value[RATE_PERIOD_LSB+:RATE_PERIOD_W] = RATE_PERIOD_W'(16);
    reg_write(REG_RATE, value);
  endtask

  // one load and its eviction, so that the next load is served by the L2 again
  task touch(int unsigned core, tb_addr_t addr, output cm_served_e served);
    tb_op op;
    do_load(core, addr, op);
    served = op.last_request().served;
    do_evict(core, addr, op);
  endtask

  task expect_served(int unsigned core, tb_addr_t addr, cm_served_e expected, string text);
    cm_served_e served;
    touch(core, addr, served);
    expect_true(served == expected, $sformatf(
                "%s: core %0d line %h served from %s, expected %s",
                text,
                core,
                addr,
                tb_served_name(
                    served
                ),
                tb_served_name(
                    expected
                )
                ));
  endtask

  task wait_commit(int unsigned commits_before, string text);
    int unsigned waited;
    waited = 0;
    while (env.ctrl.migration_commits == commits_before && waited < COMMIT_WAIT) begin
      env.wait_cycles(1);
      waited++;
    end
    expect_true(env.ctrl.migration_commits > commits_before, $sformatf(
                "%s: no migration committed within %0d cycles", text, COMMIT_WAIT));
    env.wait_idle();
  endtask

  // A line brought in by core user and read until the counter reaches the threshold. The read
  // that raises the candidate keeps the line in the L1 until the migration has committed,
  // because an Evict that reaches the locator before the commit cancels the migration.
  task make_candidate(int unsigned user, tb_addr_t addr, int unsigned commits_before, string text);
    cm_served_e served;
    tb_op op;
    touch(user, addr, served);
    for (int unsigned access = 1; access < THRESHOLD; access ++) begin
      touch(user, addr, served);
    end
    do_load(user, addr, op);
    wait_commit(commits_before, text);
    do_evict(user, addr, op);
  endtask
endclass

// a private line moves into its user's yard by swapping with a victim there
class tb_test_migration_swap extends tb_test_migration_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t    addr;
    tb_addr_t    fill[$];
    int unsigned commits_before;
    int unsigned moves;
    int unsigned moved_in;
    enable_migration();
    addr = geometry.find_line(0, 9, 0, 5000);

    // the user's yard set holds only valid lines, so the victim is one of them
    for (int index = 0; index < WAYS; index++) begin
      tb_addr_t line;
      line = geometry.find_line(0, 9, 1, 7000 + index * 64);
      while (line inside {fill}) line = geometry.find_line(0, 9, 1, int'(geometry.tag(line)) + 1);
      fill.push_back(line);
      make_resident(line, 1);
    end

    commits_before = env.ctrl.migration_commits;
    moves = env.ctrl.migration_moves;
    make_candidate(1, addr, commits_before, "swap");
    expect_true(env.ctrl.migration_moves == moves, "swap: the migration found an empty way");
    expect_served(1, addr, SERVED_YARD, "swap");

    // exactly one of the user's lines went to the yard the line left
    moved_in = 0;
    foreach (fill[index]) begin
      cm_served_e served;
      touch(0, fill[index], served);
      if (served == SERVED_YARD) moved_in++;
      else
        expect_true(served == SERVED_FAR, $sformatf(
                    "swap: line %h served from %s", fill[index], tb_served_name(served)));
    end
    expect_true(moved_in == 1, $sformatf("swap: %0d victims in the source yard", moved_in));
    $display("migration_swap: %0d commits, victim found in the source yard",
             env.ctrl.migration_commits - commits_before);
  endtask
endclass

// a line that two cores read moves to the hub
class tb_test_migration_hub extends tb_test_migration_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t    addr;
    tb_op        op;
    cm_served_e  served;
    int unsigned commits_before;
    enable_migration();
    addr = geometry.find_line(0, 11, 0, 9000);
    do_load(0, addr, op);
    commits_before = env.ctrl.migration_commits;
    for (int unsigned access = 1; access < THRESHOLD; access ++) begin
      touch(1, addr, served);
      expect_true(served == SERVED_FAR, "hub: access ahead of the migration not served far");
    end
    do_load(1, addr, op);
    expect_true(op.last_request().served == SERVED_FAR,
                "hub: access that raises the candidate not served far");
    wait_commit(commits_before, "hub");
    do_evict(1, addr, op);
    expect_served(2, addr, SERVED_HUB, "hub");
    do_evict(0, addr, op);
    $display("migration_hub: shared line served from the hub after %0d commit(s)",
             env.ctrl.migration_commits - commits_before);
  endtask
endclass

// a private line moves into an empty way of its user's yard
class tb_test_migration_move extends tb_test_migration_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t    addr;
    int unsigned commits_before;
    int unsigned moves;
    enable_migration();
    addr = geometry.find_line(0, 13, 0, 11000);
    commits_before = env.ctrl.migration_commits;
    moves = env.ctrl.migration_moves;
    make_candidate(2, addr, commits_before, "move");
    expect_true(env.ctrl.migration_moves == moves + 1, "move: the migration was not a move");
    expect_served(2, addr, SERVED_YARD, "move");
    expect_served(0, addr, SERVED_FAR, "move");
  endtask
endclass

// requests from other cores reach the locator while a migration is in flight and cancel it
class tb_test_migration_cancel extends tb_test_migration_base;
  localparam int unsigned TRIALS = 12;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned cancels;
    int unsigned commits;
    enable_migration();
    cancels = env.ctrl.migration_cancels;
    commits = env.ctrl.migration_commits;
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      tb_addr_t   addr;
      tb_op       ops    [$];
      cm_served_e served;
      addr = geometry.find_line(0, 20 + trial, 0, 13000 + trial * 97);
      touch(1, addr, served);
      touch(1, addr, served);
      // The access that raises the candidate, then demand requests a few cycles after it is
      // sent. A migration can commit before a request sent after the access has completed
      // reaches the locator, so the delays count from the access's issue.
      ops.push_back(agent(1).load(addr));
      env.wait_cycles(trial * 4);
      ops.push_back(agent(2).load(addr));
      ops.push_back(agent(3).store(addr));
      foreach (ops[index]) env.wait_op(ops[index]);
      env.wait_idle();
    end
    $display("migration_cancel: %0d trials, %0d cancelled, %0d committed", TRIALS,
             env.ctrl.migration_cancels - cancels, env.ctrl.migration_commits - commits);
    expect_true(env.ctrl.migration_cancels > cancels, "cancel: no migration was cancelled");
  endtask
endclass
