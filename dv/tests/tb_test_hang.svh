// two sharers ask for M with ReadUnique in the same cycle, so that each one's request meets the
// Invalidate of the other while it is still unanswered
class tb_test_sharer_read_unique extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned banks [3];
    tb_prefer_e  prefer[2];
    disable_migration();
    banks[0] = 0;
    banks[1] = cfg.num_cores;
    banks[2] = cfg.num_cores - 1;
    for (int round = 0; round < 6; round++) begin
      tb_addr_t addr;
      tb_op ops[2];
      int unsigned pair[2];
      pair[0] = round % cfg.num_cores;
      pair[1] = (round + 1) % cfg.num_cores;
      addr = fresh_line(banks[round%3]);
      do_load(pair[0], addr, ops[0]);
      do_load(pair[1], addr, ops[1]);
      expect_true(agent(pair[0]).state(addr) == MESI_S && agent(pair[1]).state(addr) == MESI_S,
                  "setup does not leave both cores in S");
      // the later rounds pair a ReadUnique with an Upgrade
      prefer[0] = TB_PREFER_READ_UNIQUE;
      prefer[1] = (round < 3) ? TB_PREFER_READ_UNIQUE : TB_PREFER_UPGRADE;
      ops[0] = agent(pair[0]).store(addr, prefer[0]);
      ops[1] = agent(pair[1]).store(addr, prefer[1]);
      env.wait_op(ops[0], 5000);
      env.wait_op(ops[1], 5000);
      env.wait_idle();
      foreach (ops[index]) begin
        tb_request last;
        last = ops[index].last_request();
        expect_true(last.grant == MESI_M, $sformatf(
                    "core %0d store to line %h completed below M", pair[index], addr));
      end
      expect_true(agent(pair[0]).state(addr) == MESI_I || agent(pair[1]).state(addr) == MESI_I,
                  "both cores still hold the line after two stores");
      tb_note($sformatf(
              "line %h: ReadUnique of core %0d and %s of core %0d both granted M",
              addr,
              pair[0],
              (prefer[1] == TB_PREFER_UPGRADE) ? "Upgrade" : "ReadUnique",
              pair[1]
              ));
    end
    env.drain();
    env.read_back();
  endtask
endclass

// a tag parity error on a line just filled into the hub, found by near probes of the other cores
// at every delay after the fill, so that some reports reach the locator before the fill's miss
// register is freed
class tb_test_parity_fill extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned bankset;
    int unsigned errors;
    disable_migration();
    bankset = 1 % cfg.num_banksets;
    errors  = 0;
    for (int unsigned delay = 0; delay < 48; delay += 2) begin
      tb_addr_t addr;
      tb_op first;
      tb_op others[$];
      addr = geometry.find_line(bankset, 40 + delay, cfg.num_cores, 200 + delay);
      arm_injection(2, 0, cfg.num_cores, bankset);
      first = agent(0).load(addr);
      env.wait_cycles(delay);
      for (int unsigned core = 1; core < cfg.num_cores; core++) begin
        others.push_back(agent(core).load(addr));
      end
      env.wait_op(first, 5000);
      foreach (others[index]) env.wait_op(others[index], 5000);
      env.wait_idle();
      begin
        bit valid;
        int unsigned count;
        tb_addr_t logged;
        read_error(ERROR_TAG_PARITY, valid, count, logged);
        expect_true(
            valid && count != 0, $sformatf(
            "tag parity on line %h filled %0d cycles before the probes not logged", addr, delay));
        errors += count;
      end
      clear_error(ERROR_TAG_PARITY);
      reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
      for (int unsigned core = 0; core < cfg.num_cores; core++) begin
        tb_op op;
        do_evict(core, addr, op);
      end
    end
    tb_note($sformatf("%0d tag parity errors logged over 24 fills", errors));
    env.drain();
    env.read_back();
  endtask
endclass

// A granted request waits in the reorder buffer behind an older miss while another core's read
// or store snoops its line. The adapter lowers the buffered grant and sends the snoop ahead, but
// the core holds its snoop ready low until the older miss has completed, so the snoop is still
// at the core port when the lowered response could leave. The core must see the snoop first.
class tb_test_snoop_wait extends tb_test;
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
    for (int round = 0; round < 8; round++) begin
      tb_addr_t addr;
      tb_addr_t older_addr;
      tb_op older;
      tb_op first;
      tb_op snooper;
      bit unique_first;
      bit downgrade;
      cm_mesi_e lowered;
      string snoop_name;
      unique_first = round % 2 == 0;
      downgrade = round % 4 < 2;
      addr = fresh_line((round % 3 == 0) ? cfg.num_cores : 3 % cfg.num_cores);
      older_addr = fresh_line(round % cfg.num_cores);
      make_resident(addr, 2);

      older = agent(0).load(older_addr);
      env.wait_cycles(2);
      if (unique_first) first = agent(0).store(addr, TB_PREFER_READ_UNIQUE);
      else first = agent(0).load(addr);
      env.wait_cycles(40);
      expect_true(!older.done, "the older miss completed before the snoop was sent");

      // the snoop waits at the core port until the older response could have left
      env.agents[0].hold_snoops = 1'b1;
      if (downgrade) snooper = agent(1).load(addr);
      else snooper = agent(1).store(addr, TB_PREFER_READ_UNIQUE);
      env.wait_op(older);
      env.wait_cycles(30);
      env.agents[0].hold_snoops = 1'b0;
      env.wait_op(first);
      env.wait_op(snooper);
      env.wait_idle();

      lowered = downgrade ? MESI_S : MESI_I;
      snoop_name = downgrade ? "Downgrade" : "Invalidate";
      expect_true(first.requests[0].snoops_seen != 0, $sformatf(
                  "round %0d: core 0 took its %s response before the %s that lowered it",
                  round,
                  unique_first ? "ReadUnique" : "ReadShared",
                  snoop_name
                  ));
      expect_true(first.requests[0].grant == lowered, $sformatf(
                  "round %0d: buffered grant %s, expected %s",
                  round,
                  tb_mesi_name(
                      first.requests[0].grant
                  ),
                  tb_mesi_name(
                      lowered
                  )
                  ));
      if (unique_first) begin
        expect_true(first.last_request().grant == MESI_M, $sformatf(
                    "round %0d: the retried ReadUnique completed in %s",
                    round,
                    tb_mesi_name(
                        first.last_request().grant
                    )
                    ));
      end
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.wait_idle();
    end
    env.read_back();
  endtask
endclass
