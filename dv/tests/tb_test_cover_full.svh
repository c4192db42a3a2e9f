// Every miss register of one locator holds an AXI read while the read data is held, and the misses
// beyond them wait. Each core but the last asks for lines whose static bank is its own yard bank,
// so that a fill lands in the same bank under either placement policy and no bank runs out of fill
// buffers. The last core, with nothing outstanding, reads a resident line meanwhile, because a
// core takes its responses in request order.
class tb_test_miss_registers_full extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned bankset;
    int unsigned per_core;
    int unsigned missing;
    int unsigned hitter;
    int unsigned waited;
    int unsigned done;
    longint unsigned hits_before;
    tb_addr_t hit_line;
    tb_addr_t lines[$];
    tb_op loads[$];
    tb_op hit;
    disable_migration();
    bankset  = 0;
    hitter   = cfg.num_cores - 1;
    missing  = cfg.num_cores - 1;
    per_core = (cfg.num_mshrs + missing) / missing;
    expect_true(per_core < FILL_BUFFERS, $sformatf(
                "%0d misses per core would exceed the fill buffers of a bank", per_core));

    // a resident line of the bankset for a hit while every register is busy
    hit_line = geometry.find_line(bankset, 1, hitter, 3000);
    make_resident(hit_line, hitter);

    // lines of the bankset in sets of their own
    for (int unsigned core = 0; core < missing; core++) begin
      for (int unsigned index = 0; index < per_core; index++) begin
        lines.push_back(geometry.find_line(bankset, 2 + core * per_core + index, core, 3100));
      end
    end
    expect_true(lines.size() > cfg.num_mshrs, $sformatf(
                "%0d misses cannot fill %0d miss registers and leave one waiting",
                lines.size(),
                cfg.num_mshrs
                ));

    hits_before = env.coverage.hits["full.miss_registers"];
    hold_reads(1'b1);
    foreach (lines[index]) loads.push_back(agent(index / per_core).load(lines[index]));
    waited = 0;
    while (env.coverage.bankset_reads[bankset] < cfg.num_mshrs && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    expect_true(env.coverage.bankset_reads[bankset] == cfg.num_mshrs, $sformatf(
                "bankset %0d has %0d AXI reads outstanding after %0d cycles, expected %0d",
                bankset,
                env.coverage.bankset_reads[bankset],
                waited,
                cfg.num_mshrs
                ));
    tb_note($sformatf(
            "bankset %0d holds %0d AXI reads %0d cycles after the first load",
            bankset,
            cfg.num_mshrs,
            waited
            ));

    // the misses beyond the registers wait, and a hit goes on
    hit = agent(hitter).load(hit_line);
    env.wait_cycles(300);
    expect_true(env.coverage.bankset_reads[bankset] == cfg.num_mshrs, $sformatf(
                "bankset %0d has %0d AXI reads outstanding with %0d miss registers",
                bankset,
                env.coverage.bankset_reads[bankset],
                cfg.num_mshrs
                ));
    done = 0;
    foreach (loads[index]) if (loads[index].done) done++;
    expect_true(done == 0, $sformatf("%0d loads completed while the read data was held", done));
    expect_true(hit.done, "a hit waited while every miss register was busy");
    expect_true(hit.last_request().served != SERVED_MEMORY, $sformatf(
                "the load of resident line %h was served from memory", hit_line));
    expect_at_end(env.coverage.hits["full.miss_registers"] != hits_before,
                  "cover point full.miss_registers not hit");

    // the waiting misses are served once the data returns
    hold_reads(1'b0);
    wait_ops(loads);
    env.wait_idle();
    foreach (loads[index]) begin
      expect_response(loads[index].last_request(), MESI_E, 1'b1, SERVED_MEMORY);
      expect_true(reads_of(lines[index]) == 1, $sformatf(
                  "line %h read %0d times from memory", lines[index], reads_of(lines[index])));
    end
    tb_note($sformatf(
            "%0d misses to bankset %0d served, most AXI reads outstanding %0d",
            loads.size(),
            bankset,
            env.coverage.most_bankset_reads
            ));
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
    env.read_back();
  endtask
endclass

// A request from I to a line that another L1 holds in S or E, for every core as requester. The
// served location is not checked, so that the test holds under either placement policy.
class tb_test_state_holders extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  function void expect_state(int unsigned core, tb_addr_t addr, cm_mesi_e state, string text);
    expect_true(agent(core).state(addr) == state, $sformatf(
                "%s: core %0d holds line %h in %s, expected %s",
                text,
                core,
                addr,
                tb_mesi_name(
                    agent(core).state(addr)
                ),
                tb_mesi_name(
                    state
                )
                ));
  endfunction

  function void expect_grant(tb_op op, cm_mesi_e grant, string text);
    tb_request request;
    request = op.last_request();
    expect_true(op.requests.size() == 1, $sformatf("%s sent %0d requests", text, op.requests.size()
                ));
    expect_true(request.grant == grant && request.has_data, $sformatf(
                "%s: grant %s data %b, expected %s with data",
                text,
                tb_mesi_name(
                    request.grant
                ),
                request.has_data,
                tb_mesi_name(
                    grant
                )
                ));
    expect_true(request.served != SERVED_MEMORY, $sformatf(
                "%s: resident line served from memory", text));
  endfunction

  task body();
    int unsigned cases;
    disable_migration();
    cases = 0;
    for (int unsigned core = 0; core < cfg.num_cores; core++) begin
      int unsigned first;
      int unsigned second;
      tb_addr_t addr;
      tb_op op;
      string text;
      first  = (core + 1) % cfg.num_cores;
      second = (core + 2) % cfg.num_cores;

      // ReadShared with another core in E
      addr   = fresh_line(core % (cfg.num_cores + 1));
      do_load(first, addr, op);
      expect_state(first, addr, MESI_E, "setup");
      text = $sformatf("ReadShared of core %0d with core %0d in E", core, first);
      do_load(core, addr, op);
      expect_grant(op, MESI_S, text);
      expect_state(first, addr, MESI_S, text);

      // ReadShared with two other cores in S
      addr = fresh_line((core + 3) % (cfg.num_cores + 1));
      do_load(first, addr, op);
      do_load(second, addr, op);
      expect_state(second, addr, MESI_S, "setup");
      text = $sformatf("ReadShared of core %0d with cores %0d and %0d in S", core, first, second);
      do_load(core, addr, op);
      expect_grant(op, MESI_S, text);
      expect_state(first, addr, MESI_S, text);
      expect_state(second, addr, MESI_S, text);

      // ReadUnique with another core in E
      addr = fresh_line((core + 5) % (cfg.num_cores + 1));
      do_load(first, addr, op);
      expect_state(first, addr, MESI_E, "setup");
      text = $sformatf("ReadUnique of core %0d with core %0d in E", core, first);
      do_store(core, addr, op, TB_PREFER_READ_UNIQUE);
      expect_grant(op, MESI_M, text);
      expect_state(first, addr, MESI_I, text);
      expect_state(core, addr, MESI_M, text);
      cases += 3;

      foreach (env.agents[holder]) env.agents[holder].evict_all();
      env.wait_idle();
    end
    tb_note($sformatf("%0d requests from I to lines held by other cores", cases));
    env.read_back();
  endtask
endclass
