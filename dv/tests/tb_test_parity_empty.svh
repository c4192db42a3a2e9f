// Tag parity errors on empty ways. A tag flip armed with KIND 3 lands on the tag write that empties
// a way, here the invalidation of a maintenance operation by address, so the way is empty and fails
// parity. Fills of the set must find the error, repair the way and use all sixteen ways again, and
// each way in error must be logged exactly once.
virtual class tb_test_parity_empty_base extends tb_test_maint_base;
  localparam int unsigned FILL_LIMIT = 3 * WAYS;

  // every line that the test sent to a set with a way in error
  tb_addr_t filled[$];
  int unsigned next_tag;

  function new(tb_env env);
    super.new(env);
  endfunction

  // A resident line of the bank is invalidated with a tag flip on its way. No near probe may
  // reach the set in between, so the caller makes the line resident beforehand.
  task break_way(tb_addr_t addr, int unsigned bank, output int unsigned way);
    int held_bank;
    int held_way;
    int unsigned bankset;
    int unsigned set;
    bankset = geometry.bankset(addr);
    set = geometry.set_index(addr);
    tb_copy::locate(addr, held_bank, held_way);
    expect_true(held_bank == int'(bank), $sformatf(
                "line %h is resident in bank %0d, expected bank %0d", addr, held_bank, bank));
    way = held_way;
    arm_injection(int'(INJECT_TAG_EMPTY), 0, bank, bankset);
    by_address(int'(MAINT_INVALIDATE), addr);
    expect_true(tb_copy::copies_of(addr) == 0, $sformatf(
                "line %h is still resident after its invalidation", addr));
    expect_true(tb_copy::way_failing(bankset, bank, set, way), $sformatf(
                "bankset %0d bank %0d set %0d way %0d does not fail parity after the flip", bankset,
                bank, set, way));
    expect_true(tb_copy::valid_way(bankset, bank, set, way) == 0, $sformatf(
                "bankset %0d bank %0d set %0d way %0d is valid after the invalidation", bankset,
                bank, set, way));
  endtask

  // new lines of the set until every way holds one, one fill at a time
  task fill_until_full(int unsigned bankset, int unsigned set, int unsigned bank, string text);
    int unsigned fills = 0;
    while (tb_copy::valid_ways(bankset, bank, set) < WAYS) begin
      tb_addr_t addr;
      if (fills == FILL_LIMIT) begin
        tb_fail($sformatf(
                "%s: %0d fills of bankset %0d bank %0d set %0d leave %0d of %0d ways in use, %0d failing parity",
                text, fills, bankset, bank, set, tb_copy::valid_ways(bankset, bank, set), WAYS,
                tb_copy::parity_ways(bankset, bank, set)));
      end
      addr = new_line(bankset, set, bank);
      make_resident(addr, fills % cfg.num_cores);
      fills++;
    end
    expect_true(tb_copy::parity_ways(bankset, bank, set) == 0, $sformatf(
                "%s: %0d ways of the full set fail parity", text,
                tb_copy::parity_ways(bankset, bank, set)));
    tb_note($sformatf("%s: all %0d ways in use after %0d fills", text, WAYS, fills));
  endtask

  function tb_addr_t new_line(int unsigned bankset, int unsigned set, int unsigned bank);
    tb_addr_t addr;
    addr = geometry.find_line(bankset, set, bank, next_tag);
    next_tag = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
    filled.push_back(addr);
    return addr;
  endfunction

  // The error record counts one report per way in error, at the line of a request to that set.
  task expect_logged(int unsigned bankset, int unsigned set, int unsigned expected, string text);
    bit valid;
    bit named;
    int unsigned count;
    tb_addr_t logged;
    read_error(ERROR_TAG_PARITY, valid, count, logged);
    expect_true(valid && count == expected, $sformatf(
                "%s: tag parity record valid %b count %0d, expected %0d", text, valid, count,
                expected));
    named = 0;
    foreach (filled[index]) if (filled[index] == logged) named = 1;
    expect_true(named && geometry.bankset(logged) == bankset && geometry.set_index(logged) == set,
                $sformatf(
                "%s: tag parity error logged at line %h, which no request of bankset %0d set %0d named",
                text, logged, bankset, set));
    expect_irq_status(int'(ERROR_TAG_PARITY), 1'b1, text);
    tb_note($sformatf("%s: %0d tag parity error(s) logged, first at line %h", text, count, logged));
    clear_error(ERROR_TAG_PARITY);
    reg_write(REG_IRQ_STATUS, 32'h1 << int'(ERROR_TAG_PARITY));
  endtask

  task prepare();
    disable_migration();
    enable_done_interrupt();
    expect_no_error(ERROR_TAG_PARITY, "before the first flip");
    next_tag = 2000;
  endtask

  // a yard bank whose core sends no near probe to it, and the hub bank
  function int unsigned round_bank(int unsigned round);
    return (round % 2 == 0) ? 1 : cfg.num_cores;
  endfunction
endclass

// one empty way in error, then fills of its set
class tb_test_parity_empty_one extends tb_test_parity_empty_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    prepare();
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned bankset;
      int unsigned set;
      int unsigned bank;
      int unsigned way;
      tb_addr_t line;
      string text;
      bankset = round % cfg.num_banksets;
      set = (11 + round * 7) % cfg.bank_kb;
      bank = round_bank(round);
      text = $sformatf("one empty way, round %0d", round);
      line = new_line(bankset, set, bank);
      make_resident(line, 0);
      break_way(line, bank, way);
      fill_until_full(bankset, set, bank, text);
      expect_logged(bankset, set, 1, text);
    end
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
    env.read_back();
  endtask
endclass

// several empty ways of one set in error, then fills of that set
class tb_test_parity_empty_several extends tb_test_parity_empty_base;
  localparam int unsigned BROKEN = 4;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    prepare();
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned bankset;
      int unsigned set;
      int unsigned bank;
      tb_addr_t lines[$];
      string text;
      bankset = (round + 1) % cfg.num_banksets;
      set = (23 + round * 5) % cfg.bank_kb;
      bank = round_bank(round);
      text = $sformatf("%0d empty ways, round %0d", BROKEN, round);

      // the lines are resident together, so each one holds a way of its own
      for (int unsigned index = 0; index < BROKEN; index++) begin
        lines.push_back(new_line(bankset, set, bank));
        make_resident(lines[index], 0);
      end
      for (int unsigned index = 0; index < BROKEN; index++) begin
        int unsigned way;
        break_way(lines[index], bank, way);
      end
      expect_true(tb_copy::parity_ways(bankset, bank, set) == BROKEN, $sformatf(
                  "%s: %0d ways fail parity before the fills", text,
                  tb_copy::parity_ways(bankset, bank, set)));
      fill_until_full(bankset, set, bank, text);
      expect_logged(bankset, set, BROKEN, text);
    end
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
    env.read_back();
  endtask
endclass

// One empty way in error while fills of its set wait for their read data. The victim choices of
// those fills find the error, and the repair must end while they are in flight.
class tb_test_parity_empty_inflight extends tb_test_parity_empty_base;
  localparam int unsigned HOLD_CYCLES = 400;

  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    prepare();
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned bankset;
      int unsigned set;
      int unsigned bank;
      int unsigned way;
      int unsigned in_flight;
      tb_addr_t lines[$];
      tb_op ops[$];
      string text;
      bankset = round % cfg.num_banksets;
      set = (37 + round * 9) % cfg.bank_kb;
      bank = round_bank(round);
      text = $sformatf("fills in flight, round %0d", round);
      lines.push_back(new_line(bankset, set, bank));
      make_resident(lines[0], 0);
      break_way(lines[0], bank, way);
      lines.delete();

      // one miss per miss-status register, each from its own core
      in_flight = (cfg.num_mshrs < cfg.num_cores) ? cfg.num_mshrs : cfg.num_cores;
      hold_reads(1);
      for (int unsigned index = 0; index < in_flight; index++) begin
        lines.push_back(new_line(bankset, set, bank));
        ops.push_back(agent(index).load(lines[index]));
      end
      env.wait_cycles(HOLD_CYCLES);
      foreach (ops[index]) begin
        expect_true(!ops[index].done, $sformatf(
                    "%s: load of line %h completed while read data was held", text, lines[index]));
      end
      expect_true(!tb_copy::way_failing(bankset, bank, set, way), $sformatf(
                  "%s: way %0d still fails parity while the fills wait for their data", text, way));
      hold_reads(0);
      wait_ops(ops);
      env.wait_idle();
      foreach (lines[index]) begin
        tb_op op;
        do_evict(index, lines[index], op);
      end

      fill_until_full(bankset, set, bank, text);
      expect_logged(bankset, set, 1, text);
    end
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
    env.read_back();
  endtask
endclass
