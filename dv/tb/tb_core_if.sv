interface tb_core_if
  import cm_pkg::*;
(
    input logic clk_i
);

  logic             req_valid;
  logic             req_ready;
  cm_core_req_t     req;
  logic             snp_valid;
  logic             snp_ready;
  cm_core_snp_t     snp;
  logic             snp_rsp_valid;
  logic             snp_rsp_ready;
  cm_core_snp_rsp_t snp_rsp;
  logic             rsp_valid;
  logic             rsp_ready;
  cm_core_rsp_t     rsp;
  logic             wdata_valid;
  logic             wdata_ready;
  cm_core_wdata_t   wdata;

  // beat held by the agent
  logic             held_valid;
  cm_core_wdata_t   held_beat;

  // first beat offered in the cycle in which its request or snoop response is accepted
  logic             early_writeback_valid;
  cm_core_wdata_t   early_writeback;
  logic             early_snoop_valid;
  cm_core_wdata_t   early_snoop;
  logic             early_writeback_go;
  logic             early_snoop_go;

  assign early_writeback_go = early_writeback_valid && req_valid && req_ready;
  assign early_snoop_go = early_snoop_valid && snp_rsp_valid && snp_rsp_ready;
  assign wdata_valid = held_valid || early_writeback_go || early_snoop_go;

  always_comb begin
    if (held_valid) begin
      wdata = held_beat;
    end else if (early_writeback_go) begin
      wdata = early_writeback;
    end else begin
      wdata = early_snoop;
    end
  end

endinterface
