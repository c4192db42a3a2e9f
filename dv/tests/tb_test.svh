virtual class tb_test;
  tb_env env;
  tb_config cfg;
  tb_geometry geometry;

  // Directed tests pick their lines by static bank and expect misses to fill it, so they run with
  // the static policy unless +placement= names one. A test without that assumption clears this
  // and runs with the run's policy.
  bit lines_by_static_bank = 1;

  function new(tb_env env);
    this.env = env;
    cfg = env.cfg;
    geometry = env.geometry;
  endfunction

  // knobs are set before the block leaves reset
  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    cfg.trace = $test$plusargs("trace");
    tb_copy::start(geometry, env.ref_model);
    configure();
    if (lines_by_static_bank && !env.placement_given) env.placement_static = 1'b1;
    env.start();
    body();
    tb_copy::report();
    env.finish();
  endtask

  function tb_l1_agent agent(int unsigned core);
    return env.agents[core];
  endfunction

  // a plusarg of the same name replaces the test's own length
  function int unsigned length_arg(string name, int unsigned value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  function void expect_true(bit condition, string message);
    if (!condition) tb_fail(message);
  endfunction

  // Target and cover checks fail the run only after the read-back, the copy report and the
  // end-of-test checks, so that a missed figure cannot hide a data error behind it.
  function void expect_at_end(bit condition, string message);
    if (!condition) tb_fail_at_end(message);
  endfunction

  function void expect_response(tb_request request, cm_mesi_e grant, bit has_data,
                                cm_served_e served);
    if (request == null || !request.done) tb_fail("expected a completed request");
    if (request.grant != grant || request.has_data != has_data || request.served != served) begin
      tb_fail($sformatf(
              "%s: grant %s data %b served %s, expected grant %s data %b served %s",
              request.describe(),
              tb_mesi_name(
                  request.grant
              ),
              request.has_data,
              tb_served_name(
                  request.served
              ),
              tb_mesi_name(
                  grant
              ),
              has_data,
              tb_served_name(
                  served
              )
              ));
    end
  endfunction

  // one operation started and completed on its own
  task do_op(tb_op op);
    env.wait_op(op);
    env.wait_idle();
  endtask

  task do_load(int unsigned core, tb_addr_t addr, output tb_op op);
    op = agent(core).load(addr);
    do_op(op);
  endtask

  task do_store(int unsigned core, tb_addr_t addr, output tb_op op,
                input tb_prefer_e prefer = TB_PREFER_ANY);
    op = agent(core).store(addr, prefer);
    do_op(op);
  endtask

  task do_evict(int unsigned core, tb_addr_t addr, output tb_op op,
                input tb_prefer_e prefer = TB_PREFER_ANY);
    op = agent(core).evict(addr, prefer);
    do_op(op);
  endtask

  // lines stay in their static banks, so that the served location can be predicted
  task disable_migration();
    env.apb.write(REG_MIGRATION, 32'h0);
  endtask

  task reg_read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
    env.apb.read(addr, data);
  endtask

  task reg_write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data);
    env.apb.write(addr, data);
  endtask

  // one error record: valid bit, count and the logged line address
  task read_error(cm_error_e kind, output bit valid, output int unsigned count,
                  output tb_addr_t addr);
    bit [APB_ADDR_W-1:0] base;
    bit [APB_DATA_W-1:0] low;
    bit [APB_DATA_W-1:0] high;
    bit [APB_DATA_W-1:0] status;
    bit [APB_DATA_W-1:0] number;
    base = REG_ERROR_BASE + APB_ADDR_W'(ERROR_STRIDE * int'(kind));
    reg_read(base + APB_ADDR_W'(ERROR_STATUS), status);
    reg_read(base + APB_ADDR_W'(ERROR_COUNT), number);
    reg_read(base + APB_ADDR_W'(ERROR_ADDR_LO), low);
    reg_read(base + APB_ADDR_W'(ERROR_ADDR_HI), high);
    valid = status[ERROR_STATUS_VALID];
    count = number;
    addr  = {high[7:0], low[31:6]};
  endtask

  task clear_error(cm_error_e kind);
    reg_write(REG_ERROR_BASE + APB_ADDR_W'(ERROR_STRIDE * int'(kind) + ERROR_STATUS), 32'h1);
  endtask

  // the record holds at least one error, the first at the given line
  task expect_error(cm_error_e kind, tb_addr_t addr, string text);
    bit valid;
    int unsigned count;
    tb_addr_t logged;
    read_error(kind, valid, count, logged);
    if (!valid || count == 0 || logged != addr) begin
      tb_fail($sformatf(
              "%s: error record %0d valid %b count %0d line %h, expected line %h",
              text,
              int'(kind),
              valid,
              count,
              logged,
              addr
              ));
    end
    tb_note(
        $sformatf(
        "%s: error record %0d holds %0d error(s), first at line %h", text, int'(kind), count, logged
        ));
  endtask

  task expect_no_error(cm_error_e kind, string text);
    bit valid;
    int unsigned count;
    tb_addr_t logged;
    read_error(kind, valid, count, logged);
    if (valid || count != 0) begin
      tb_fail($sformatf(
              "%s: error record %0d unexpectedly holds %0d error(s) at line %h",
              text,
              int'(kind),
              count,
              logged
              ));
    end
  endtask

  task arm_injection(int unsigned kind, int unsigned bit_index, int unsigned bank,
                     int unsigned bankset);
    bit [APB_DATA_W-1:0] value;
    value = '0;
    value[INJECT_KIND_LSB+:2] = 2'(kind);
    value[INJECT_BIT_LSB+:9] = 9'(bit_index);
    value[INJECT_BANK_LSB+:4] = 4'(bank);
    value[INJECT_BANKSET_LSB+:2] = 2'(bankset);
    value[INJECT_ARM] = 1'b1;
    reg_write(REG_INJECT, value);
  endtask

  // irq_o follows IRQ_STATUS and IRQ_ENABLE within three cycles
  task expect_irq(bit level, string text);
    env.wait_cycles(4);
    if (env.ctrl.irq != level) tb_fail($sformatf("%s: irq_o is %b", text, env.ctrl.irq));
  endtask

  task expect_irq_status(int unsigned cause, bit level, string text);
    bit [APB_DATA_W-1:0] status;
    reg_read(REG_IRQ_STATUS, status);
    if (status[cause] != level) begin
      tb_fail($sformatf("%s: IRQ_STATUS %h, bit %0d expected %b", text, status, cause, level));
    end
  endtask

  // a line not used before by this test whose static bank is the given one
  tb_addr_t used[tb_addr_t];
  tb_addr_t next_line = 34'h0_0040_0000;

  function tb_addr_t fresh_line(int unsigned bank);
    forever begin
      next_line++;
      if (!used.exists(next_line) && geometry.static_bank(next_line) == bank) begin
        used[next_line] = next_line;
        return next_line;
      end
    end
  endfunction

  // the served location of a hit in a bank, seen from one core
  function cm_served_e served_from(int unsigned bank, int unsigned core);
    if (bank == core) return SERVED_YARD;
    if (bank == cfg.num_cores) return SERVED_HUB;
    return SERVED_FAR;
  endfunction

  function void expect_memory_current(tb_addr_t addr, string text);
    expect_true(tb_line_match(env.ref_model.current(addr), env.memory.read(addr)), $sformatf(
                "%s: line %h in memory is not the last value written", text, addr));
  endfunction

  // a resident line that no L1 holds
  task make_resident(tb_addr_t addr, int unsigned core);
    tb_op op;
    do_load(core, addr, op);
    do_evict(core, addr, op);
  endtask

  // A line is put into its static bank (fresh_line) through the static policy, and the run's own
  // policy is written back afterwards.
  task make_resident_static(tb_addr_t addr, int unsigned core);
    env.set_placement(1'b1);
    make_resident(addr, core);
    env.set_placement(env.placement_static);
  endtask


  // clean fills of other lines to one set of one bank, so that its lines become victims
  task fill_set(int unsigned set, int unsigned set_index, int unsigned bank, int unsigned start,
                int unsigned count, int unsigned core);
    for (int index = 0; index < count; index++) begin
      tb_addr_t addr;
      addr  = geometry.find_line(set, set_index, bank, start);
      start = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
      void'(agent(core).load(addr));
      void'(agent(core).evict(addr, TB_PREFER_EVICT));
    end
  endtask

  // lines of one set of one bank, in tag order from start
  function void set_lines(ref tb_addr_t lines[$], input int unsigned set,
                          input int unsigned set_index, input int unsigned bank,
                          input int unsigned start, input int unsigned count);
    for (int index = 0; index < count; index++) begin
      tb_addr_t addr;
      addr = geometry.find_line(set, set_index, bank, start);
      lines.push_back(addr);
      start = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
    end
  endfunction

  task wait_ops(tb_op ops[$]);
    foreach (ops[index]) env.wait_op(ops[index]);
  endtask

  function longint unsigned reads_of(tb_addr_t addr);
    int unsigned port;
    port = geometry.mem_port(addr);
    if (!env.memories[port].read_count.exists(addr)) return 0;
    return env.memories[port].read_count[addr];
  endfunction

  function longint unsigned writes_of(tb_addr_t addr);
    int unsigned port;
    port = geometry.mem_port(addr);
    if (!env.memories[port].write_count.exists(addr)) return 0;
    return env.memories[port].write_count[addr];
  endfunction

  function void hold_reads(bit hold);
    foreach (env.memories[port]) env.memories[port].hold_reads = hold;
  endfunction

  function void hold_responses(bit hold);
    foreach (env.agents[core]) env.agents[core].hold_responses = hold;
  endfunction

  // a pool of lines spread over every bankset from a base line address
  function void fill_pool(ref tb_addr_t pool[$], input tb_addr_t base, input int unsigned count,
                          input int unsigned stride = 1);
    for (int unsigned index = 0; index < count; index++) pool.push_back(base + index * stride);
  endfunction
endclass

class tb_test_smoke extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  task body();
    tb_op op;
    tb_addr_t addr;
    tb_line_t expected;
    addr = 34'h1234;
    expected = tb_initial_line(addr);
    do_load(0, addr, op);
    expect_response(op.last_request(), MESI_E, 1'b1, SERVED_MEMORY);
    expect_true(op.value == expected, "first ReadShared does not return the memory contents");
    expect_true(agent(0).state(addr) == MESI_E, "core 0 does not hold the line in E");
    tb_note($sformatf(
            "ReadShared of line %h granted E from memory by node %0d in %0d cycles",
            addr,
            op.last_request().node,
            op.last_request().first_beat_cycle - op.last_request().accept_cycle
            ));
  endtask
endclass
