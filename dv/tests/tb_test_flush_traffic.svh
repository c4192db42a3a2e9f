// invalidating full flushes while every core keeps missing on two crowded sets of each bankset
class tb_test_flush_traffic extends tb_test_maint_base;
  int unsigned flushes = 16;
  int unsigned lead_cycles = 800;
  int unsigned lines_per_set = 24;
  int unsigned bystanders_per_set = 3;

  // Lines that the traffic never names, in sets of their own, so that only the flush can remove
  // them. Fills of the traffic can neither victimize nor refill them during a flush.
  tb_addr_t bystanders[$];

  // per flush
  int unsigned overlapped;
  int unsigned filled_during;
  int unsigned copies_removed;
  int unsigned bystanders_refilled;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned value;
    if ($value$plusargs("flushes=%d", value)) flushes = value;
    if ($value$plusargs("lead=%d", value)) lead_cycles = value;
    cfg.issue_percent = 30;
    cfg.writeback_from_e_percent = 0;
    cfg.keep_history = 1;
  endfunction

  // two sets of every bankset for the traffic, two further sets for the bystanders
  function void choose_lines(tb_rng rng);
    tb_addr_t pool[$];
    for (int unsigned bankset = 0; bankset < cfg.num_banksets; bankset++) begin
      int unsigned sets[4];
      sets[0] = rng.range(0, cfg.bank_kb - 1);
      for (int index = 1; index < 4; index++) sets[index] = (sets[index-1] + 1) % cfg.bank_kb;
      set_lines(pool, bankset, sets[0], rng.range(0, cfg.num_cores), rng.range(1, 1000),
                lines_per_set);
      set_lines(pool, bankset, sets[1], rng.range(0, cfg.num_cores), rng.range(1, 1000),
                lines_per_set);
      set_lines(bystanders, bankset, sets[2], rng.range(0, cfg.num_cores), rng.range(1, 1000),
                bystanders_per_set);
      set_lines(bystanders, bankset, sets[3], rng.range(0, cfg.num_cores), rng.range(1, 1000),
                bystanders_per_set);
    end
    foreach (env.agents[core]) env.agents[core].pool = pool;
  endfunction

  // The cores make every bystander resident in the L2 alone, half of them dirty. Each one is
  // requested here first since the last flush, so its fill must come from memory.
  task place_bystanders(int unsigned round, output tb_op fills[$], output tb_op ops[$]);
    foreach (bystanders[index]) begin
      tb_l1_agent l1;
      l1 = agent((index + round) % cfg.num_cores);
      if ((index + round) % 2 == 0) fills.push_back(l1.store(bystanders[index]));
      else fills.push_back(l1.load(bystanders[index]));
      ops.push_back(fills[$]);
    end
    foreach (bystanders[index]) begin
      ops.push_back(agent((index + round) % cfg.num_cores).evict(bystanders[index]));
    end
  endtask

  task check_bystander_fills(tb_op ops[$], int unsigned round);
    foreach (ops[index]) begin
      tb_request request;
      env.wait_op(ops[index]);
      request = ops[index].requests[0];
      expect_true(request.served == SERVED_MEMORY, $sformatf(
                  "flush %0d: %s was not filled from memory after the flush (served %s)",
                  round - 1,
                  request.describe(),
                  tb_served_name(
                      request.served
                  )
                  ));
      bystanders_refilled++;
    end
  endtask

  // An L1 copy left at DONE must come from a read answered after the flush started, because the
  // flush invalidates every L1 copy of the lines it reaches and a fill during the flush is legal.
  function void check_copies(longint unsigned window_start, int unsigned round);
    bit acquired[tb_addr_t];
    foreach (env.agents[core]) begin
      tb_l1_agent l1;
      l1 = agent(core);
      acquired.delete();
      for (int index = l1.history.size() - 1; index >= 0; index--) begin
        if (l1.history[index].done_cycle < window_start) break;
        if (l1.history[index].is_read()) acquired[l1.history[index].addr] = 1'b1;
      end
      foreach (l1.lines[addr]) begin
        expect_true(acquired.exists(addr), $sformatf(
                    "flush %0d: core %0d still holds line %h in %s from before the flush",
                    round,
                    core,
                    addr,
                    tb_mesi_name(
                        l1.lines[addr].state
                    )
                    ));
      end
    end
  endfunction

  function int unsigned held_copies();
    int unsigned count = 0;
    foreach (env.agents[core]) count += agent(core).lines.size();
    return count;
  endfunction

  function longint unsigned accepted_total();
    longint unsigned count = 0;
    foreach (env.agents[core]) count += env.scoreboard.accepted_count[core];
    return count;
  endfunction

  function int unsigned fills_since(longint unsigned window_start);
    int unsigned count = 0;
    foreach (env.agents[core]) begin
      tb_l1_agent l1;
      l1 = agent(core);
      for (int index = l1.history.size() - 1; index >= 0; index--) begin
        if (l1.history[index].done_cycle < window_start) break;
        if (l1.history[index].accept_cycle >= window_start &&
            l1.history[index].served == SERVED_MEMORY) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  task body();
    tb_rng rng;
    tb_op fills[$];
    tb_op ops[$];
    bit [APB_DATA_W-1:0] status;
    rng = new(cfg.seed, 64'h4f1);
    enable_done_interrupt();
    choose_lines(rng);
    env.random_traffic(1);

    for (int unsigned round = 0; round < flushes; round++) begin
      longint unsigned window_start;
      longint unsigned accepted_before;
      int unsigned copies;
      int unsigned fill_count;
      longint unsigned accepted;
      string text;
      text = $sformatf("flush %0d", round);

      place_bystanders(round, fills, ops);
      env.wait_cycles(lead_cycles);
      if (round != 0) check_bystander_fills(fills, round);
      wait_ops(ops);

      window_start = tb_cycle;
      accepted_before = accepted_total();
      copies = held_copies();
      start_operation(MAINT_INVALIDATE, MAINT_TARGET_FLUSH);
      reg_read(REG_MAINT_STATUS, status);
      expect_true(status[MAINT_STATUS_BUSY] && !status[MAINT_STATUS_DONE], $sformatf(
                  "%s: MAINT_STATUS %h after the start", text, status));
      wait_operation();

      // the traffic keeps running while the results are read
      check_copies(window_start, round);
      foreach (bystanders[index]) expect_memory_current(bystanders[index], text);
      accepted = accepted_total() - accepted_before;
      fill_count = fills_since(window_start);
      if (accepted != 0) overlapped++;
      if (fill_count != 0) filled_during++;
      copies_removed += copies;
      tb_note($sformatf(
              "%s: %0d cycles, %0d requests accepted and %0d fills from memory meanwhile, %0d L1 copies at the start",
              text,
              last_duration,
              accepted,
              fill_count,
              copies
              ));
    end

    // the bystanders' first fills after the last flush
    place_bystanders(flushes, fills, ops);
    check_bystander_fills(fills, flushes);
    wait_ops(ops);

    tb_note($sformatf(
            "flushes under traffic: %0d of %0d overlapped accepted requests, %0d overlapped fills",
            overlapped,
            flushes,
            filled_during
            ));
    tb_note($sformatf(
            "%0d L1 copies held at the starts, %0d bystander fills from memory after a flush",
            copies_removed,
            bystanders_refilled
            ));
    expect_true(overlapped == flushes, "a flush saw no request accepted while it ran");
    expect_true(filled_during != 0, "no fill from memory overlapped a flush");
    expect_true(copies_removed != 0, "no L1 held a line when a flush started");
    env.drain();
    env.read_back();
  endtask
endclass
