// reset, initialization and handshake rules of every port
class tb_port_monitor;
  tb_config cfg;
  virtual tb_core_if core_vif[$];
  virtual tb_axi_if axi_vif[$];
  virtual tb_apb_if apb_vif;
  virtual tb_ctrl_if ctrl;

  bit init_seen;
  longint unsigned init_cycle;
  longint unsigned reset_release_cycle;
  bit in_reset;

  // valid outputs that waited for ready at the last edge, with their payloads
  bit snp_wait[MAX_CORES];
  cm_core_snp_t snp_held[MAX_CORES];
  bit rsp_wait[MAX_CORES];
  cm_core_rsp_t rsp_held[MAX_CORES];
  bit aw_wait[MEM_PORTS];
  bit [AXI_ID_W+AXI_ADDR_W+1-1:0] aw_held[MEM_PORTS];
  bit w_wait[MEM_PORTS];
  bit [AXI_DATA_W+2-1:0] w_held[MEM_PORTS];
  bit ar_wait[MEM_PORTS];
  bit [AXI_ID_W+AXI_ADDR_W-1:0] ar_held[MEM_PORTS];

  function new(tb_config cfg, virtual tb_apb_if apb_vif, virtual tb_ctrl_if ctrl);
    this.cfg = cfg;
    this.apb_vif = apb_vif;
    this.ctrl = ctrl;
  endfunction

  local function void clear_waits();
    for (int core = 0; core < MAX_CORES; core++) begin
      snp_wait[core] = 1'b0;
      rsp_wait[core] = 1'b0;
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      aw_wait[port] = 1'b0;
      w_wait[port]  = 1'b0;
      ar_wait[port] = 1'b0;
    end
  endfunction

  local function void check_low(bit value, string name);
    string when;
    when = "before init_done_o";
    if (in_reset) when = "during reset";
    if (value) tb_fail($sformatf("%s is high %s", name, when));
  endfunction

  function void sample ();
    if (!ctrl.rst_n) begin
      in_reset  = 1'b1;
      init_seen = 1'b0;
      clear_waits();
      if (ctrl.init_done) tb_fail("init_done_o is high during reset");
      for (int core = 0; core < cfg.num_cores; core++) begin
        check_low(core_vif[core].req_ready, $sformatf("core_req_ready_o[%0d]", core));
        check_low(core_vif[core].snp_rsp_ready, $sformatf("core_snp_rsp_ready_o[%0d]", core));
        check_low(core_vif[core].wdata_ready, $sformatf("core_wdata_ready_o[%0d]", core));
        check_low(core_vif[core].snp_valid, $sformatf("core_snp_valid_o[%0d]", core));
        check_low(core_vif[core].rsp_valid, $sformatf("core_rsp_valid_o[%0d]", core));
      end
      for (int port = 0; port < MEM_PORTS; port++) begin
        check_low(axi_vif[port].awvalid, $sformatf("m_axi_awvalid_o[%0d]", port));
        check_low(axi_vif[port].wvalid, $sformatf("m_axi_wvalid_o[%0d]", port));
        check_low(axi_vif[port].arvalid, $sformatf("m_axi_arvalid_o[%0d]", port));
        check_low(axi_vif[port].bready, $sformatf("m_axi_bready_o[%0d]", port));
        check_low(axi_vif[port].rready, $sformatf("m_axi_rready_o[%0d]", port));
      end
      check_low(apb_vif.pready, "pready_o");
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      reset_release_cycle = tb_cycle;
    end

    if (!ctrl.init_done) begin
      if (init_seen) tb_fail("init_done_o falls without a reset");
      for (int core = 0; core < cfg.num_cores; core++) begin
        check_low(core_vif[core].req_ready, $sformatf("core_req_ready_o[%0d]", core));
        check_low(core_vif[core].snp_valid, $sformatf("core_snp_valid_o[%0d]", core));
        check_low(core_vif[core].rsp_valid, $sformatf("core_rsp_valid_o[%0d]", core));
      end
      for (int port = 0; port < MEM_PORTS; port++) begin
        check_low(axi_vif[port].awvalid, $sformatf("m_axi_awvalid_o[%0d]", port));
        check_low(axi_vif[port].wvalid, $sformatf("m_axi_wvalid_o[%0d]", port));
        check_low(axi_vif[port].arvalid, $sformatf("m_axi_arvalid_o[%0d]", port));
      end
      check_low(apb_vif.pready, "pready_o");
      return;
    end
    if (!init_seen) begin
      init_seen  = 1'b1;
      init_cycle = tb_cycle;
    end

    for (int core = 0; core < cfg.num_cores; core++) begin
      if (!core_vif[core].wdata_ready) begin
        tb_fail($sformatf("core_wdata_ready_o[%0d] is low while init_done_o is high", core));
      end
      if (snp_wait[core] && (!core_vif[core].snp_valid || core_vif[core].snp != snp_held[core])) begin
        tb_fail($sformatf("core %0d snoop changes before it is accepted", core));
      end
      if (rsp_wait[core] && (!core_vif[core].rsp_valid || core_vif[core].rsp != rsp_held[core])) begin
        tb_fail($sformatf("core %0d response beat changes before it is accepted", core));
      end
      snp_wait[core] = core_vif[core].snp_valid && !core_vif[core].snp_ready;
      snp_held[core] = core_vif[core].snp;
      rsp_wait[core] = core_vif[core].rsp_valid && !core_vif[core].rsp_ready;
      rsp_held[core] = core_vif[core].rsp;
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      bit [AXI_ID_W+AXI_ADDR_W+1-1:0] aw;
      bit [AXI_DATA_W+2-1:0] w;
      bit [AXI_ID_W+AXI_ADDR_W-1:0] ar;
      aw = {axi_vif[port].awid, axi_vif[port].awaddr, axi_vif[port].awuser};
      w  = {axi_vif[port].wdata, axi_vif[port].wlast, axi_vif[port].wuser};
      ar = {axi_vif[port].arid, axi_vif[port].araddr};
      if (aw_wait[port] && (!axi_vif[port].awvalid || aw != aw_held[port])) begin
        tb_fail($sformatf("port %0d AW changes before it is accepted", port));
      end
      if (w_wait[port] && (!axi_vif[port].wvalid || w != w_held[port])) begin
        tb_fail($sformatf("port %0d W changes before it is accepted", port));
      end
      if (ar_wait[port] && (!axi_vif[port].arvalid || ar != ar_held[port])) begin
        tb_fail($sformatf("port %0d AR changes before it is accepted", port));
      end
      aw_wait[port] = axi_vif[port].awvalid && !axi_vif[port].awready;
      aw_held[port] = aw;
      w_wait[port]  = axi_vif[port].wvalid && !axi_vif[port].wready;
      w_held[port]  = w;
      ar_wait[port] = axi_vif[port].arvalid && !axi_vif[port].arready;
      ar_held[port] = ar;
    end
  endfunction
endclass
