// resets at random cycles under random traffic; the L1s and memory reset with the block
class tb_test_reset_traffic extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  virtual function void configure();
    cfg.backpressure();
  endfunction

  task body();
    tb_addr_t shared[$];
    tb_rng rng;
    rng = new(cfg.seed, 64'h500);
    fill_pool(shared, 34'h0_0200_0000 + tb_addr_t'(rng.range(0, 1 << 16)), 24);
    foreach (env.agents[core]) begin
      env.agents[core].pool = shared;
      fill_pool(env.agents[core].pool, 34'h1_8000_0000 + (tb_addr_t'(core) << 20), 24);
    end
    for (int round = 0; round < 3; round++) begin
      int unsigned outstanding;
      env.random_traffic(1);
      env.wait_cycles(rng.range(800, 3000));
      outstanding = env.scoreboard.total_pending();
      tb_note($sformatf("reset with %0d requests outstanding", outstanding));
      if (outstanding != 0) env.coverage.hit("reset.traffic");
      env.reset(rng.range(1, 8));
      env.wait_init();
    end
    env.random_traffic(1);
    env.wait_cycles(2000);
    env.drain();
    env.read_back();
  endtask
endclass

// a request and an APB transfer presented in the first cycle after reset ends
class tb_test_reset_first_cycle extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  task body();
    tb_op op;
    tb_addr_t addr;
    bit [APB_DATA_W-1:0] data;
    longint unsigned released;
    addr = 34'h0_0030_0040;
    do_store(0, addr, op);
    do_evict(0, addr, op);
    env.wait_cycles(200);

    @(posedge env.ctrl.clk_i);
    #3;
    env.ctrl.rst_n = 1'b0;
    env.in_reset   = 1'b1;
    foreach (env.agents[core]) env.agents[core].reset();
    foreach (env.memories[port]) env.memories[port].reset();
    env.scoreboard.reset();
    env.ref_model.reset();
    env.apb.idle_outputs();
    env.wait_cycles(4);
    op = agent(0).load(addr);
    env.ctrl.rst_n = 1'b1;
    env.in_reset = 1'b0;
    released = tb_cycle;
    env.apb.read(REG_ID, data);
    tb_note($sformatf(
            "APB transfer done %0d cycles and init_done_o %0d cycles after reset ends",
            tb_cycle - released,
            env.monitor.init_cycle - released
            ));
    expect_true(data == ID_VALUE, $sformatf("identification reads %h", data));
    env.wait_op(op);
    expect_true(op.last_request().accept_cycle >= env.monitor.init_cycle,
                "request accepted before init_done_o");
    env.drain();
    env.read_back();
  endtask
endclass
