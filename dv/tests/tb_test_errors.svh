// poison carried by a line through an M grant, a Downgrade, a WriteBack, a write-back to memory
// and a refill
virtual class tb_test_poison_base extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task expect_poison(tb_op op, bit [1:0] poison, string step);
    if (op.value.poison != poison) begin
      tb_fail($sformatf(
              "%s: line %h delivered with poison %b, expected %b",
              step,
              op.addr,
              op.value.poison,
              poison
              ));
    end
  endtask

  task journey(tb_addr_t addr, bit [1:0] poison, int unsigned set, int unsigned set_index,
               int unsigned bank);
    tb_op op;
    int unsigned port;
    longint unsigned writes;
    port = geometry.mem_port(addr);
    do_store(1, addr, op, TB_PREFER_READ_UNIQUE);
    expect_poison(op, poison, "M grant");
    do_load(2, addr, op);
    expect_poison(op, poison, "Downgrade");
    do_store(3, addr, op);
    expect_poison(op, poison, "second M grant");
    do_evict(3, addr, op, TB_PREFER_WRITEBACK);
    do_evict(1, addr, op);
    do_evict(2, addr, op);
    do_load(0, addr, op);
    expect_poison(op, poison, "read after WriteBack");
    do_evict(0, addr, op);
    writes = env.memories[port].write_count.exists(addr) ? env.memories[port].write_count[addr] : 0;
    fill_set(set, set_index, bank, 2000, WAYS + 4, 1);
    env.wait_idle();
    expect_true(env.memories[port].write_count.exists(addr
                ) && env.memories[port].write_count[addr] > writes, $sformatf(
                "line %h was not written back to memory", addr));
    expect_true(env.memory.read(addr).poison == poison, $sformatf(
                "line %h written to memory with WUSER %b, expected %b",
                addr,
                env.memory.read(
                    addr
                ).poison,
                poison
                ));
    do_load(4 % cfg.num_cores, addr, op);
    expect_true(op.last_request().served == SERVED_MEMORY, $sformatf(
                "line %h not refilled from memory", addr));
    expect_poison(op, poison, "refill");
    do_evict(4 % cfg.num_cores, addr, op);
  endtask
endclass

// an AXI read error poisons both beats of the line
class tb_test_poison_axi extends tb_test_poison_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t addr;
    tb_op op;
    disable_migration();
    addr = geometry.find_line(1, 12, 2, 50);
    env.memories[geometry.mem_port(addr)].force_read_resp[addr] = AXI_RESP_SLVERR;
    do_load(0, addr, op);
    expect_poison(op, 2'b11, "fill with SLVERR");
    env.wait_cycles(4);
    expect_error(ERROR_AXI_READ, addr, "AXI read error");
    expect_irq_status(int'(ERROR_AXI_READ), 1'b1, "AXI read error");
    do_evict(0, addr, op);
    journey(addr, 2'b11, 1, 12, 2);

    addr = geometry.find_line(0, 13, 5 % cfg.num_cores, 60);
    env.memories[geometry.mem_port(addr)].force_read_resp[addr] = AXI_RESP_DECERR;
    do_load(1, addr, op);
    expect_poison(op, 2'b11, "fill with DECERR");
    do_evict(1, addr, op);
    do_load(1, addr, op);
    expect_poison(op, 2'b11, "hit after DECERR");
    env.drain();
    env.read_back();
  endtask
endclass

// an injected double-bit error is returned poisoned from then on
class tb_test_poison_inject extends tb_test_poison_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t addr;
    tb_op op;
    disable_migration();
    addr = geometry.find_line(1, 9, 2, 70);
    arm_injection(1, 300, 2, 1);
    do_load(0, addr, op);
    do_evict(0, addr, op, TB_PREFER_EVICT);
    do_load(0, addr, op);
    expect_poison(op, 2'b10, "hit after a double-bit error in beat 1");
    env.wait_cycles(4);
    expect_error(ERROR_UNCORRECTABLE, addr, "double-bit error");
    expect_irq_status(int'(ERROR_UNCORRECTABLE), 1'b1, "double-bit error");
    expect_irq(1'b1, "double-bit error");
    do_evict(0, addr, op);
    journey(addr, 2'b10, 1, 9, 2);
    reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
    expect_irq(1'b0, "after clearing IRQ_STATUS");
    env.drain();
    env.read_back();
  endtask
endclass

// an injected single-bit error is corrected and logged
class tb_test_ecc_correct extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 2; round++) begin
      tb_addr_t addr;
      tb_op op;
      int unsigned bank;
      bank = round == 0 ? 2 : cfg.num_cores;
      addr = geometry.find_line(1, 20 + round, bank, 80);
      arm_injection(0, round == 0 ? 37 : 400, bank, 1);
      do_load(0, addr, op);
      do_evict(0, addr, op, TB_PREFER_EVICT);
      do_load(3, addr, op);
      expect_true(op.value.poison == 0, "corrected line delivered poisoned");
      env.wait_cycles(4);
      expect_error(ERROR_CORRECTABLE, addr, "single-bit error");
      expect_no_error(ERROR_UNCORRECTABLE, "single-bit error");
      expect_irq_status(int'(ERROR_CORRECTABLE), 1'b1, "single-bit error");
      expect_irq(1'b0, "single-bit error with the cause disabled");
      reg_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET | 32'h1);
      expect_irq(1'b1, "single-bit error with the cause enabled");
      reg_write(REG_IRQ_STATUS, 32'h1);
      expect_irq(1'b0, "after clearing the cause");
      reg_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET);
      clear_error(ERROR_CORRECTABLE);
      expect_no_error(ERROR_CORRECTABLE, "after clearing the record");
      do_evict(3, addr, op);
    end
    env.read_back();
  endtask
endclass

// an injected tag parity error found by a forwarded request and by a victim choice
class tb_test_tag_parity extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t addr;
    tb_op op;
    int unsigned owner;
    disable_migration();
    owner = 3;

    // forwarded hit while the owner holds the line clean, then dirty
    for (int round = 0; round < 2; round++) begin
      addr = geometry.find_line(2 % cfg.num_banksets, 30 + round, owner, 90);
      arm_injection(2, 0, owner, 2 % cfg.num_banksets);
      do_load(owner, addr, op);
      if (round == 1) do_store(owner, addr, op);
      do_load(0, addr, op);
      env.wait_cycles(4);
      expect_error(ERROR_TAG_PARITY, addr, "tag parity on a forwarded hit");
      expect_irq_status(int'(ERROR_TAG_PARITY), 1'b1, "tag parity on a forwarded hit");
      expect_true(agent(owner).state(addr) == MESI_I, "owner still holds the evicted line");
      if (round == 0) begin
        expect_true(op.value.poison == 2'b00, "clean line evicted for tag parity delivered poisoned");
      end else begin
        expect_true(op.value.poison == 2'b00,
                    "dirty data returned by the owner delivered poisoned");
      end
      expect_true(tb_line_match(env.ref_model.current(addr), op.value),
                  "line evicted for tag parity not delivered with its own data");
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      do_evict(0, addr, op);
    end

    // victim way with a bad tag, held by an L1 and never looked up again before its eviction
    addr = geometry.find_line(1, 33, 1, 95);
    arm_injection(2, 0, 1, 1);
    do_load(1, addr, op);
    fill_set(1, 33, 1, 3000, WAYS + 4, 2);
    env.wait_idle();
    env.wait_cycles(4);
    expect_true(agent(1).state(addr) == MESI_I, "victim with a bad tag still held by its L1");
    begin
      bit valid;
      int unsigned count;
      tb_addr_t logged;
      read_error(ERROR_TAG_PARITY, valid, count, logged);
      expect_true(valid && count != 0, "tag parity on a victim not logged");
      tb_note($sformatf("tag parity on a victim: %0d error(s), first at line %h", count, logged));
    end
    do_load(0, addr, op);
    expect_true(op.value.poison == 2'b00 && tb_line_match(env.ref_model.current(addr), op.value),
                "clean victim evicted for tag parity not delivered with its own data");
    do_evict(0, addr, op);
    env.read_back();
  endtask
endclass

// SLVERR and DECERR on reads and writes are logged, and write errors raise the interrupt
class tb_test_axi_errors extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    bit [1:0] codes[2];
    disable_migration();
    codes[0] = AXI_RESP_SLVERR;
    codes[1] = AXI_RESP_DECERR;
    foreach (codes[index]) begin
      tb_addr_t addr;
      tb_op op;
      int unsigned port;

      // read error
      addr = geometry.find_line(index, 40 + index, 4, 100);
      port = geometry.mem_port(addr);
      env.memories[port].force_read_resp[addr] = codes[index];
      do_load(0, addr, op);
      expect_true(op.value.poison == 2'b11, "fill with a read error not poisoned");
      env.wait_cycles(4);
      expect_error(ERROR_AXI_READ, addr, "AXI read error");
      expect_irq_status(int'(ERROR_AXI_READ), 1'b1, "AXI read error");
      clear_error(ERROR_AXI_READ);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      do_evict(0, addr, op);

      // write error, the written data is lost
      addr = geometry.find_line(index, 42 + index, 4, 110);
      port = geometry.mem_port(addr);
      do_store(0, addr, op);
      do_evict(0, addr, op);
      env.memories[port].force_write_resp[addr] = codes[index];
      fill_set(index, 42 + index, 4, 4000, WAYS + 4, 1);
      env.wait_idle();
      env.wait_cycles(4);
      expect_true(!env.memories[port].force_write_resp.exists(addr), $sformatf(
                  "line %h was not written back", addr));
      expect_error(ERROR_AXI_WRITE, addr, "AXI write error");
      expect_irq_status(int'(ERROR_AXI_WRITE), 1'b1, "AXI write error");
      expect_irq(1'b1, "AXI write error");
      reg_write(REG_IRQ_STATUS, 32'h1 << int'(ERROR_AXI_WRITE));
      expect_irq(1'b0, "after clearing the AXI write cause");
      clear_error(ERROR_AXI_WRITE);
      do_load(2, addr, op);
      expect_true(op.last_request().served == SERVED_MEMORY, "lost line not refilled");
      do_evict(2, addr, op);
    end
    env.read_back();
  endtask
endclass
