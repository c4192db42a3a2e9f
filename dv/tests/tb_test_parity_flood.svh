// A bank with two ways in tag parity error in one set meets near probes and retried forwards to
// that set while both parity eviction slots wait for a core that holds its snoops. A tag parity
// error of another bank found then must still be reported, evicted and its request answered with
// the line's own data.
class tb_test_parity_flood extends tb_test;
  localparam int unsigned PROBES = 12;
  localparam int unsigned PROBE_GAP = 40;
  localparam int unsigned STALL_CYCLES = 600;
  localparam int unsigned ANSWER_LIMIT = 8000;

  function new(tb_env env);
    super.new(env);
  endfunction

  task load_kept(int unsigned core, tb_addr_t addr);
    tb_op op;
    op = agent(core).load(addr);
    env.wait_op(op);
  endtask

  task body();
    int unsigned bankset;
    int unsigned holder;
    tb_addr_t pair[$];
    tb_addr_t probes[$];
    tb_addr_t evicted;
    tb_addr_t lost;
    tb_op ops[$];
    tb_op op;
    disable_migration();
    bankset = 0;
    holder = cfg.num_cores - 1;
    set_lines(pair, bankset, 8, 1, 600, 2);
    set_lines(probes, bankset, 8, 1, 700, PROBES);
    evicted = geometry.find_line(bankset, 9, holder, 800);
    lost = geometry.find_line(bankset, 10, 2, 900);

    // Parity evictions wait for the holder's answer to their Invalidate, so every slot stays
    // taken. Two ways of one set of bank 1 and one way each of banks 2 and 3 take tag faults.
    agent(holder).hold_snoops = 1'b1;
    foreach (pair[index]) begin
      arm_injection(2, 0, 1, bankset);
      load_kept(0, pair[index]);
    end
    arm_injection(2, 0, holder, bankset);
    load_kept(0, evicted);
    arm_injection(2, 0, 2, bankset);
    load_kept(0, lost);
    env.wait_cycles(20);
    expect_true(tb_copy::parity_ways(bankset, 2, 10) == 1, "the way of bank 2 does not fail parity");

    // the fault of bank 3 takes the second slot
    ops.push_back(agent(2).load(evicted));
    env.wait_cycles(100);

    // Near probes find the lower way of bank 1 and the retried forward the higher one.
    ops.push_back(agent(1).load(pair[1]));
    foreach (probes[index]) begin
      env.wait_cycles(PROBE_GAP);
      ops.push_back(agent(1).load(probes[index]));
    end

    // the error of bank 2 is found while both slots are taken
    op = agent(2).load(lost);
    ops.push_back(op);
    env.wait_cycles(STALL_CYCLES);
    tb_note($sformatf("parity flood: %0d tag parity events before the holder answers",
                      tb_copy::parity_events));
    agent(holder).hold_snoops = 1'b0;

    foreach (ops[index]) env.wait_op(ops[index], ANSWER_LIMIT);
    expect_true(op.value.poison == 2'b00 && tb_line_match(env.ref_model.current(lost), op.value),
                "clean line evicted for tag parity not delivered with its own data");
    env.wait_idle();
    env.read_back();
  endtask
endclass
