// every write-back buffer entry of one port waiting for B: dirty victims take all credits but the
// one the locator keeps, and a tag parity eviction of a modified line takes that last one
class tb_test_axi_writes_full extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 40;
  endfunction

  task body();
    disable_migration();
    for (int unsigned set = 0; set < cfg.num_banksets && set < MEM_PORTS; set++) begin
      tb_addr_t bad;
      tb_addr_t newcomers[$];
      tb_op ops[$];
      tb_op op;
      int unsigned set_index;
      int unsigned bank;
      int unsigned port;
      longint unsigned hits_before;
      int unsigned waited;
      set_index = (set * 23 + 5) % cfg.bank_kb;
      bank = (set % 2 == 0) ? 1 : cfg.num_cores;

      // The flip lands on the tag write of the next fill in the bank, which is the store of the
      // bad line. Nothing else may look up its set until B is held.
      bad = geometry.find_line(set, set_index, bank, 4000 + set * 500);
      port = geometry.mem_port(bad);
      arm_injection(2, 3 + set, bank, set);
      do_store(0, bad, op);

      // one line modified in the L2 in each of the other sets
      for (int unsigned other = 1; other < WB_BUFFER_DEPTH; other++) begin
        tb_addr_t dirty[$];
        set_lines(dirty, set, (set_index + other) % cfg.bank_kb, bank, 4100 + set * 500, 1);
        do_store(3 % cfg.num_cores, dirty[0], op);
        do_evict(3 % cfg.num_cores, dirty[0], op, TB_PREFER_WRITEBACK);
      end

      // clean fills push the modified lines out while the port holds its write responses
      hits_before = env.coverage.hits["full.axi_writes"];
      env.memories[port].hold_responses = 1'b1;
      for (int unsigned other = 1; other < WB_BUFFER_DEPTH; other++) begin
        fill_set(set, (set_index + other) % cfg.bank_kb, bank, 6000 + set * 500, 2 * WAYS, 2);
      end
      waited = 0;
      while (env.coverage.port_writes[port] < WB_BUFFER_DEPTH - 1 && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(200);
      expect_true(env.coverage.port_writes[port] == WB_BUFFER_DEPTH - 1, $sformatf(
                  "port %0d has %0d victim writes waiting for B, expected %0d",
                  port,
                  env.coverage.port_writes[port],
                  WB_BUFFER_DEPTH - 1
                  ));

      // a miss to the bad set finds the parity error and evicts the line that core 0 modified
      set_lines(newcomers, set, set_index, bank, 8000 + set * 500, 2);
      foreach (newcomers[index]) ops.push_back(agent(1).load(newcomers[index]));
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
      expect_true(writes_of(bad) != 0, $sformatf(
                  "line %h modified by core 0 was not written back by its parity eviction", bad));
      expect_memory_current(bad, "parity eviction");
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
