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

  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam cm_router_table_t ROUTER_OF = router_table(NUM_CORES);
  localparam cm_endpoint_mask_t PRESENT = present_table(NUM_CORES, NUM_BANKSETS);

  logic live_q;
  logic [NUM_CLASSES-1:0] credit_available;
  logic [NUM_CLASSES-1:0] tx_request;
  logic [NUM_CLASSES-1:0] tx_grant;
  logic [NUM_CLASSES-1:0] eject_valid;
  cm_flit_t eject_flit[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] rx_request;
  logic [NUM_CLASSES-1:0] rx_grant;

  // injection
  // nothing is taken from the endpoint until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign tx_request = live_q ? tx_valid_i & credit_available : '0;

  cm_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_tx_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(tx_request),
      .grant_o(tx_grant),
      .advance_i(1'b1)
  );

  always_comb begin
    router_flit_o = '0;
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      if (tx_grant[vc]) begin
        router_flit_o = router_flit_o | tx_flit_i[vc];
      end
    end
    router_flit_o.hdr.route = ep_in_hub(router_flit_o.hdr.dst) ? center_i :
        ROUTER_OF[router_flit_o.hdr.dst];
  end

  assign router_valid_o = tx_grant != '0;
  assign tx_ready_o = tx_grant;

  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
    logic [COUNT_W-1:0] credit_count;

    cm_credit_counter #(
        .CREDITS(VC_DEPTH),
        .MAX_RETURN(1)
    ) u_credit (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .take_i(tx_grant[vc]),
        .return_i(router_credit_i[vc]),
        .available_o(credit_available[vc]),
        .count_o(credit_count)
    );

    `CM_ASSERT(endpoint_credit_range, 32'(credit_count) <= VC_DEPTH)

    cm_mesh_tx_check #(
        .PRESENT(PRESENT)
    ) u_tx_check (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .class_i(cm_class_e'(vc)),
        .source_i(endpoint_i),
        .valid_i(tx_valid_i[vc]),
        .ready_i(tx_ready_o[vc]),
        .flit_i(tx_flit_i[vc])
    );
  end

  // ejection
  cm_mesh_vc_buffer #(
      .BYPASS(1'b1)
  ) u_eject (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_valid_i(router_valid_i),
      .link_flit_i(router_flit_i),
      .link_credit_o(router_credit_o),
      .head_valid_o(eject_valid),
      .head_flit_o(eject_flit),
      .head_pop_i(rx_grant)
  );

  assign rx_request = eject_valid & rx_ready_i;

  cm_rr_arbiter #(
      .N(NUM_CLASSES)
  ) u_rx_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(rx_request),
      .grant_o(rx_grant),
      .advance_i(1'b1)
  );

  always_comb begin
    rx_flit_o = '0;
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      if (rx_grant[vc]) begin
        rx_flit_o = rx_flit_o | eject_flit[vc];
      end
    end
  end

  assign rx_valid_o = rx_grant != '0;

  `CM_ASSERT(endpoint_response_ready, rx_ready_i[CLASS_RSP])
  `CM_ASSERT_NEVER(endpoint_rx_destination, rx_valid_o && rx_flit_o.hdr.dst != endpoint_i)
  `CM_ASSERT_NEVER(endpoint_rx_not_ready, rx_valid_o && !rx_ready_i[rx_flit_o.hdr.cls])

endmodule
