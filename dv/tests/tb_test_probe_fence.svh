// A core near-probes its yard bank or the hub for a line while a clean and invalidate of that
// line reaches the same bank. The invalidation fences the core's adapter, which waits for the
// probe's answer, so the probe must never wait behind the invalidation's transaction.
class tb_test_probe_fence extends tb_test_maint_base;
  localparam int unsigned ANSWER_LIMIT = 6000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    int unsigned rounds;
    rounds = length_arg("rounds", 128);
    disable_migration();
    enable_done_interrupt();
    for (int round = 0; round < rounds; round++) begin
      tb_addr_t addr;
      tb_op ops[$];
      tb_op probe;
      tb_op op;
      int unsigned prober;
      int unsigned sharer;
      int unsigned crowder;
      int unsigned bankset;
      int unsigned bank;
      int unsigned set_index;
      int offset;
      bit hub;
      bit crowd;
      bit dirty;
      prober = round % cfg.num_cores;
      sharer = (round + 1) % cfg.num_cores;
      crowder = (round + 2) % cfg.num_cores;
      hub = round % 2 == 1;
      crowd = (round / 2) % 2 == 1;
      dirty = (round / 4) % 2 == 1;
      offset = 2 * (round / 4) - 8;
      bankset = round % cfg.num_banksets;
      bank = hub ? cfg.num_cores : prober;
      set_index = (round * 11 + 5) % cfg.bank_kb;
      addr = geometry.find_line(bankset, set_index, bank, 60000 + round * 300);

      // resident in the bank, held by another core so that the invalidation has a copy to take
      make_resident(addr, prober);
      if (dirty) do_store(sharer, addr, op);
      else do_load(sharer, addr, op);
      if (crowd) begin
        for (int index = 0; index < 6; index++) begin
          ops.push_back(
              agent(crowder).load(
              geometry.find_line(bankset, set_index + 3 * (index + 1), bank, 61000 + round * 300)));
        end
      end

      // the probe is sent from 8 cycles before the start to 54 cycles after it
      set_address(addr);
      if (offset < 0) begin
        probe = agent(prober).load(addr);
        env.wait_cycles(-offset);
        start_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_ADDRESS);
      end else begin
        start_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_ADDRESS);
        env.wait_cycles(offset);
        probe = agent(prober).load(addr);
      end
      wait_operation(ANSWER_LIMIT);
      env.wait_op(probe, ANSWER_LIMIT);
      expect_true(agent(sharer).state(addr) == MESI_I, $sformatf(
                  "round %0d: core %0d keeps line %h after its invalidation", round, sharer, addr));
      wait_ops(ops);
      env.wait_idle();
      expect_memory_current(addr, $sformatf("round %0d: clean and invalidate", round));
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
