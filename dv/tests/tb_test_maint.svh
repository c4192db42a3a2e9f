// maintenance operations started through the registers, with the done interrupt enabled
virtual class tb_test_maint_base extends tb_test;
  // An operation on one line is served like one more request to that line, so it gets ten times
  // the bounded wait of the requirements (600 cycles with eight cores on one line).
  localparam int unsigned LINE_OPERATION_LIMIT = 6000;

  longint unsigned started_cycle;
  longint unsigned last_duration;
  int unsigned     started_target;

  function new(tb_env env);
    super.new(env);
  endfunction

  function bit [APB_DATA_W-1:0] way_value(int unsigned bankset, int unsigned bank, int unsigned set,
                                          int unsigned way);
    return (32'(bankset) << MAINT_WAY_BANKSET_LSB) | (32'(bank) << MAINT_WAY_BANK_LSB) |
        (32'(way) << MAINT_WAY_WAY_LSB) | (32'(set) << MAINT_WAY_SET_LSB);
  endfunction

  function bit [APB_DATA_W-1:0] command(int unsigned op, int unsigned target);
    return (32'h1 << MAINT_CMD_START) | (32'(target) << MAINT_CMD_TARGET_LSB) | 32'(op);
  endfunction

  task set_address(tb_addr_t addr);
    reg_write(REG_MAINT_ADDR_LO, {addr[25:0], 6'b0});
    reg_write(REG_MAINT_ADDR_HI, 32'(addr[33:26]));
  endtask

  task start_operation(int unsigned op, int unsigned target);
    reg_write(REG_MAINT_CMD, command(op, target));
    started_cycle  = tb_cycle;
    started_target = target;
  endtask

  // irq_o is the completion signal, then the status bits are checked and cleared
  task wait_operation(int unsigned limit = 400000);
    bit [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    if (started_target != MAINT_TARGET_FLUSH && limit > LINE_OPERATION_LIMIT)
      limit = LINE_OPERATION_LIMIT;
    while (!env.ctrl.irq) begin
      env.wait_cycles(1);
      waited++;
      if (waited > limit)
        tb_fail($sformatf("maintenance operation not done after %0d cycles", limit));
    end
    last_duration = tb_cycle - started_cycle;
    reg_read(REG_MAINT_STATUS, status);
    expect_true(status[MAINT_STATUS_DONE] && !status[MAINT_STATUS_BUSY], $sformatf(
                "MAINT_STATUS %h at the done interrupt", status));
    reg_read(REG_STATUS, status);
    expect_true(!status[STATUS_MAINT_BUSY], "STATUS.MAINT_BUSY set after completion");
    expect_irq_status(IRQ_MAINT_DONE, 1'b1, "maintenance done");
    reg_write(REG_MAINT_STATUS, 32'h1 << MAINT_STATUS_DONE);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
    expect_irq(1'b0, "after clearing MAINT_DONE");
    reg_read(REG_MAINT_STATUS, status);
    expect_true(status == 0, $sformatf("MAINT_STATUS %h after the clear", status));
  endtask

  task run_operation(int unsigned op, int unsigned target);
    start_operation(op, target);
    wait_operation();
  endtask

  task by_address(int unsigned op, tb_addr_t addr);
    set_address(addr);
    run_operation(op, MAINT_TARGET_ADDRESS);
  endtask

  // every way of the line's set in its static bank, so the way the bank chose needs no guess
  task by_way(int unsigned op, tb_addr_t addr);
    for (int unsigned way = 0; way < WAYS; way++) begin
      reg_write(REG_MAINT_WAY, way_value(
                geometry.bankset(addr), geometry.static_bank(addr), geometry.set_index(addr), way));
      run_operation(op, MAINT_TARGET_WAY);
    end
  endtask

  task enable_done_interrupt();
    reg_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET | (32'h1 << IRQ_MAINT_DONE));
  endtask

  function void expect_no_l1_copy(tb_addr_t addr, string text);
    foreach (env.agents[core]) begin
      expect_true(agent(core).state(addr) == MESI_I, $sformatf(
                  "%s: core %0d still holds line %h in %s",
                  text,
                  core,
                  addr,
                  tb_mesi_name(
                      agent(core).state(addr)
                  )
                  ));
    end
  endfunction

  // lines shared by every core, and private lines of each core
  task traffic_pools(tb_addr_t base, int unsigned shared_count, int unsigned private_count);
    tb_addr_t shared[$];
    fill_pool(shared, base, shared_count);
    foreach (env.agents[core]) begin
      env.agents[core].pool = shared;
      fill_pool(env.agents[core].pool, base + 34'h0100_0000 + (tb_addr_t'(core) << 16),
                private_count);
    end
  endtask

  // after a flush that invalidates, no L1 and no bank holds data newer than memory
  function void expect_all_flushed(bit invalidated, string text);
    foreach (env.ref_model.touched[line]) begin
      expect_memory_current(line, text);
      if (invalidated) expect_no_l1_copy(line, text);
    end
  endfunction
endclass

// each operation kind by address and by way on lines held dirty, shared and clean
class tb_test_maint_ops extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task check_kind(int unsigned op, bit use_way);
    tb_addr_t addr;
    tb_op l1_op;
    string text;
    text = $sformatf("%s of op %0d", use_way ? "by way" : "by address", op);

    // dirty in an L1 that holds it in M, also present in the L2
    addr = fresh_line(1);
    do_store(1, addr, l1_op);
    if (use_way) by_way(op, addr);
    else by_address(op, addr);
    expect_memory_current(addr, text);
    if (op == MAINT_CLEAN) begin
      expect_true(agent(1).state(addr) inside {MESI_S, MESI_I}, $sformatf(
                  "%s: owner left in %s", text, tb_mesi_name(agent(1).state(addr))));
      do_load(2, addr, l1_op);
      expect_true(l1_op.last_request().served != SERVED_MEMORY, $sformatf(
                  "%s: a clean removed the line", text));
    end else begin
      expect_no_l1_copy(addr, text);
      do_load(2, addr, l1_op);
      expect_true(l1_op.last_request().served == SERVED_MEMORY, $sformatf(
                  "%s: the line is still resident", text));
    end

    // shared by two cores after a write, dirty in the L2 only
    do_store(0, addr, l1_op);
    do_load(3, addr, l1_op);
    if (use_way) by_way(op, addr);
    else by_address(op, addr);
    expect_memory_current(addr, text);
    if (op != MAINT_CLEAN) expect_no_l1_copy(addr, text);

    // a line that is not resident completes with no effect
    addr = fresh_line(2);
    if (use_way) by_way(op, addr);
    else by_address(op, addr);
    do_load(0, addr, l1_op);
    expect_true(l1_op.last_request().served == SERVED_MEMORY, $sformatf(
                "%s: an absent line was made resident", text));
    do_evict(0, addr, l1_op);
  endtask

  task body();
    disable_migration();
    enable_done_interrupt();
    for (int op = 0; op < 3; op++) begin
      check_kind(op, 1'b0);
      check_kind(op, 1'b1);
    end
    env.drain();
    env.read_back();
  endtask
endclass

// a flush under random traffic, then a flush of a quiet cache that must leave memory current
class tb_test_maint_flush extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.backpressure();
  endfunction

  task body();
    tb_rng rng;
    rng = new(cfg.seed, 64'h3a1);
    enable_done_interrupt();
    traffic_pools(34'h0_0700_0000 + tb_addr_t'(rng.range(0, 1 << 12)) * 64, 32, 24);

    // flushes while every core keeps sending requests
    env.random_traffic(1);
    env.wait_cycles(rng.range(1000, 3000));
    run_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_FLUSH);
    tb_note($sformatf("flush under traffic: %0d cycles", last_duration));
    env.wait_cycles(rng.range(200, 800));
    run_operation(MAINT_CLEAN, MAINT_TARGET_FLUSH);
    tb_note($sformatf("clean flush under traffic: %0d cycles", last_duration));

    // quiet cache, L1s keep their lines
    env.random_traffic(0);
    env.wait_idle();
    run_operation(MAINT_CLEAN, MAINT_TARGET_FLUSH);
    expect_all_flushed(1'b0, "clean flush");
    env.random_traffic(1);
    env.wait_cycles(rng.range(500, 1500));
    env.random_traffic(0);
    env.wait_idle();
    run_operation(MAINT_INVALIDATE, MAINT_TARGET_FLUSH);
    expect_all_flushed(1'b1, "invalidating flush");
    tb_note($sformatf(
            "flush of a quiet cache: %0d cycles for %0d banksets of %0d sets",
            last_duration,
            cfg.num_banksets,
            cfg.bank_kb
            ));

    env.random_traffic(1);
    env.wait_cycles(1000);
    env.drain();
    env.read_back();
  endtask
endclass

// refused starts, the done interrupt and its enable
class tb_test_maint_errors extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task refused(bit [APB_DATA_W-1:0] value, string text);
    bit [APB_DATA_W-1:0] old_value;
    bit [APB_DATA_W-1:0] new_value;
    bit [APB_DATA_W-1:0] status;
    reg_read(REG_MAINT_CMD, old_value);
    env.apb.write(REG_MAINT_CMD, value, 1'b1);
    reg_read(REG_MAINT_CMD, new_value);
    expect_true(new_value == old_value, $sformatf(
                "%s: MAINT_CMD changed from %h to %h", text, old_value, new_value));
    reg_read(REG_MAINT_STATUS, status);
    expect_true(!status[MAINT_STATUS_DONE], $sformatf("%s: an operation completed", text));
  endtask

  task body();
    bit [APB_DATA_W-1:0] status;
    tb_addr_t addr;
    tb_op l1_op;
    disable_migration();

    // reserved fields and a way outside the build
    refused(command(3, MAINT_TARGET_ADDRESS), "reserved OP");
    refused(command(MAINT_CLEAN, 3), "reserved TARGET");
    reg_write(REG_MAINT_WAY, way_value(0, cfg.num_cores + 1, 0, 0));
    refused(command(MAINT_CLEAN, MAINT_TARGET_WAY), "bank outside the build");
    if (cfg.num_banksets < 4) begin
      reg_write(REG_MAINT_WAY, way_value(cfg.num_banksets, 0, 0, 0));
      refused(command(MAINT_CLEAN, MAINT_TARGET_WAY), "bankset outside the build");
    end
    if (cfg.bank_kb < 256) begin
      reg_write(REG_MAINT_WAY, way_value(0, 0, cfg.bank_kb, 0));
      refused(command(MAINT_CLEAN, MAINT_TARGET_WAY), "set outside the build");
    end
    reg_write(REG_MAINT_WAY, way_value(0, cfg.num_cores, cfg.bank_kb - 1, WAYS - 1));
    env.apb.write(REG_MAINT_CMD, command(MAINT_CLEAN, MAINT_TARGET_WAY));
    started_cycle = tb_cycle;

    // done with its interrupt disabled: status only
    begin
      int unsigned waited = 0;
      forever begin
        reg_read(REG_MAINT_STATUS, status);
        if (status[MAINT_STATUS_DONE]) break;
        waited++;
        if (waited > 2000) tb_fail("way at the edge of the build never completes");
      end
    end
    expect_irq_status(IRQ_MAINT_DONE, 1'b1, "done with the enable clear");
    expect_irq(1'b0, "done with the enable clear");
    enable_done_interrupt();
    expect_irq(1'b1, "enable set after the event");
    reg_write(REG_MAINT_STATUS, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
    expect_irq(1'b0, "after the clear");

    // a start while a flush runs is refused and the flush still completes once
    addr = fresh_line(0);
    do_store(0, addr, l1_op);
    start_operation(MAINT_CLEAN, MAINT_TARGET_FLUSH);
    reg_read(REG_MAINT_STATUS, status);
    expect_true(status[MAINT_STATUS_BUSY], "BUSY clear while a flush runs");
    reg_read(REG_STATUS, status);
    expect_true(status[STATUS_MAINT_BUSY], "STATUS.MAINT_BUSY clear while a flush runs");
    env.apb.write(REG_MAINT_CMD, command(MAINT_INVALIDATE, MAINT_TARGET_ADDRESS), 1'b1);
    reg_read(REG_MAINT_CMD, status);
    expect_true(status[1:0] == MAINT_CLEAN && status[5:4] == MAINT_TARGET_FLUSH,
                "a refused start changed MAINT_CMD");
    wait_operation();
    expect_memory_current(addr, "clean flush after a refused start");
    expect_true(agent(0).state(addr) != MESI_I, "a refused invalidate removed the line");
    env.drain();
    env.read_back();
  endtask
endclass

// reset in the middle of a flush under traffic, and a start in the first cycle after reset
class tb_test_maint_reset extends tb_test_maint_base;
  // Requests start in the first cycle after each reset, before a placement write could land, so
  // the run keeps the reset value of the policy.
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.backpressure();
  endfunction

  task body();
    tb_rng rng;
    bit [APB_DATA_W-1:0] status;
    rng = new(cfg.seed, 64'h7e5);
    traffic_pools(34'h0_0900_0000, 24, 16);
    for (int round = 0; round < 2; round++) begin
      enable_done_interrupt();
      env.random_traffic(1);
      env.wait_cycles(rng.range(800, 2000));
      start_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_FLUSH);
      env.wait_cycles(rng.range(20, 3000));
      reg_read(REG_MAINT_STATUS, status);
      tb_note($sformatf(
              "reset %0d cycles into a flush, MAINT_STATUS %h", tb_cycle - started_cycle, status));
      env.reset(rng.range(1, 8));
      env.wait_init();
      reg_read(REG_MAINT_STATUS, status);
      expect_true(status == 0, $sformatf("MAINT_STATUS %h after reset", status));
      reg_read(REG_STATUS, status);
      expect_true(status == 32'h1, $sformatf("STATUS %h after reset", status));
    end

    // the start transfer begins in the first cycle after reset ends and waits for the sweep
    @(posedge env.ctrl.clk_i);
    #3;
    env.ctrl.rst_n = 1'b0;
    env.in_reset   = 1'b1;
    foreach (env.agents[core]) env.agents[core].reset();
    foreach (env.memories[port]) env.memories[port].reset();
    env.scoreboard.reset();
    env.ref_model.reset();
    env.apb.idle_outputs();
    env.wait_cycles(3);
    env.ctrl.rst_n = 1'b1;
    env.in_reset   = 1'b0;
    started_cycle  = tb_cycle;
    env.apb.write(REG_MAINT_CMD, command(MAINT_CLEAN, MAINT_TARGET_FLUSH));
    expect_true(env.ctrl.init_done, "APB start completed before init_done_o");
    enable_done_interrupt();
    wait_operation();
    tb_note($sformatf("flush of an empty cache started at reset: %0d cycles", last_duration));

    env.random_traffic(1);
    env.wait_cycles(2000);
    env.drain();
    run_operation(MAINT_INVALIDATE, MAINT_TARGET_FLUSH);
    expect_all_flushed(1'b1, "flush after resets");
    env.read_back();
  endtask
endclass

// an operation by address that reaches the locator while its line is being filled
class tb_test_maint_queued extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  // The memory holds its read data, so the miss stays in flight until the operation has had
  // time to reach the locator and wait there.
  task behind_miss(int unsigned op, bit store, int unsigned bank, int unsigned lag);
    tb_addr_t addr;
    tb_op l1_op;
    string text;
    string kind;
    int unsigned waited;
    if (store) kind = "store";
    else kind = "load";
    addr = fresh_line(bank);
    text = $sformatf("op %0d behind a miss of a %s to bank %0d, lag %0d", op, kind, bank, lag);
    set_address(addr);
    hold_reads(1'b1);
    l1_op  = store ? agent(1).store(addr) : agent(1).load(addr);
    waited = 0;
    while (reads_of(
        addr
    ) == 0) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 2000) tb_fail($sformatf("%s: the miss never reads memory", text));
    end
    env.wait_cycles(lag);
    start_operation(op, MAINT_TARGET_ADDRESS);
    env.wait_cycles(60);
    expect_true(!env.ctrl.irq && !l1_op.done, $sformatf(
                "%s: done %b before the fill (request done %b)", text, env.ctrl.irq, l1_op.done));
    hold_reads(1'b0);
    wait_operation();
    expect_true(l1_op.done, $sformatf("%s: the operation ended before the request", text));
    env.wait_idle();
    expect_memory_current(addr, text);
    if (op == MAINT_CLEAN) begin
      expect_true(agent(1).state(addr) inside {MESI_S, MESI_I}, $sformatf(
                  "%s: owner left in %s", text, tb_mesi_name(agent(1).state(addr))));
    end else begin
      expect_no_l1_copy(addr, text);
      do_load(2, addr, l1_op);
      expect_true(l1_op.last_request().served == SERVED_MEMORY, $sformatf(
                  "%s: the line is still resident", text));
      do_evict(2, addr, l1_op);
    end
  endtask

  task body();
    disable_migration();
    enable_done_interrupt();
    for (int op = 0; op < 3; op++) begin
      for (int lag = 0; lag <= 24; lag += 12) begin
        behind_miss(op, 1'b0, 0, lag);
        behind_miss(op, 1'b1, cfg.num_cores, lag);
      end
    end
    env.drain();
    env.read_back();
  endtask
endclass

// flush time of an empty cache and of one that holds a known number of lines
class tb_test_maint_flush_time extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned per_core;
    int unsigned filled;
    int unsigned slots;
    longint unsigned empty_cycles;
    longint unsigned full_cycles;
    tb_addr_t base;
    tb_op l1_op;
    if (!$value$plusargs("flush_lines=%d", per_core)) per_core = 256;
    disable_migration();
    enable_done_interrupt();
    slots = (cfg.num_cores + 1) * WAYS * cfg.bank_kb;

    run_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_FLUSH);
    empty_cycles = last_duration;

    // each core reads its own run of lines and gives them back, and writes every fourth one, so
    // that the lines are resident in the L2 alone and a quarter of them are dirty
    base = 34'h0_0a00_0000;
    foreach (env.agents[core]) begin
      for (int unsigned index = 0; index < per_core; index++) begin
        tb_addr_t addr;
        addr = base + tb_addr_t'(core * per_core + index);
        if (index % 4 == 0) void'(agent(core).store(addr));
        else void'(agent(core).load(addr));
        void'(agent(core).evict(addr));
      end
    end
    env.wait_idle(2000000);
    filled = per_core * cfg.num_cores;

    run_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_FLUSH);
    full_cycles = last_duration;
    expect_all_flushed(1'b1, "flush of a filled cache");
    for (int unsigned index = 0; index < filled; index += 97) begin
      do_load(0, base + tb_addr_t'(index), l1_op);
      expect_true(l1_op.last_request().served == SERVED_MEMORY, $sformatf(
                  "line %h is still resident after the flush", base + tb_addr_t'(index)));
      do_evict(0, base + tb_addr_t'(index), l1_op);
    end

    tb_note($sformatf(
            "flush of the empty cache: %0d cycles, %0d ways per locator, %.2f cycles per way",
            empty_cycles,
            slots,
            real'(empty_cycles) / real'(slots)
            ));
    tb_note($sformatf(
            "flush with %0d resident lines (%0d per locator, a quarter dirty): %0d cycles, %.2f cycles per resident line per locator above the empty flush",
            filled,
            filled / cfg.num_banksets,
            full_cycles,
            real'(full_cycles - empty_cycles) / (real'(filled) / real'(cfg.num_banksets))
            ));
    env.read_back();
  endtask
endclass
