// A WriteBack accepted after its line's snoop was delivered, still in flight when a parity
// eviction of the refilled line reaches its core. Memory must keep the newer store.
class tb_test_stale_writeback extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t addr;
    tb_op first;
    tb_op writeback;
    tb_op store;
    tb_op load;
    int unsigned hub;
    disable_migration();
    enable_done_interrupt();
    hub  = cfg.num_cores;
    addr = fresh_line(hub);
    do_store(0, addr, first, TB_PREFER_READ_UNIQUE);

    // writeback accepted while the flush snoop waits at core 0
    agent(0).hold_snoops = 1'b1;
    set_address(addr);
    start_operation(MAINT_CLEAN_INVALIDATE, MAINT_TARGET_ADDRESS);
    env.wait_cycles(200);
    agent(0).hold_responses = 1'b1;
    writeback = agent(0).evict(addr, TB_PREFER_WRITEBACK);
    env.wait_cycles(100);
    agent(0).hold_snoops = 1'b0;
    wait_operation();

    // refill with a tag fault, store, and a probe that finds it
    agent(0).hold_snoops = 1'b1;
    arm_injection(2, 0, hub, geometry.bankset(addr));
    store = agent(1).store(addr, TB_PREFER_READ_UNIQUE);
    env.wait_op(store, 5000);
    load = agent(2).load(addr);
    env.wait_cycles(400);
    agent(0).hold_snoops = 1'b0;
    env.wait_cycles(100);
    agent(0).hold_responses = 1'b0;

    env.wait_op(writeback, 5000);
    env.wait_op(load, 5000);
    env.wait_idle();
    env.drain();
    env.read_back();
  endtask
endclass
