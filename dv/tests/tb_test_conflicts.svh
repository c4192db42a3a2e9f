// more lines than ways in one set of one bank, written and read by several cores at once
class tb_test_set_conflict extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 8;
  endfunction

  task body();
    tb_rng rng;
    longint unsigned refills;
    disable_migration();
    rng = new(cfg.seed, 64'h600);
    refills = 0;
    for (int round = 0; round < length_arg("rounds", 4); round++) begin
      tb_addr_t lines[$];
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned others;
      longint unsigned reads;
      longint unsigned after;
      set = round % cfg.num_banksets;
      set_index = rng.range(0, cfg.bank_kb - 1);
      bank = (round == 0) ? 0 : (round == 1) ? cfg.num_cores : rng.range(0, cfg.num_cores);
      set_lines(lines, set, set_index, bank, 200 + round * 300, WAYS + 8);
      others = cfg.num_cores - 1;

      // core 0 writes a set's worth of lines
      for (int index = 0; index < WAYS; index++) void'(agent(0).store(lines[index]));
      env.wait_idle();
      reads = 0;
      foreach (lines[index]) reads += reads_of(lines[index]);

      // the other cores take the rest at once while core 0 reads its first lines back
      for (int index = WAYS; index < lines.size(); index++) begin
        int unsigned core;
        core = 1 + index % others;
        if (index % 2 == 0) void'(agent(core).store(lines[index]));
        else void'(agent(core).load(lines[index]));
      end
      for (int index = 0; index < 8; index++) void'(agent(0).load(lines[index]));
      env.wait_idle();

      // every core on the whole pool
      foreach (env.agents[core]) env.agents[core].pool = lines;
      env.random_traffic(1);
      env.wait_cycles(3000);
      env.random_traffic(0);
      env.wait_idle();
      foreach (env.agents[core]) begin
        env.agents[core].evict_all();
        env.agents[core].pool.delete();
      end
      env.wait_idle();
      after = 0;
      foreach (lines[index]) after += reads_of(lines[index]);
      refills += after - reads;
      tb_note($sformatf(
              "set %0d of bank %0d in bankset %0d: %0d lines, %0d memory reads after the first fills",
              set_index,
              bank,
              set,
              lines.size(),
              after - reads
              ));
    end
    expect_at_end(refills != 0, "no line of a conflicting set was refilled");
    env.read_back();
  endtask
endclass

// a line chosen as a victim and refilled while other cores queue requests to it
class tb_test_refill_conflict extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 24;
  endfunction

  task body();
    int unsigned refilled;
    int unsigned rounds;
    disable_migration();
    refilled = 0;
    rounds = length_arg("rounds", 12);
    for (int round = 0; round < rounds; round++) begin
      tb_addr_t lines[$];
      tb_addr_t target;
      tb_op ops[$];
      tb_op op;
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned delay;
      longint unsigned reads;
      set = round % cfg.num_banksets;
      set_index = (round * 11 + 5) % cfg.bank_kb;
      bank = (round % 3 == 0) ? cfg.num_cores : round % cfg.num_cores;
      set_lines(lines, set, set_index, bank, 400 + round * 50, WAYS + 4);
      target = lines[0];

      // the target is used first, so it is the least recently used line of the full set
      if (round % 2 == 0) begin
        do_load(1, target, op);
        do_load(2, target, op);
      end else begin
        do_store(1, target, op);
      end
      for (int index = 1; index < WAYS; index++) make_resident(lines[index], 3);
      reads = reads_of(target);

      // fills push the target out while the other cores ask for it
      delay = (round * 7) % 40;
      for (int index = WAYS; index < lines.size(); index++) begin
        ops.push_back(agent(0).load(lines[index]));
      end
      env.wait_cycles(delay);
      ops.push_back(agent(1).store(target));
      ops.push_back(agent(2).load(target));
      ops.push_back(agent(3).store(target, TB_PREFER_READ_UNIQUE));
      wait_ops(ops);
      env.wait_idle();
      if (reads_of(target) > reads) refilled++;
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    tb_note($sformatf("target refilled from memory in %0d of %0d rounds", refilled, rounds));
    expect_at_end(refilled != 0, "the target line was never evicted and refilled");
    env.read_back();
  endtask
endclass
