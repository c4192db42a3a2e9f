// One bank holds two ways in tag parity error, in two sets. The first is reported and its
// eviction waits for a core that holds its snoops, while a forward finds the second way and a near
// probe finds the first way again. Neither may be reported until that eviction ends, so each way
// is reported and logged once.
class tb_test_parity_one_report extends tb_test;
  localparam int unsigned HOLD_CYCLES = 600;
  localparam int unsigned ANSWER_LIMIT = 8000;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned bankset;
    int unsigned bank;
    int unsigned holder;
    int unsigned sets[2];
    int unsigned waited;
    tb_addr_t lines[2];
    tb_op ops[$];
    tb_op op;
    longint unsigned events;
    bit valid;
    int unsigned count_start;
    int unsigned count_end;
    tb_addr_t logged;
    disable_migration();
    bankset = 0;
    bank = 1;
    holder = cfg.num_cores - 1;
    sets = '{8, 9};
    foreach (lines[index]) begin
      lines[index] = geometry.find_line(bankset, sets[index], bank, 300 + 100 * index);
    end
    read_error(ERROR_TAG_PARITY, valid, count_start, logged);

    // both lines installed with a flipped tag, and neither set looked up since
    foreach (lines[index]) begin
      arm_injection(int'(INJECT_TAG_PARITY), 0, bank, bankset);
      do_load(0, lines[index], op);
    end
    env.wait_cycles(20);
    foreach (lines[index]) begin
      expect_true(tb_copy::parity_ways(bankset, bank, sets[index]) == 1, $sformatf(
                  "set %0d of bank %0d holds no way in parity error", sets[index], bank));
    end
    events = tb_copy::parity_events;

    // the first report's eviction waits for the holder's answer to its Invalidate
    agent(holder).hold_snoops = 1'b1;
    ops.push_back(agent(2).load(lines[0]));
    waited = 0;
    while (tb_copy::parity_events == events) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 2000) tb_fail("the forward to the first way sent no parity report");
    end

    // the second way by a forward, then the first way again by core 1's near probe
    ops.push_back(agent(2).load(lines[1]));
    env.wait_cycles(100);
    ops.push_back(agent(1).load(lines[0]));
    env.wait_cycles(HOLD_CYCLES);
    expect_true(tb_copy::parity_events == events + 1, $sformatf(
                "%0d parity reports while the first eviction waits",
                tb_copy::parity_events - events));
    agent(holder).hold_snoops = 1'b0;

    foreach (ops[index]) env.wait_op(ops[index], ANSWER_LIMIT);
    env.wait_idle();
    read_error(ERROR_TAG_PARITY, valid, count_end, logged);
    expect_true(valid && count_end == count_start + 2, $sformatf(
                "two ways in tag parity error logged %0d times", count_end - count_start));
    expect_true(tb_copy::parity_events == events + 2, $sformatf(
                "%0d parity reports for two ways", tb_copy::parity_events - events));
    env.read_back();
  endtask
endclass
