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

  // upstream beat, driven from the agent's own state only
  logic             held_valid;
  cm_core_wdata_t   held_beat;

  assign wdata_valid = held_valid;
  assign wdata = held_beat;

endinterface
