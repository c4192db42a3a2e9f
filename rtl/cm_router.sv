`include "cm_assert.svh"

module cm_router
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_LOCAL = 1,
    parameter bit LOCAL_BYPASS = 1'b0,
    localparam int unsigned PORTS = DIRECTIONS + NUM_LOCAL
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cm_router_t                   router_id_i,
    input  logic                         in_valid_i  [PORTS],
    input  cm_flit_t                     in_flit_i   [PORTS],
    output logic       [NUM_CLASSES-1:0] in_credit_o [PORTS],
    output logic                         out_valid_o [PORTS],
    output cm_flit_t                     out_flit_o  [PORTS],
    input  logic       [NUM_CLASSES-1:0] out_credit_i[PORTS]
);

  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_index_t;
  typedef logic [PORTS-1:0] port_mask_t;

  logic [NUM_CLASSES-1:0] head_valid[PORTS];
  cm_flit_t head_flit[PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] head_pop[PORTS];
  port_t head_port[PORTS][NUM_CLASSES];

  logic [NUM_CLASSES-1:0] credit_available[PORTS];
  logic [NUM_CLASSES-1:0] credit_take[PORTS];

  logic [NUM_CLASSES-1:0] vc_request[PORTS];
  logic [NUM_CLASSES-1:0] vc_grant[PORTS];
  class_index_t vc_index[PORTS];
  port_t chosen_port[PORTS];

  port_mask_t out_request[PORTS];
  port_mask_t out_grant[PORTS];
  port_t out_index[PORTS];
  logic input_won[PORTS];

  logic out_valid_q[PORTS];
  cm_flit_t out_flit_q[PORTS];

  // dimension order, x first
  function automatic port_t route_port(input cm_router_t own, input cm_router_t route,
                                       input cm_ep_t src);
    logic [COORD_W:0] delta_x;
    logic [COORD_W:0] delta_y;
    port_t port;
    delta_x = {1'b0, route[COORD_W-1:0]} - {1'b0, own[COORD_W-1:0]};
    delta_y = {1'b0, route[ROUTER_W-1:COORD_W]} - {1'b0, own[ROUTER_W-1:COORD_W]};
    if (delta_x[COORD_W]) begin
      port = port_t'(PORT_WEST);
    end else if (delta_x != '0) begin
      port = port_t'(PORT_EAST);
    end else if (delta_y[COORD_W]) begin
      port = port_t'(PORT_NORTH);
    end else if (delta_y != '0) begin
      port = port_t'(PORT_SOUTH);
    end else begin
      port = port_t'(PORT_LOCAL) + port_t'(NUM_LOCAL > 1 && local_port(src));
    end
    return port;
  endfunction

  // input buffers
  for (genvar port = 0; port < PORTS; port++) begin : g_input
    cm_mesh_vc_buffer #(
        .BYPASS(LOCAL_BYPASS && port >= PORT_LOCAL)
    ) u_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .link_valid_i(in_valid_i[port]),
        .link_flit_i(in_flit_i[port]),
        .link_credit_o(in_credit_o[port]),
        .head_valid_o(head_valid[port]),
        .head_flit_o(head_flit[port]),
        .head_pop_i(head_pop[port])
    );

    // each input offers one virtual channel whose output has a credit
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        head_port[port][vc] =
            route_port(router_id_i, head_flit[port][vc].hdr.route, head_flit[port][vc].hdr.src);
        vc_request[port][vc] = head_valid[port][vc] && credit_available[head_port[port][vc]][vc];
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_vc_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(vc_request[port]),
        .grant_o(vc_grant[port]),
        .advance_i(input_won[port])
    );

    always_comb begin
      vc_index[port] = '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (vc_grant[port][vc]) begin
          vc_index[port] = vc_index[port] | class_index_t'(vc);
        end
      end
    end

    assign chosen_port[port] = head_port[port][vc_index[port]];

    always_comb begin
      input_won[port] = 1'b0;
      for (int unsigned out = 0; out < PORTS; out++) begin
        input_won[port] = input_won[port] | out_grant[out][port];
      end
    end

    assign head_pop[port] = input_won[port] ? vc_grant[port] : '0;
  end

  // output allocation and link registers
  for (genvar out = 0; out < PORTS; out++) begin : g_output
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        out_request[out][port] = (vc_grant[port] != '0) && (chosen_port[port] == port_t'(out));
      end
    end

    cm_rr_arbiter #(
        .N(PORTS)
    ) u_output_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(out_request[out]),
        .grant_o(out_grant[out]),
        .advance_i(1'b1)
    );

    always_comb begin
      out_index[out] = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (out_grant[out][port]) begin
          out_index[out] = out_index[out] | port_t'(port);
        end
      end
    end

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      logic [COUNT_W-1:0] credit_count;

      assign credit_take[out][vc] = (out_grant[out] != '0) &&
          vc_index[out_index[out]] == class_index_t'(vc);

      cm_credit_counter #(
          .CREDITS(VC_DEPTH),
          .MAX_RETURN(1)
      ) u_credit (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .take_i(credit_take[out][vc]),
          .return_i(out_credit_i[out][vc]),
          .available_o(credit_available[out][vc]),
          .count_o(credit_count)
      );

      `CM_ASSERT(router_credit_range, 32'(credit_count) <= VC_DEPTH)
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[out] <= 1'b0;
      end else begin
        out_valid_q[out] <= (out_grant[out] != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_grant[out] != '0) begin
        out_flit_q[out] <= head_flit[out_index[out]][vc_index[out_index[out]]];
      end
    end

    assign out_valid_o[out] = out_valid_q[out];
    assign out_flit_o[out]  = out_flit_q[out];

    `CM_ASSERT_KNOWN(router_out_valid_known, out_valid_q[out])
    `CM_ASSERT(router_out_flit_known, out_valid_q[out] |-> !$isunknown(out_flit_q[out].hdr))
  end

  // a flit leaves on the local port only at its route target
  for (genvar out = PORT_LOCAL; out < PORTS; out++) begin : g_local_check
    `CM_ASSERT_NEVER(router_local_route,
                     out_valid_q[out] && out_flit_q[out].hdr.route != router_id_i)
  end

  `CM_ASSERT_INIT(router_local_ports, NUM_LOCAL >= 1 && NUM_LOCAL <= MAX_LOCAL)

endmodule
