// Every write-back buffer entry of one port waiting for B. Dirty victims take every credit of the
// port's locators but the one that each keeps, and a tag parity eviction of a modified line in
// each bankset of the port takes that last one. Each bankset uses one core and lines whose
// static bank is that core's yard bank, so that every fill of the bankset lands in the same bank
// under either placement policy.
class tb_test_axi_writes_full extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 40;
  endfunction

  // Clean fills of twice as many lines as ways push every line of the set out. The loads of a set
  // are queued together and the Evicts behind them, because an Evict waits for the load of its
  // line and holds back every later operation of the core.
  function void push_out(ref tb_op ops[$], input int unsigned set, input int unsigned set_index,
                         input int unsigned core, input int unsigned start);
    tb_addr_t lines[$];
    set_lines(lines, set, set_index, core, start, 2 * WAYS);
    foreach (lines[index]) ops.push_back(agent(core).load(lines[index]));
    foreach (lines[index]) ops.push_back(agent(core).evict(lines[index], TB_PREFER_EVICT));
  endfunction

  task body();
    int unsigned ports;
    disable_migration();
    ports = length_arg("ports", MEM_PORTS);
    for (int unsigned port = 0; port < ports && port < cfg.num_banksets; port++) begin
      int unsigned banksets[$];
      int unsigned share;
      int unsigned victims;
      int unsigned waited;
      longint unsigned hits_before;
      tb_addr_t bad[$];
      tb_op ops[$];
      for (int unsigned set = 0; set < cfg.num_banksets; set++) begin
        if ((set & 1) == port) banksets.push_back(set);
      end
      share   = WB_BUFFER_DEPTH / banksets.size();
      victims = WB_BUFFER_DEPTH - banksets.size();

      // In each bankset one line modified in the L2 in each of share - 1 sets, and a line that
      // the core keeps modified in its L1 whose tag takes the armed flip at its fill. Nothing
      // else may look up the set of that line until B is held.
      foreach (banksets[index]) begin
        int unsigned set;
        int unsigned core;
        int unsigned set_index;
        tb_op op;
        set = banksets[index];
        core = set % cfg.num_cores;
        set_index = (set * 23 + 5) % cfg.bank_kb;
        for (int unsigned other = 1; other < share; other++) begin
          tb_addr_t dirty[$];
          set_lines(dirty, set, (set_index + other) % cfg.bank_kb, core, 4100 + set * 500, 1);
          do_store(core, dirty[0], op);
          do_evict(core, dirty[0], op, TB_PREFER_WRITEBACK);
        end
        bad.push_back(geometry.find_line(set, set_index, core, 4000 + set * 500));
        arm_injection(2, 3 + set, core, set);
        do_store(core, bad[$], op);
      end

      // clean fills push the modified lines out while the port holds its write responses
      hits_before = env.coverage.hits["full.axi_writes"];
      env.memories[port].hold_responses = 1'b1;
      foreach (banksets[index]) begin
        int unsigned set;
        int unsigned core;
        int unsigned set_index;
        set = banksets[index];
        core = set % cfg.num_cores;
        set_index = (set * 23 + 5) % cfg.bank_kb;
        for (int unsigned other = 1; other < share; other++) begin
          push_out(ops, set, (set_index + other) % cfg.bank_kb, core, 6000 + set * 500);
        end
      end
      waited = 0;
      while (env.coverage.port_writes[port] < victims && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(200);
      expect_true(env.coverage.port_writes[port] == victims, $sformatf(
                  "port %0d has %0d victim writes waiting for B, expected %0d",
                  port,
                  env.coverage.port_writes[port],
                  victims
                  ));

      // Another core reads each flipped line. Its forward finds the parity error, and the parity
      // eviction writes the data of the core that modified the line.
      foreach (banksets[index]) begin
        ops.push_back(agent((banksets[index] + 1) % cfg.num_cores).load(bad[index]));
      end
      waited = 0;
      while (env.coverage.hits["full.axi_writes"] == hits_before && waited < 3000) begin
        env.wait_cycles(1);
        waited++;
      end
      expect_true(env.coverage.hits["full.axi_writes"] != hits_before, $sformatf(
                  "port %0d never had %0d writes waiting for B (most %0d)",
                  port,
                  WB_BUFFER_DEPTH,
                  env.coverage.most_port_writes
                  ));
      tb_note($sformatf("port %0d holds %0d writes waiting for B", port, WB_BUFFER_DEPTH));

      env.memories[port].hold_responses = 1'b0;
      wait_ops(ops);
      env.wait_idle();
      foreach (bad[index]) begin
        expect_true(writes_of(bad[index]) != 0, $sformatf(
                    "modified line %h was not written back by its parity eviction", bad[index]));
        expect_memory_current(bad[index], "parity eviction");
      end
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
