// A parity eviction of a yard way ends with INJECT.KIND 3 armed, so the emptied way keeps a
// flipped tag. A burst of near probes of the set from the bank's own core starts at a later point
// of the eviction in every round, so that some probe finds the empty way in the cycles around the
// eviction's last step. Half of the probes hit resident lines and half miss, so that data answers
// and victim reports keep the response port busy. The report must reach the locator after the
// eviction's OP_CMD_DONE. A report that arrived first would be dropped there, and the way would
// never be repaired nor any later way of the bank reported.
class tb_test_parity_overtake extends tb_test_parity_empty_base;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned PROBES = 12;
  localparam int unsigned HOLD_CYCLES = 100;
  localparam int unsigned ANSWER_LIMIT = 20000;

  function new(tb_env env);
    super.new(env);
  endfunction

  task wait_reports(longint unsigned expected, string text);
    int unsigned waited = 0;
    while (tb_copy::parity_events < expected) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 2000) tb_fail($sformatf("%s: no parity report", text));
    end
  endtask

  task body();
    int unsigned bankset;
    int unsigned bank;
    int unsigned holder;
    bit valid;
    int unsigned count_start;
    int unsigned count_end;
    tb_addr_t logged;
    prepare();
    bankset = 0;
    bank = 1;
    holder = cfg.num_cores - 1;
    read_error(ERROR_TAG_PARITY, valid, count_start, logged);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      int unsigned set;
      int unsigned offset;
      longint unsigned events;
      tb_addr_t line;
      tb_addr_t resident[$];
      tb_op ops[$];
      tb_op op;
      string text;
      set = (12 + round) % cfg.bank_kb;
      offset = 10 + 3 * round;
      text = $sformatf("round %0d, probes from %0d cycles after the release", round, offset);

      // lines that the probes will hit, with no L1 copy
      for (int unsigned probe = 0; probe < PROBES / 2; probe++) begin
        resident.push_back(new_line(bankset, set, bank));
        make_resident(resident[probe], 0);
      end

      // a valid line with a flipped tag, then an empty-way flip for its eviction
      line = new_line(bankset, set, bank);
      arm_injection(int'(INJECT_TAG_PARITY), 0, bank, bankset);
      do_load(0, line, op);
      env.wait_cycles(20);
      expect_true(tb_copy::parity_ways(bankset, bank, set) == 1, $sformatf(
                  "%s: set %0d of bank %0d holds no way in parity error", text, set, bank));
      arm_injection(int'(INJECT_TAG_EMPTY), 0, bank, bankset);

      // the eviction waits for the holder's answer to its Invalidate
      events = tb_copy::parity_events;
      agent(holder).hold_snoops = 1'b1;
      ops.push_back(agent(2).load(line));
      wait_reports(events + 1, text);
      env.wait_cycles(HOLD_CYCLES);
      agent(holder).hold_snoops = 1'b0;

      // near probes of the set, one a cycle
      env.wait_cycles(offset);
      for (int unsigned probe = 0; probe < PROBES; probe++) begin
        if (probe % 2 == 0) ops.push_back(agent(1).load(resident[probe/2]));
        else ops.push_back(agent(1).load(new_line(bankset, set, bank)));
        env.wait_cycles(1);
      end

      foreach (ops[index]) env.wait_op(ops[index], ANSWER_LIMIT);
      env.wait_idle();
      expect_true(tb_copy::parity_ways(bankset, bank, set) == 0, $sformatf(
                  "%s: %0d ways of set %0d still fail parity", text,
                  tb_copy::parity_ways(bankset, bank, set), set));
      expect_true(tb_copy::parity_events == events + 2, $sformatf(
                  "%s: %0d parity reports, expected one for the valid way and one for the empty way",
                  text, tb_copy::parity_events - events));
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end

    read_error(ERROR_TAG_PARITY, valid, count_end, logged);
    expect_true(valid && count_end == count_start + 2 * ROUNDS, $sformatf(
                "%0d rounds logged %0d tag parity errors", ROUNDS, count_end - count_start));
    env.read_back();
  endtask
endclass
