// A tag parity error leaves the line's data and dirty state intact, so its parity eviction writes
// to memory only what the eviction of a victim would write
class tb_test_parity_writeback extends tb_test;
  localparam int unsigned MEMORY_CYCLES = 20;
  localparam int unsigned QUIET_CYCLES = 200;
  localparam int unsigned MIGRATION_CYCLES = 800;
  localparam bit [APB_DATA_W-1:0] MIGRATION_YARD_ONE = 32'h0000_0311;

  string name;
  int unsigned snoops_before[$];

  function new(tb_env env, string name);
    super.new(env);
    this.name = name;
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.fixed_latency = 1;
    cfg.fixed_latency_cycles = MEMORY_CYCLES;
  endfunction

  task body();
    if (env.placement_static) tb_fail({name, " needs local placement"});
    case (name)
      "parity_clean_evict": clean_evict();
      "parity_dirty_evict": dirty_evict();
      "parity_dirty_l1": dirty_l1();
      default: tb_fail($sformatf("unknown parity write-back case %s", name));
    endcase
    env.drain();
    env.read_back();
  endtask

  // both write address channels, from now on
  function void watch_writes(tb_addr_t addr);
    foreach (env.memories[port]) env.memories[port].aw_offered.delete(addr);
    snoops_before.delete();
    foreach (env.agents[core]) snoops_before.push_back(env.agents[core].snoops);
  endfunction

  function bit write_offered(tb_addr_t addr);
    foreach (env.memories[port]) if (env.memories[port].aw_offered.exists(addr)) return 1;
    return 0;
  endfunction

  // the parity eviction sends one Invalidate to every core
  function void expect_invalidate_everywhere(string text);
    foreach (env.agents[core]) begin
      expect_true(env.agents[core].snoops == snoops_before[core] + 1, $sformatf(
                  "%s: core %0d received %0d snoops, expected the parity eviction's Invalidate",
                  text, core, env.agents[core].snoops - snoops_before[core]));
    end
  endfunction

  task expect_one_parity_error(tb_addr_t addr, string text);
    bit valid;
    int unsigned count;
    tb_addr_t logged;
    read_error(ERROR_TAG_PARITY, valid, count, logged);
    expect_true(valid && count == 1 && logged == addr, $sformatf(
                "%s: tag parity record valid %b count %0d line %h, expected one error at line %h",
                text, valid, count, logged, addr));
  endtask

  function void expect_served(tb_op op, cm_served_e served, string text);
    expect_true(op.last_request().has_data && op.last_request().served == served, $sformatf(
                "%s: %s served %s with data %b, expected %s with data", text,
                op.last_request().describe(), tb_served_name(op.last_request().served),
                op.last_request().has_data, tb_served_name(served)));
  endfunction

  function void expect_clean_value(tb_op op, tb_line_t expected, string text);
    expect_true(op.value.poison == 2'b00 && op.value == expected, $sformatf(
                "%s: line %h delivered as %s, expected %s", text, op.addr, tb_line_str(op.value),
                tb_line_str(expected)));
  endfunction

  // memory took exactly one write of the line since the count, with the expected value clean
  function void expect_written(tb_addr_t addr, longint unsigned writes, tb_line_t expected,
                               string text);
    expect_true(writes_of(addr) == writes + 1, $sformatf(
                "%s: %0d AXI writes of line %h, expected one", text, writes_of(addr) - writes,
                addr));
    expect_true(env.memory.read(addr) == expected, $sformatf(
                "%s: memory holds %s for line %h, expected %s", text,
                tb_line_str(env.memory.read(addr)), addr, tb_line_str(expected)));
  endfunction

  // clean line in core 2's yard of bankset 1
  task clean_evict();
    tb_addr_t addr;
    tb_line_t original;
    longint unsigned writes;
    tb_op op;
    tb_op evict;
    int unsigned core;
    core = 2;
    addr = 34'h0_b06f_6859;
    expect_true(geometry.bankset(addr) == 1, $sformatf("line %h is not in bankset 1", addr));
    disable_migration();
    original = env.ref_model.current(addr);
    reg_write(REG_INJECT, 32'h8012_0002);

    do_load(core, addr, op);
    expect_response(op.last_request(), MESI_E, 1'b1, SERVED_MEMORY);
    expect_clean_value(op, original, "first ReadShared");

    writes = writes_of(addr);
    watch_writes(addr);
    evict = agent(core).evict(addr, TB_PREFER_EVICT);
    env.wait_op(evict);
    expect_true(evict.last_request().op == REQ_EVICT, "the line was not given up by an Evict");
    expect_true(evict.last_request().served == SERVED_FAR, $sformatf(
                "Evict served %s, expected by the locator",
                tb_served_name(evict.last_request().served)));
    env.wait_cycles(QUIET_CYCLES);
    env.wait_idle();
    expect_true(!write_offered(addr) && writes_of(addr) == writes, $sformatf(
                "clean line %h was written to memory by its parity eviction", addr));
    expect_invalidate_everywhere("parity eviction of a clean line");
    expect_one_parity_error(addr, "parity eviction of a clean line");
    expect_true(env.memory.read(addr) == original, "memory lost the clean line");

    do_load(core, addr, op);
    expect_response(op.last_request(), MESI_E, 1'b1, SERVED_MEMORY);
    expect_clean_value(op, original, "ReadShared after the parity eviction");
  endtask

  // line dirty in the L2 alone, moved by a migration whose Install takes the tag flip
  task dirty_evict();
    tb_addr_t addr;
    tb_line_t original;
    tb_line_t stored;
    longint unsigned writes;
    tb_op op;
    tb_op evict;
    int unsigned owner;
    int unsigned reader;
    int unsigned bankset;
    owner = 0;
    reader = 1;
    bankset = 1;
    addr = geometry.find_line(bankset, 9, owner, 400);
    reg_write(REG_MIGRATION, MIGRATION_YARD_ONE);
    original = env.ref_model.current(addr);

    do_store(owner, addr, op, TB_PREFER_READ_UNIQUE);
    expect_response(op.last_request(), MESI_M, 1'b1, SERVED_MEMORY);
    do_evict(owner, addr, op, TB_PREFER_WRITEBACK);
    expect_true(op.last_request().op == REQ_WRITEBACK, "the store was not written back");
    stored = env.ref_model.current(addr);
    expect_true(stored != original, "the store left the line unchanged");
    writes = writes_of(addr);
    expect_true(writes == 0, "the WriteBack reached memory before the parity eviction");

    arm_injection(2, 0, reader, bankset);
    do_load(reader, addr, op);
    expect_served(op, SERVED_FAR, "far ReadShared");
    expect_clean_value(op, stored, "far ReadShared");

    // Nothing at the ports shows the move before the line is used again, and any use finds the
    // flipped tag. The Evict after the wait therefore tells whether the line came into the yard.
    env.wait_cycles(MIGRATION_CYCLES);
    watch_writes(addr);
    evict = agent(reader).evict(addr, TB_PREFER_EVICT);
    env.wait_op(evict);
    env.wait_cycles(QUIET_CYCLES);
    env.wait_idle();
    begin
      bit valid;
      int unsigned count;
      tb_addr_t logged;
      read_error(ERROR_TAG_PARITY, valid, count, logged);
      if (!valid) begin
        tb_fail($sformatf(
                "line %h did not move into the yard of core %0d within %0d cycles: its Evict found no tag parity error",
                addr, reader, MIGRATION_CYCLES));
      end
    end
    expect_invalidate_everywhere("parity eviction of a dirty line");
    expect_one_parity_error(addr, "parity eviction of a dirty line");
    expect_written(addr, writes, stored, "parity eviction of a dirty line");

    do_load(owner, addr, op);
    expect_served(op, SERVED_MEMORY, "ReadShared after the parity eviction");
    expect_clean_value(op, stored, "ReadShared after the parity eviction");
  endtask

  // line held in M with a store when another core's forward finds the error
  task dirty_l1();
    tb_addr_t addr;
    tb_line_t stored;
    longint unsigned writes;
    tb_op op;
    int unsigned owner;
    int unsigned reader;
    int unsigned bankset;
    owner = 2;
    reader = 0;
    bankset = 1;
    addr = geometry.find_line(bankset, 13, owner, 500);
    disable_migration();

    arm_injection(2, 0, owner, bankset);
    do_store(owner, addr, op, TB_PREFER_READ_UNIQUE);
    expect_response(op.last_request(), MESI_M, 1'b1, SERVED_MEMORY);
    stored = env.ref_model.current(addr);
    expect_true(stored != tb_initial_line(addr), "the store left the line unchanged");
    writes = writes_of(addr);

    watch_writes(addr);
    do_load(reader, addr, op);
    env.wait_cycles(QUIET_CYCLES);
    env.wait_idle();
    expect_true(agent(owner).state(addr) == MESI_I, "the owner still holds the evicted line");
    expect_clean_value(op, stored, "ReadShared that found the parity error");
    expect_invalidate_everywhere("parity eviction of a modified line");
    expect_one_parity_error(addr, "parity eviction of a modified line");
    expect_written(addr, writes, stored, "parity eviction of a modified line");
  endtask
endclass
