// identification, reset values, strobes and the addresses that answer pslverr_o
class tb_test_regs extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  task expect_read(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] expected, string name);
    bit [APB_DATA_W-1:0] data;
    reg_read(addr, data);
    if (data != expected) tb_fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  task body();
    bit [APB_DATA_W-1:0] build;
    bit [APB_DATA_W-1:0] data;
    build = '0;
    build[BUILD_CORES_LSB+:4] = 4'(cfg.num_cores);
    build[BUILD_BANKSETS_LSB+:4] = 4'(cfg.num_banksets);
    build[BUILD_MSHRS_LSB+:5] = 5'(cfg.num_mshrs);
    build[BUILD_BANK_KB_LSB+:16] = 16'(cfg.bank_kb);
    expect_read(REG_ID, 32'h434D_4C32, "ID");
    expect_read(REG_VERSION, 32'h0001_0000, "VERSION");
    expect_read(REG_BUILD, build, "BUILD");
    expect_read(REG_STATUS, 32'h1, "STATUS");
    expect_read(REG_MIGRATION, 32'h0000_0221, "MIGRATION");
    expect_read(REG_RATE, 32'h0080_0004, "RATE");
    expect_read(REG_IRQ_ENABLE, 32'h0000_002A, "IRQ_ENABLE");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_read(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS");
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      expect_read(REG_ERROR_BASE + APB_ADDR_W'(16 * kind + 12), 32'h0, "ERR_STATUS");
      expect_read(REG_ERROR_BASE + APB_ADDR_W'(16 * kind + 8), 32'h0, "ERR_COUNT");
    end

    // read-write fields and byte strobes
    reg_write(REG_MIGRATION, 32'hffff_ffff);
    expect_read(REG_MIGRATION, 32'h0000_0331, "MIGRATION after writing ones");
    begin
      bit [APB_DATA_W-1:0] unused;
      bit slverr;
      env.apb.transfer(1'b1, REG_RATE, 32'h1234_5678, 4'b0101, unused, slverr);
      expect_true(!slverr, "strobed write to RATE answers pslverr");
    end
    expect_read(REG_RATE, 32'h0034_0008, "RATE after a write with strobes 0101");
    expect_read(REG_PLACEMENT, {31'h0, env.placement_static}, "PLACEMENT");
    reg_write(REG_PLACEMENT, 32'hffff_ffff);
    expect_read(REG_PLACEMENT, 32'h0000_0001, "PLACEMENT after writing ones");
    begin
      bit [APB_DATA_W-1:0] unused;
      bit slverr;
      env.apb.transfer(1'b1, REG_PLACEMENT, 32'h0, 4'b1110, unused, slverr);
      expect_true(!slverr, "strobed write to PLACEMENT answers pslverr");
    end
    expect_read(REG_PLACEMENT, 32'h0000_0001, "PLACEMENT after a write with strobes 1110");
    env.set_placement(env.placement_static);
    expect_read(REG_PLACEMENT, {31'h0, env.placement_static}, "PLACEMENT written back");
    reg_write(REG_MAINT_ADDR_LO, 32'hffff_ffff);
    expect_read(REG_MAINT_ADDR_LO, 32'hffff_ffc0, "MAINT_ADDR_LO");
    reg_write(REG_MAINT_ADDR_LO, 32'h0);

    // writes to read-only registers are ignored without an error
    reg_write(REG_ID, 32'h0);
    expect_read(REG_ID, 32'h434D_4C32, "ID after a write");
    reg_write(REG_STATUS, 32'hffff_ffff);
    expect_read(REG_STATUS, 32'h1, "STATUS after a write");

    // addresses and writes that answer pslverr_o
    env.apb.read(12'h002, data, 1'b1);
    env.apb.read(12'h00c, data, 1'b1);
    env.apb.read(12'h0ff, data, 1'b1);
    env.apb.read(12'h160, data, 1'b1);
    env.apb.write(12'h3fc, 32'h0, 1'b1);
    env.apb.read(12'hffc, data, 1'b1);
    if (cfg.num_cores == 4)
      env.apb.read(REG_COUNTER_BASE + 12'(4 * COUNTER_CORE_STRIDE), data, 1'b1);
    env.apb.write(REG_MAINT_CMD, 32'h8000_0003, 1'b1);
    env.apb.write(REG_MAINT_CMD, 32'h8000_0030, 1'b1);
    env.apb.write(REG_INJECT, 32'h8000_0000 | (32'(cfg.num_cores + 1) << INJECT_BANK_LSB), 1'b1);
    if (cfg.num_banksets < 4) begin
      env.apb.write(REG_INJECT, 32'h8000_0000 | (32'(cfg.num_banksets) << INJECT_BANKSET_LSB),
                    1'b1);
    end
    expect_read(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after refused starts");
  endtask
endclass

// the per-core counters against the scoreboard's own count of completed requests
class tb_test_counters extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.rsp_ready_percent = 70;
    cfg.keep_history = 1;
  endfunction

  task read_counter(int unsigned core, cm_counter_e counter, output longint unsigned value);
    bit [APB_ADDR_W-1:0] addr;
    bit [APB_DATA_W-1:0] low;
    bit [APB_DATA_W-1:0] high;
    addr = REG_COUNTER_BASE + APB_ADDR_W'(COUNTER_CORE_STRIDE * core +
                                          COUNTER_STRIDE * int'(counter));
    reg_read(addr, low);
    reg_read(addr + 12'h4, high);
    value = {high[15:0], low};
  endtask

  task body();
    longint unsigned expected[MAX_CORES][COUNTERS];
    tb_request done[$];
    tb_addr_t shared[$];
    fill_pool(shared, 34'h0_0500_0000, 32);
    foreach (env.agents[core]) begin
      env.agents[core].pool = shared;
      fill_pool(env.agents[core].pool, 34'h1_c000_0000 + (tb_addr_t'(core) << 16), 32);
    end
    env.random_traffic(1);
    env.wait_cycles(3000);
    env.random_traffic(0);
    env.wait_idle();
    env.wait_cycles(10);
    foreach (env.agents[core]) begin
      for (int counter = 0; counter < COUNTERS; counter++) expected[core][counter] = 0;
    end
    foreach (env.agents[core]) begin
      foreach (env.agents[core].history[index]) begin
        tb_request request;
        request = env.agents[core].history[index];
        case (request.served)
          SERVED_YARD: expected[core][COUNTER_YARD_HITS]++;
          SERVED_HUB: expected[core][COUNTER_HUB_HITS]++;
          SERVED_FAR: expected[core][COUNTER_FAR_HITS]++;
          default: expected[core][COUNTER_MISSES]++;
        endcase
        expected[core][COUNTER_REQUESTS]++;
        if (request.op == REQ_READ_SHARED || request.op == REQ_READ_UNIQUE) begin
          expected[core][COUNTER_READS]++;
          expected[core][COUNTER_READ_LATENCY] +=
              request.first_present_cycle - request.accept_cycle;
        end
      end
    end
    foreach (env.agents[core]) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        longint unsigned value;
        read_counter(core, cm_counter_e'(counter), value);
        if (value != expected[core][counter]) begin
          tb_fail($sformatf(
                  "core %0d counter %0d reads %0d, expected %0d",
                  core,
                  counter,
                  value,
                  expected[core][counter]
                  ));
        end
      end
      tb_note($sformatf(
              "core %0d: %0d requests, %0d yard, %0d hub, %0d far, %0d misses",
              core,
              expected[core][COUNTER_REQUESTS],
              expected[core][COUNTER_YARD_HITS],
              expected[core][COUNTER_HUB_HITS],
              expected[core][COUNTER_FAR_HITS],
              expected[core][COUNTER_MISSES]
              ));
    end
    reg_write(REG_COUNTER_CTRL, 32'h1);
    foreach (env.agents[core]) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        longint unsigned value;
        read_counter(core, cm_counter_e'(counter), value);
        expect_true(value == 0, "counter not cleared");
      end
    end
    env.drain();
    env.read_back();
  endtask
endclass

// clean and invalidate by address and by way, and a full flush
class tb_test_maintenance extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task run_operation(int unsigned op, int unsigned target, tb_addr_t addr);
    bit [APB_DATA_W-1:0] status;
    int unsigned waited;
    reg_write(REG_MAINT_ADDR_LO, {addr[25:0], 6'b0});
    reg_write(REG_MAINT_ADDR_HI, 32'(addr[33:26]));
    reg_write(REG_MAINT_CMD,
              (32'h1 << MAINT_CMD_START) | (32'(target) << MAINT_CMD_TARGET_LSB) | 32'(op));
    waited = 0;
    forever begin
      reg_read(REG_MAINT_STATUS, status);
      if (status[MAINT_STATUS_DONE]) break;
      env.wait_cycles(20);
      waited++;
      if (waited > 5000) tb_fail("maintenance operation never completes");
    end
    expect_true(!status[MAINT_STATUS_BUSY], "maintenance operation done while busy");
    expect_irq_status(IRQ_MAINT_DONE, 1'b1, "maintenance operation");
    reg_write(REG_MAINT_STATUS, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
  endtask

  task body();
    tb_addr_t addr;
    tb_op op;
    disable_migration();

    // clean by address: an M owner is downgraded, memory becomes current, the line stays
    addr = fresh_line(3);
    do_store(1, addr, op);
    run_operation(0, 0, addr);
    expect_true(agent(1).state(addr) == MESI_S, "clean leaves the owner above S");
    expect_true(tb_line_match(env.ref_model.current(addr), env.memory.read(addr)),
                "clean does not write the line to memory");
    do_load(2, addr, op);
    expect_true(op.last_request().served != SERVED_MEMORY, "clean removed the line");

    // invalidate by address: every copy goes, dirty data first
    do_store(2, addr, op);
    run_operation(1, 0, addr);
    expect_true(agent(1).state(addr) == MESI_I && agent(2).state(addr) == MESI_I,
                "invalidate leaves an L1 copy");
    expect_true(tb_line_match(env.ref_model.current(addr), env.memory.read(addr)),
                "invalidate loses dirty data");
    do_load(0, addr, op);
    expect_true(op.last_request().served == SERVED_MEMORY, "invalidate left the line resident");
    do_evict(0, addr, op);

    // full flush after random traffic
    begin
      tb_addr_t shared[$];
      fill_pool(shared, 34'h0_0600_0000, 48);
      foreach (env.agents[core]) env.agents[core].pool = shared;
      env.random_traffic(1);
      env.wait_cycles(2000);
      env.drain();
      run_operation(2, 2, '0);
      foreach (env.ref_model.touched[line]) begin
        expect_true(tb_line_match(env.ref_model.current(line), env.memory.read(line)), $sformatf(
                    "line %h not current in memory after a full flush", line));
      end
    end
    env.read_back();
  endtask
endclass

// migration settings rewritten under traffic, and the enable cleared and set again
class tb_test_migration_config extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.backpressure();
  endfunction

  function bit [APB_DATA_W-1:0] migration_value(bit enable, int unsigned yard, int unsigned hub);
    return (32'(enable) << MIGRATION_ENABLE) | (32'(yard) << MIGRATION_YARD_LSB) |
        (32'(hub) << MIGRATION_HUB_LSB);
  endfunction

  function bit [APB_DATA_W-1:0] rate_value(int unsigned tokens, int unsigned period);
    return (32'(tokens) << RATE_TOKENS_LSB) | (32'(period) << RATE_PERIOD_LSB);
  endfunction

  task wait_starts(int unsigned count, string text);
    int unsigned waited = 0;
    while (env.ctrl.migration_starts < count) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 40000) begin
        tb_fail($sformatf(
                "%s: %0d migrations started, expected %0d within 40000 cycles",
                text,
                env.ctrl.migration_starts,
                count
                ));
      end
    end
  endtask

  task body();
    tb_rng rng;
    tb_addr_t shared[$];
    int unsigned started;
    rng = new(cfg.seed, 64'h5c7);

    // lines used by every core go to the hub, and lines used by one core go to its yard
    fill_pool(shared, 34'h0_0b00_0000 + tb_addr_t'(rng.range(0, 1 << 10)) * 64, 16);
    foreach (env.agents[core]) begin
      env.agents[core].pool = shared;
      fill_pool(env.agents[core].pool, 34'h0_0c00_0000 + (tb_addr_t'(core) << 16), 16);
    end
    reg_write(REG_MIGRATION, migration_value(1'b1, 1, 1));
    reg_write(REG_RATE, rate_value(15, 16));
    env.random_traffic(1);
    wait_starts(4, "low thresholds");

    // thresholds and rate limiter rewritten while migrations are in flight
    reg_write(REG_MIGRATION, migration_value(1'b1, 3, 3));
    reg_write(REG_RATE, rate_value(2, 64));
    env.wait_cycles(rng.range(200, 1000));
    reg_write(REG_MIGRATION, migration_value(1'b1, 1, 2));
    reg_write(REG_RATE, rate_value(8, 32));
    wait_starts(env.ctrl.migration_starts + 2, "settings rewritten");

    // A lookup that passed the compare stage before the write may still take its start, so the
    // count is read two cycles after the write.
    reg_write(REG_MIGRATION, migration_value(1'b0, 1, 2));
    env.wait_cycles(2);
    started = env.ctrl.migration_starts;
    env.wait_cycles(rng.range(3000, 5000));
    expect_true(
        env.ctrl.migration_starts == started, $sformatf(
        "%0d migrations started after the enable was cleared", env.ctrl.migration_starts - started
        ));
    expect_true(env.ctrl.migration_commits + env.ctrl.migration_cancels == started, $sformatf(
                "%0d migrations started, %0d committed and %0d cancelled",
                started,
                env.ctrl.migration_commits,
                env.ctrl.migration_cancels
                ));
    tb_note($sformatf(
            "enable cleared after %0d starts, %0d commits and %0d cancellations",
            started,
            env.ctrl.migration_commits,
            env.ctrl.migration_cancels
            ));

    reg_write(REG_MIGRATION, migration_value(1'b1, 1, 1));
    wait_starts(started + 2, "enable set again");
    env.drain();
    env.read_back();
  endtask
endclass
