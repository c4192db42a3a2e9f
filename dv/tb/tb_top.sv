module tb_top;
  import cm_pkg::*;

  parameter int unsigned NUM_CORES = 8;
  parameter int unsigned NUM_BANKSETS = 4;
  parameter int unsigned BANK_KB = 256;
  parameter int unsigned NUM_MSHRS = 16;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_ctrl_if ctrl (.clk_i(clk));
  tb_core_if core_if[NUM_CORES] (.clk_i(clk));
  tb_axi_if axi_if[MEM_PORTS] (.clk_i(clk));
  tb_apb_if apb_if (.clk_i(clk));

  // core ports
  logic             core_req_valid    [NUM_CORES];
  logic             core_req_ready    [NUM_CORES];
  cm_core_req_t     core_req          [NUM_CORES];
  logic             core_snp_valid    [NUM_CORES];
  logic             core_snp_ready    [NUM_CORES];
  cm_core_snp_t     core_snp          [NUM_CORES];
  logic             core_snp_rsp_valid[NUM_CORES];
  logic             core_snp_rsp_ready[NUM_CORES];
  cm_core_snp_rsp_t core_snp_rsp      [NUM_CORES];
  logic             core_rsp_valid    [NUM_CORES];
  logic             core_rsp_ready    [NUM_CORES];
  cm_core_rsp_t     core_rsp          [NUM_CORES];
  logic             core_wdata_valid  [NUM_CORES];
  logic             core_wdata_ready  [NUM_CORES];
  cm_core_wdata_t   core_wdata        [NUM_CORES];

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign core_req_valid[core] = core_if[core].req_valid;
    assign core_if[core].req_ready = core_req_ready[core];
    assign core_req[core] = core_if[core].req;
    assign core_if[core].snp_valid = core_snp_valid[core];
    assign core_snp_ready[core] = core_if[core].snp_ready;
    assign core_if[core].snp = core_snp[core];
    assign core_snp_rsp_valid[core] = core_if[core].snp_rsp_valid;
    assign core_if[core].snp_rsp_ready = core_snp_rsp_ready[core];
    assign core_snp_rsp[core] = core_if[core].snp_rsp;
    assign core_if[core].rsp_valid = core_rsp_valid[core];
    assign core_rsp_ready[core] = core_if[core].rsp_ready;
    assign core_if[core].rsp = core_rsp[core];
    assign core_wdata_valid[core] = core_if[core].wdata_valid;
    assign core_if[core].wdata_ready = core_wdata_ready[core];
    assign core_wdata[core] = core_if[core].wdata;
  end

  // memory ports
  logic                    m_axi_awvalid[MEM_PORTS];
  logic                    m_axi_awready[MEM_PORTS];
  logic [    AXI_ID_W-1:0] m_axi_awid   [MEM_PORTS];
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr [MEM_PORTS];
  logic [             7:0] m_axi_awlen  [MEM_PORTS];
  logic [             2:0] m_axi_awsize [MEM_PORTS];
  logic [             1:0] m_axi_awburst[MEM_PORTS];
  logic                    m_axi_awuser [MEM_PORTS];
  logic                    m_axi_wvalid [MEM_PORTS];
  logic                    m_axi_wready [MEM_PORTS];
  logic [  AXI_DATA_W-1:0] m_axi_wdata  [MEM_PORTS];
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb  [MEM_PORTS];
  logic                    m_axi_wlast  [MEM_PORTS];
  logic                    m_axi_wuser  [MEM_PORTS];
  logic                    m_axi_bvalid [MEM_PORTS];
  logic                    m_axi_bready [MEM_PORTS];
  logic [    AXI_ID_W-1:0] m_axi_bid    [MEM_PORTS];
  logic [             1:0] m_axi_bresp  [MEM_PORTS];
  logic                    m_axi_arvalid[MEM_PORTS];
  logic                    m_axi_arready[MEM_PORTS];
  logic [    AXI_ID_W-1:0] m_axi_arid   [MEM_PORTS];
  logic [  AXI_ADDR_W-1:0] m_axi_araddr [MEM_PORTS];
  logic [             7:0] m_axi_arlen  [MEM_PORTS];
  logic [             2:0] m_axi_arsize [MEM_PORTS];
  logic [             1:0] m_axi_arburst[MEM_PORTS];
  logic                    m_axi_rvalid [MEM_PORTS];
  logic                    m_axi_rready [MEM_PORTS];
  logic [    AXI_ID_W-1:0] m_axi_rid    [MEM_PORTS];
  logic [  AXI_DATA_W-1:0] m_axi_rdata  [MEM_PORTS];
  logic [             1:0] m_axi_rresp  [MEM_PORTS];
  logic                    m_axi_rlast  [MEM_PORTS];
  logic                    m_axi_ruser  [MEM_PORTS];

  for (genvar port = 0; port < MEM_PORTS; port++) begin : g_port
    assign axi_if[port].awvalid = m_axi_awvalid[port];
    assign m_axi_awready[port] = axi_if[port].awready;
    assign axi_if[port].awid = m_axi_awid[port];
    assign axi_if[port].awaddr = m_axi_awaddr[port];
    assign axi_if[port].awlen = m_axi_awlen[port];
    assign axi_if[port].awsize = m_axi_awsize[port];
    assign axi_if[port].awburst = m_axi_awburst[port];
    assign axi_if[port].awuser = m_axi_awuser[port];
    assign axi_if[port].wvalid = m_axi_wvalid[port];
    assign m_axi_wready[port] = axi_if[port].wready;
    assign axi_if[port].wdata = m_axi_wdata[port];
    assign axi_if[port].wstrb = m_axi_wstrb[port];
    assign axi_if[port].wlast = m_axi_wlast[port];
    assign axi_if[port].wuser = m_axi_wuser[port];
    assign m_axi_bvalid[port] = axi_if[port].bvalid;
    assign axi_if[port].bready = m_axi_bready[port];
    assign m_axi_bid[port] = axi_if[port].bid;
    assign m_axi_bresp[port] = axi_if[port].bresp;
    assign axi_if[port].arvalid = m_axi_arvalid[port];
    assign m_axi_arready[port] = axi_if[port].arready;
    assign axi_if[port].arid = m_axi_arid[port];
    assign axi_if[port].araddr = m_axi_araddr[port];
    assign axi_if[port].arlen = m_axi_arlen[port];
    assign axi_if[port].arsize = m_axi_arsize[port];
    assign axi_if[port].arburst = m_axi_arburst[port];
    assign m_axi_rvalid[port] = axi_if[port].rvalid;
    assign axi_if[port].rready = m_axi_rready[port];
    assign m_axi_rid[port] = axi_if[port].rid;
    assign m_axi_rdata[port] = axi_if[port].rdata;
    assign m_axi_rresp[port] = axi_if[port].rresp;
    assign m_axi_rlast[port] = axi_if[port].rlast;
    assign m_axi_ruser[port] = axi_if[port].ruser;
  end

  cm_l2_top #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (ctrl.rst_n),
      .core_req_valid_i    (core_req_valid),
      .core_req_ready_o    (core_req_ready),
      .core_req_i          (core_req),
      .core_snp_valid_o    (core_snp_valid),
      .core_snp_ready_i    (core_snp_ready),
      .core_snp_o          (core_snp),
      .core_snp_rsp_valid_i(core_snp_rsp_valid),
      .core_snp_rsp_ready_o(core_snp_rsp_ready),
      .core_snp_rsp_i      (core_snp_rsp),
      .core_rsp_valid_o    (core_rsp_valid),
      .core_rsp_ready_i    (core_rsp_ready),
      .core_rsp_o          (core_rsp),
      .core_wdata_valid_i  (core_wdata_valid),
      .core_wdata_ready_o  (core_wdata_ready),
      .core_wdata_i        (core_wdata),
      .m_axi_awvalid_o     (m_axi_awvalid),
      .m_axi_awready_i     (m_axi_awready),
      .m_axi_awid_o        (m_axi_awid),
      .m_axi_awaddr_o      (m_axi_awaddr),
      .m_axi_awlen_o       (m_axi_awlen),
      .m_axi_awsize_o      (m_axi_awsize),
      .m_axi_awburst_o     (m_axi_awburst),
      .m_axi_awuser_o      (m_axi_awuser),
      .m_axi_wvalid_o      (m_axi_wvalid),
      .m_axi_wready_i      (m_axi_wready),
      .m_axi_wdata_o       (m_axi_wdata),
      .m_axi_wstrb_o       (m_axi_wstrb),
      .m_axi_wlast_o       (m_axi_wlast),
      .m_axi_wuser_o       (m_axi_wuser),
      .m_axi_bvalid_i      (m_axi_bvalid),
      .m_axi_bready_o      (m_axi_bready),
      .m_axi_bid_i         (m_axi_bid),
      .m_axi_bresp_i       (m_axi_bresp),
      .m_axi_arvalid_o     (m_axi_arvalid),
      .m_axi_arready_i     (m_axi_arready),
      .m_axi_arid_o        (m_axi_arid),
      .m_axi_araddr_o      (m_axi_araddr),
      .m_axi_arlen_o       (m_axi_arlen),
      .m_axi_arsize_o      (m_axi_arsize),
      .m_axi_arburst_o     (m_axi_arburst),
      .m_axi_rvalid_i      (m_axi_rvalid),
      .m_axi_rready_o      (m_axi_rready),
      .m_axi_rid_i         (m_axi_rid),
      .m_axi_rdata_i       (m_axi_rdata),
      .m_axi_rresp_i       (m_axi_rresp),
      .m_axi_rlast_i       (m_axi_rlast),
      .m_axi_ruser_i       (m_axi_ruser),
      .paddr_i             (apb_if.paddr),
      .psel_i              (apb_if.psel),
      .penable_i           (apb_if.penable),
      .pwrite_i            (apb_if.pwrite),
      .pwdata_i            (apb_if.pwdata),
      .pstrb_i             (apb_if.pstrb),
      .pprot_i             (apb_if.pprot),
      .prdata_o            (apb_if.prdata),
      .pready_o            (apb_if.pready),
      .pslverr_o           (apb_if.pslverr),
      .irq_o               (ctrl.irq),
      .init_done_o         (ctrl.init_done)
  );

  tb_lifetime_probe #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .NUM_MSHRS   (NUM_MSHRS)
  ) lifetime_probe (
      .clk_i(clk)
  );

  tb_lifetime_steps #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) lifetime_steps (
      .clk_i(clk)
  );

  tb_link_load #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) link_load (
      .clk_i(clk)
  );

  tb_copy_probe #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) copy_probe (
      .clk_i (clk),
      .rst_ni(ctrl.rst_n)
  );

  tb_locator_trace #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) locator_trace (
      .clk_i (clk),
      .rst_ni(ctrl.rst_n)
  );

  virtual tb_core_if core_vif[NUM_CORES];
  virtual tb_axi_if  axi_vif [MEM_PORTS];

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_vif
    initial core_vif[core] = core_if[core];
  end

  for (genvar port = 0; port < MEM_PORTS; port++) begin : g_axi_vif
    initial axi_vif[port] = axi_if[port];
  end

  // Migration events are read from the ports of each locator's migration unit, because the block
  // reports them on no port or register and tests need the cycle of each start and commit.
  int unsigned starts_seen [NUM_BANKSETS];
  int unsigned commits_seen[NUM_BANKSETS];
  int unsigned moves_seen  [NUM_BANKSETS];
  int unsigned cancels_seen[NUM_BANKSETS];
  int unsigned source_nacks_seen[NUM_BANKSETS];
  int unsigned destination_nacks_seen[NUM_BANKSETS];
  int unsigned fill_victim_cancels_seen[NUM_BANKSETS];
  int unsigned lock_victim_cancels_seen[NUM_BANKSETS];
  int unsigned commands_behind_seen[NUM_BANKSETS];

  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_migration_probe
    logic source_nack;
    logic destination_nack;
    logic victim_cancel;
    logic lock_victim;

    // Nacks by the answering bank, and victim reports that cancel a slot not yet cancelled
    assign source_nack = dut.g_bankset[bankset].g_present.u_migration.rx_nack &&
        dut.g_bankset[bankset].g_present.u_migration.rx_line == cm_migration_pkg::LINE_MOVING;
    assign destination_nack = dut.g_bankset[bankset].g_present.u_migration.rx_nack &&
        dut.g_bankset[bankset].g_present.u_migration.rx_line == cm_migration_pkg::LINE_VICTIM;
    assign victim_cancel = dut.g_bankset[bankset].g_present.u_locator.u_migration.victim_i &&
        (dut.g_bankset[bankset].g_present.u_locator.u_migration.victim_cancel &
         ~dut.g_bankset[bankset].g_present.u_locator.u_migration.cancelled_q) != '0;
    assign lock_victim = dut.g_bankset[bankset].g_present.u_locator.u_migration.victim_own_o;

    // an OP_MAINT_WAY that leaves the lookup for a way whose slot still waits for OP_CMD_DONE
    logic command_behind;
    logic [MAX_SET_W-1:0] command_set;
    logic [MAX_SET_W-1:0] slot_set;
    always_comb begin
      command_behind = 1'b0;
      command_set = addr_set(dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.addr,
                             NUM_BANKSETS, BANK_KB);
      for (int slot = 0; slot < int'(MIGRATION_SLOTS); slot++) begin
        slot_set = addr_set(
          dut.g_bankset[bankset].g_present.u_locator.u_migration.moving_q[slot],
          NUM_BANKSETS,
          BANK_KB
        );
        if (dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_valid_o &&
            dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_ready_i &&
            dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.op == OP_MAINT_WAY &&
            command_set == slot_set) begin
          if (dut.g_bankset[bankset].g_present.u_locator.u_migration.source_wait_q[slot] &&
              dut.g_bankset[bankset].g_present.u_locator.u_migration.source_q[slot] ==
              dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.bank &&
              dut.g_bankset[bankset].g_present.u_locator.u_migration.source_way_q[slot] ==
              dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.way) begin
            command_behind = 1'b1;
          end
          if (dut.g_bankset[bankset].g_present.u_locator.u_migration.destination_wait_q[slot] &&
              dut.g_bankset[bankset].g_present.u_locator.u_migration.destination_q[slot] ==
              dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.bank &&
              dut.g_bankset[bankset].g_present.u_locator.u_migration.destination_way_q[slot] ==
              dut.g_bankset[bankset].g_present.u_locator.u_lookup.cmd_hdr_o.way) begin
            command_behind = 1'b1;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!ctrl.rst_n) begin
        starts_seen[bankset]  <= 0;
        commits_seen[bankset] <= 0;
        moves_seen[bankset]   <= 0;
        cancels_seen[bankset] <= 0;
        source_nacks_seen[bankset] <= 0;
        destination_nacks_seen[bankset] <= 0;
        fill_victim_cancels_seen[bankset] <= 0;
        lock_victim_cancels_seen[bankset] <= 0;
        commands_behind_seen[bankset] <= 0;
      end else begin
        if (command_behind) commands_behind_seen[bankset] <= commands_behind_seen[bankset] + 1;
        if (dut.g_bankset[bankset].g_present.u_locator.u_migration.decide_valid_i &&
            dut.g_bankset[bankset].g_present.u_locator.u_migration.decide_taken_i) begin
          starts_seen[bankset] <= starts_seen[bankset] + 1;
        end
        if (dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_o) begin
          commits_seen[bankset] <= commits_seen[bankset] + 1;
          if (!dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_valid_o) begin
            moves_seen[bankset] <= moves_seen[bankset] + 1;
          end
        end
        cancels_seen[bankset] <= cancels_seen[bankset] + $countones(
            dut.g_bankset[bankset].g_present.u_locator.u_migration.cancel_o
        );
        if (source_nack) source_nacks_seen[bankset] <= source_nacks_seen[bankset] + 1;
        if (destination_nack) begin
          destination_nacks_seen[bankset] <= destination_nacks_seen[bankset] + 1;
        end
        if (victim_cancel && lock_victim) begin
          lock_victim_cancels_seen[bankset] <= lock_victim_cancels_seen[bankset] + 1;
        end
        if (victim_cancel && !lock_victim) begin
          fill_victim_cancels_seen[bankset] <= fill_victim_cancels_seen[bankset] + 1;
        end
      end
    end
  end

  // The first hub answer to a near probe is taken from the adapter's reorder buffer, because a
  // hub answer that misses never reaches the core port. The snoop unit's cycles of cover
  // snoop_meets_answer are counted from the condition of that cover.
  for (genvar core = 0; core < MAX_CORES; core++) begin : g_hub_answer_probe
    if (core < NUM_CORES) begin : g_present
      always @(posedge clk) begin
        if (!ctrl.rst_n) begin
          ctrl.hub_answers[core] <= 0;
          ctrl.snoop_meets[core] <= 0;
        end else begin
          if (dut.g_core[core].g_present.u_core_port.u_rob.hub_return_o) begin
            ctrl.hub_answers[core] <= ctrl.hub_answers[core] + 1;
          end
          if (dut.g_core[core].g_present.u_core_port.u_snoop.answer_meets) begin
            ctrl.snoop_meets[core] <= ctrl.snoop_meets[core] + 1;
          end
        end
      end
    end else begin : g_absent
      initial begin
        ctrl.hub_answers[core] = 0;
        ctrl.snoop_meets[core] = 0;
      end
    end
  end

  // arrivals at the core port of the watched line's answer and ordered invalidation
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_watch_probe
    always @(posedge clk) begin
      cm_flit_t flit;
      for (int intake = 0; intake < int'(CORE_INTAKES); intake++) begin
        flit = dut.g_core[core].g_present.u_core_port.ep_rx_flit_i[intake];
        if (ctrl.rst_n && dut.g_core[core].g_present.u_core_port.ep_rx_valid_i[intake] &&
            dut.g_core[core].g_present.u_core_port.ep_rx_ready_o[intake][flit.hdr.cls] &&
            flit.hdr.addr == ctrl.watch_line) begin
          if ((flit.hdr.op == OP_RSP_DATA || flit.hdr.op == OP_RSP_ACK) &&
              ctrl.watch_answer[core] == 0) begin
            ctrl.watch_answer[core] <= tb_pkg::tb_cycle;
            ctrl.watch_answer_source[core] <= flit.hdr.src;
          end
          if (flit.hdr.op == OP_INV_ORDERED && ctrl.watch_ordered[core] == 0) begin
            ctrl.watch_ordered[core] <= tb_pkg::tb_cycle;
          end
        end
      end
    end
  end

  always_comb begin
    ctrl.migration_starts  = 0;
    ctrl.migration_commits = 0;
    ctrl.migration_moves   = 0;
    ctrl.migration_cancels = 0;
    ctrl.migration_source_nacks = 0;
    ctrl.migration_destination_nacks = 0;
    ctrl.migration_fill_victim_cancels = 0;
    ctrl.migration_lock_victim_cancels = 0;
    ctrl.migration_commands_behind = 0;
    for (int bankset = 0; bankset < int'(NUM_BANKSETS); bankset++) begin
      ctrl.migration_starts += starts_seen[bankset];
      ctrl.migration_commits += commits_seen[bankset];
      ctrl.migration_moves += moves_seen[bankset];
      ctrl.migration_cancels += cancels_seen[bankset];
      ctrl.migration_source_nacks += source_nacks_seen[bankset];
      ctrl.migration_destination_nacks += destination_nacks_seen[bankset];
      ctrl.migration_fill_victim_cancels += fill_victim_cancels_seen[bankset];
      ctrl.migration_lock_victim_cancels += lock_victim_cancels_seen[bankset];
      ctrl.migration_commands_behind += commands_behind_seen[bankset];
    end
  end

  longint unsigned seed;

  // A failed check or assertion ends the run through an exit that skips final blocks, so the
  // cycle and seed of a failing run are printed from an exit callback instead.
  import "DPI-C" context function void tb_report_at_exit();
  export "DPI-C" function tb_report_stop;

  function automatic void tb_report_stop();
    $display("stopped at cycle %0d, seed %0d", tb_pkg::tb_cycle, seed);
  endfunction

  initial begin
    tb_pkg::tb_config cfg;
    tb_pkg::tb_env env;
    string test_name;

    tb_report_at_exit();
    // a falling edge before the first clock edge resets every flop asynchronously
    ctrl.rst_n = 1'b1;
    #1;
    ctrl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d cores %0d banksets %0d bank %0d KiB mshrs %0d", test_name, seed,
             NUM_CORES, NUM_BANKSETS, BANK_KB, NUM_MSHRS);
    cfg = new(NUM_CORES, NUM_BANKSETS, BANK_KB, NUM_MSHRS, seed);
    env = new(cfg, apb_if, ctrl);
    foreach (core_vif[core]) env.attach_core(core_vif[core]);
    foreach (axi_vif[port]) env.attach_memory(axi_vif[port]);
    fork
      env.run();
    join_none
    tb_tests_pkg::run_test(test_name, env);
  end

  // read by scripts/sim.sh for the cycles per second of the run
  final $display("simulated %0d cycles", tb_pkg::tb_cycle);

endmodule
