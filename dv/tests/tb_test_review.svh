// A granted ReadUnique waits in the reorder buffer behind an older miss while a Downgrade or an
// Invalidate reaches the core. The grant is lowered, the core sends the ReadUnique again, and
// that retry races another core's Upgrade and the Invalidate it sends.
class tb_test_keep_race extends tb_test;
  int unsigned miss_latency = 150;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = miss_latency;
    cfg.mem_latency_max = miss_latency;
    cfg.upgrade_percent = 0;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 16; round++) begin
      tb_addr_t addr;
      tb_addr_t older_addr;
      tb_op older;
      tb_op first;
      tb_op snooper;
      tb_op racer;
      tb_op op;
      bit downgrade;
      int offset;
      longint unsigned due;
      cm_mesi_e lowered;
      downgrade = round % 4 != 3;
      offset = (round % 8) * 4 - 16;
      addr = fresh_line((round % 2 == 0) ? cfg.num_cores : 3);
      older_addr = fresh_line(round % cfg.num_cores);
      make_resident(addr, 2);

      // the older miss keeps the ReadUnique's grant in the reorder buffer
      older = agent(0).load(older_addr);
      env.wait_cycles(2);
      first = agent(0).store(addr, TB_PREFER_READ_UNIQUE);
      env.wait_cycles(40);
      expect_true(!older.done, "the older miss completed before the snoop was sent");
      if (downgrade) snooper = agent(1).load(addr);
      else snooper = agent(1).store(addr, TB_PREFER_READ_UNIQUE);
      env.wait_op(snooper);

      // the second request is timed around the retry of the lowered ReadUnique
      due = older.requests[0].accept_cycle + 64'(miss_latency);
      if (offset < 0) due -= 64'(-offset);
      else due += 64'(offset);
      while (tb_cycle < due) env.wait_cycles(1);
      if (downgrade) racer = agent(1).store(addr, TB_PREFER_UPGRADE);
      else racer = agent(2).load(addr);
      env.wait_op(older);
      env.wait_op(first);
      env.wait_op(racer);
      env.wait_idle();

      // an Upgrade accepted before the lowered response left may lower it once more, to I
      lowered = downgrade ? MESI_S : MESI_I;
      if (downgrade && racer.requests[0].accept_cycle < first.requests[0].done_cycle &&
          first.requests[0].grant == MESI_I) begin
        lowered = MESI_I;
      end
      expect_true(first.requests.size() >= 2, $sformatf(
                  "round %0d: the ReadUnique of core 0 was not sent again", round));
      expect_true(first.requests[0].grant == lowered && first.requests[0].snoops_seen != 0,
                  $sformatf(
                  "round %0d: buffered grant %s after %s, expected %s",
                  round,
                  tb_mesi_name(
                      first.requests[0].grant
                  ),
                  downgrade ? "a Downgrade" : "an Invalidate",
                  tb_mesi_name(
                      lowered
                  )
                  ));
      expect_true(first.last_request().grant == MESI_M, $sformatf(
                  "round %0d: the retried ReadUnique completed in %s",
                  round,
                  tb_mesi_name(
                      first.last_request().grant
                  )
                  ));
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass

// Misses to one bank while every core holds its response ready low, so that fill data waits in
// the mesh after its miss-status register is freed and the register is reused by a new miss.
class tb_test_fill_id_reuse extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 64;
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 2;
  endfunction

  task body();
    disable_migration();
    for (int round = 0; round < 6; round++) begin
      tb_addr_t lines[$];
      tb_op ops[$];
      int unsigned set;
      int unsigned bank;
      int unsigned count;
      set   = round % cfg.num_banksets;
      bank  = (round % 2 == 0) ? cfg.num_cores : round % cfg.num_cores;
      count = (3 * cfg.num_mshrs > ROB_DEPTH + 8) ? 3 * cfg.num_mshrs : ROB_DEPTH + 8;
      for (int index = 0; index < count; index++) begin
        lines.push_back(geometry.find_line(
                        set, 60 + index, bank, 3000 + round * 5000 + (index / cfg.bank_kb) * 1000));
      end

      hold_responses(1);
      // every other round one core asks for every line, so that its reorder buffer fills
      foreach (lines[index]) begin
        int unsigned core;
        core = (round % 2 == 0) ? round % cfg.num_cores : index % cfg.num_cores;
        ops.push_back(agent(core).load(lines[index]));
      end
      env.wait_cycles(150 + 100 * (round % 3));
      hold_responses(0);
      wait_ops(ops);
      env.wait_idle();
      foreach (lines[index]) begin
        expect_true(reads_of(lines[index]) == 1, $sformatf(
                    "line %h read %0d times from memory", lines[index], reads_of(lines[index])));
      end
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
