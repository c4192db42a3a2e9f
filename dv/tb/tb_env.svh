class tb_env;
  tb_config cfg;
  tb_geometry geometry;
  tb_memory memory;
  tb_ref_model ref_model;
  tb_scoreboard scoreboard;
  tb_coverage coverage;
  tb_l1_agent agents[$];
  tb_axi_memory memories[$];
  tb_apb_driver apb;
  tb_port_monitor monitor;
  virtual tb_ctrl_if ctrl;
  bit in_reset;

  // placement policy written after every reset, from +placement= or from the test
  bit placement_static;
  bit placement_given;

  function new(tb_config cfg, virtual tb_apb_if apb_vif, virtual tb_ctrl_if ctrl);
    this.cfg = cfg;
    this.ctrl = ctrl;
    geometry = new(cfg.num_cores, cfg.num_banksets, cfg.bank_kb);
    memory = new;
    ref_model = new(cfg, geometry, memory);
    scoreboard = new(cfg, geometry);
    coverage = new;
    coverage.num_mshrs = cfg.num_mshrs;
    apb = new(apb_vif);
    monitor = new(cfg, apb_vif, ctrl);
    ctrl.rst_n = 1'b0;
    in_reset = 1'b1;
    placement_static = placement_arg();
    placement_given = $test$plusargs("placement=");
  endfunction

  static function bit placement_arg();
    string policy;
    if (!$value$plusargs("placement=%s", policy)) return 0;
    if (policy == "static") return 1;
    if (policy != "local") tb_fail($sformatf("+placement=%s is neither local nor static", policy));
    return 0;
  endfunction

  // ports are attached in order, cores first
  function void attach_core(virtual tb_core_if vif);
    tb_l1_agent agent;
    agent = new(agents.size(), cfg, geometry, ref_model, scoreboard, coverage, vif);
    agents.push_back(agent);
    monitor.core_vif.push_back(vif);
  endfunction

  function void attach_memory(virtual tb_axi_if vif);
    tb_axi_memory axi;
    axi = new(memories.size(), cfg, geometry, memory, ref_model, coverage, vif);
    memories.push_back(axi);
    monitor.axi_vif.push_back(vif);
  endfunction

  // Handshakes are sampled at the edge, before the flops update, and inputs change one unit after
  // it. The test threads act at the falling edge. Each further time step in a cycle would cost a
  // pass over the sampled values of every assertion.
  task run();
    forever begin
      @(posedge ctrl.clk_i);
      // Nothing is sampled before the first edge. A flop whose reset was already low at time zero
      // sees no reset edge, so it keeps its random initial value until that edge.
      if (tb_cycle != 0) begin
        monitor.sample();
        foreach (agents[core]) agents[core].sample();
        foreach (memories[port]) memories[port].sample();
      end
      #1;
      tb_cycle++;
      step();
    end
  endtask

  local function void step();
    if (tb_cycle > cfg.max_cycles) tb_fail($sformatf("watchdog: %0d cycles", cfg.max_cycles));
    if (tb_terminated()) tb_fail("terminated by a signal");
    if (in_reset || !ctrl.rst_n) return;
    foreach (memories[port]) memories[port].step();
    foreach (agents[core]) agents[core].step();
    ref_model.end_of_cycle();
    scoreboard.check_bounds();
  endfunction

  // test threads act at the falling edge, between the step and the sample
  task wait_cycles(int unsigned cycles);
    if (cycles == 0) return;
    repeat (cycles) @(posedge ctrl.clk_i);
    @(negedge ctrl.clk_i);
  endtask

  // the block, the L1s and the memory slave reset together
  task reset(int unsigned cycles = 5);
    wait_cycles(1);
    ctrl.rst_n = 1'b0;
    in_reset   = 1'b1;
    foreach (agents[core]) agents[core].reset();
    foreach (memories[port]) memories[port].reset();
    scoreboard.reset();
    ref_model.reset();
    coverage.reset();
    apb.idle_outputs();
    wait_cycles(cycles);
    ctrl.rst_n = 1'b1;
    in_reset   = 1'b0;
  endtask

  task wait_init(int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!ctrl.init_done) begin
      wait_cycles(1);
      waited++;
      if (waited > limit) tb_fail("init_done_o never rises");
    end
    geometry.set_placement(1'b0);
    if (placement_static) set_placement(1'b1);
  endtask

  task set_placement(bit static_policy);
    bit [APB_DATA_W-1:0] value;
    value = '0;
    value[cm_reg_pkg::PLACEMENT_STATIC] = static_policy;
    apb.write(cm_reg_pkg::REG_PLACEMENT, value);
    apb.read(cm_reg_pkg::REG_PLACEMENT, value);
    if (value[cm_reg_pkg::PLACEMENT_STATIC] != static_policy) begin
      tb_fail($sformatf("PLACEMENT reads %h after %0b was written", value, static_policy));
    end
    geometry.set_placement(static_policy);
    tb_note(static_policy ? "static placement written" : "local placement written");
  endtask

  task start(int unsigned reset_cycles = 5);
    reset(reset_cycles);
    wait_init();
  endtask

  function bit idle();
    foreach (agents[core]) if (!agents[core].idle()) return 0;
    foreach (memories[port]) if (!memories[port].idle()) return 0;
    return 1;
  endfunction

  task wait_idle(int unsigned limit = 200000);
    int unsigned waited = 0;
    while (!idle()) begin
      wait_cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("not idle after %0d cycles", limit));
    end
  endtask

  task wait_op(tb_op op, int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!op.done) begin
      wait_cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("operation on line %h not done", op.addr));
    end
  endtask

  function void random_traffic(bit enable);
    foreach (agents[core]) agents[core].random_enable = enable;
  endfunction

  // every L1 gives its lines back, so that the L2 and memory hold every value
  task drain();
    random_traffic(0);
    wait_idle();
    foreach (agents[core]) agents[core].evict_all();
    wait_idle();
  endtask

  // every touched line is read back through the cores and checked against the model
  task read_back();
    tb_addr_t lines[$];
    int unsigned core = 0;
    foreach (ref_model.touched[addr]) lines.push_back(addr);
    foreach (lines[index]) begin
      void'(agents[core].load(lines[index]));
      void'(agents[core].evict(lines[index]));
      core = (core + 1) % cfg.num_cores;
    end
    wait_idle();
    tb_note($sformatf("read back %0d lines", lines.size()));
  endtask

  function void report();
    longint unsigned accepted = 0;
    longint unsigned answered = 0;
    longint unsigned retries = 0;
    longint unsigned snoops = 0;
    longint unsigned lowered = 0;
    foreach (agents[core]) begin
      accepted += scoreboard.accepted_count[core];
      answered += scoreboard.answered_count[core];
      retries += agents[core].retries;
      snoops += agents[core].snoops;
      lowered += agents[core].lowered_grants;
    end
    tb_note(
        $sformatf(
        "requests %0d answered %0d worst latency %0d", accepted, answered, scoreboard.worst_latency
        ));
    tb_note($sformatf(
            "stores %0d data checks %0d snoops %0d lowered grants %0d retries %0d",
            ref_model.stores,
            ref_model.data_checks,
            snoops,
            lowered,
            retries
            ));
    foreach (memories[port]) begin
      tb_note($sformatf(
              "port %0d reads %0d writes %0d read errors %0d write errors %0d",
              port,
              memories[port].reads_done,
              memories[port].writes_done,
              memories[port].read_errors,
              memories[port].write_errors
              ));
    end
  endfunction

  task finish();
    string require;
    wait_cycles(2);
    report();
    if (!$value$plusargs("cover_require=%s", require)) require = "";
    tb_active_coverage = null;
    coverage.report(require);
    tb_end_test();
  endtask
endclass
