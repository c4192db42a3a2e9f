`include "cm_assert.svh"

module cm_mesh_endpoint
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cm_ep_t                       endpoint_i,
    input  cm_router_t                   center_i,
    input  logic       [NUM_CLASSES-1:0] tx_valid_i,
    input  cm_flit_t                     tx_flit_i      [NUM_CLASSES],
    output logic       [NUM_CLASSES-1:0] tx_ready_o,
    output logic                         rx_valid_o,
    output cm_flit_t                     rx_flit_o,
    input  logic       [NUM_CLASSES-1:0] rx_ready_i,
    output logic                         router_valid_o,
    output cm_flit_t                     router_flit_o,
    input  logic       [NUM_CLASSES-1:0] router_credit_i,
    input  logic                         router_valid_i,
    input  cm_flit_t                     router_flit_i,
    output logic       [NUM_CLASSES-1:0] router_credit_o
);

  localparam int unsigned FLIT_W = $bits(cm_flit_t);

  logic [NUM_CLASSES*FLIT_W-1:0] tx_flit;

  // the netlist carries class 0 in the top bits of the flattened array
  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
    assign tx_flit[(NUM_CLASSES-1-vc)*FLIT_W+:FLIT_W] = tx_flit_i[vc];
  end

  cm_mesh_endpoint_gates u_gates (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .endpoint_i(endpoint_i),
      .center_i(center_i),
      .tx_valid_i(tx_valid_i),
      .tx_flit_i(tx_flit),
      .tx_ready_o(tx_ready_o),
      .rx_valid_o(rx_valid_o),
      .rx_flit_o(rx_flit_o),
      .rx_ready_i(rx_ready_i),
      .router_valid_o(router_valid_o),
      .router_flit_o(router_flit_o),
      .router_credit_i(router_credit_i),
      .router_valid_i(router_valid_i),
      .router_flit_i(router_flit_i),
      .router_credit_o(router_credit_o)
  );

  // the netlist is synthesized for the small build only
  `CM_ASSERT_INIT(netlist_build, NUM_CORES == 4 && NUM_BANKSETS == 2)

endmodule
