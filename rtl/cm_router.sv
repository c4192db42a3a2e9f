`include "cm_assert.svh"

module cm_router
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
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

  localparam int unsigned COORDS = 1 << COORD_W;
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam cm_endpoint_mask_t SIDE_OF = side_table(NUM_CORES);

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [PORTS-1:0] port_mask_t;

  logic [NUM_CLASSES-1:0] head_valid[PORTS];
  cm_flit_t head_flit[PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] head_pop[PORTS];
  port_mask_t head_target[PORTS][NUM_CLASSES];

  logic [NUM_CLASSES-1:0] credit_available[PORTS];
  port_mask_t credit_ready[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] credit_take[PORTS];

  logic [NUM_CLASSES-1:0] vc_request[PORTS];
  logic [NUM_CLASSES-1:0] late_request[PORTS];
  logic [NUM_CLASSES-1:0] early_grant[PORTS];
  logic [NUM_CLASSES-1:0] late_grant[PORTS];
  logic [NUM_CLASSES-1:0] vc_grant[PORTS];
  port_mask_t vc_granted[NUM_CLASSES];
  port_mask_t chosen_target[PORTS];
  port_mask_t late_target[PORTS];
  cm_flit_t chosen_flit[PORTS];

  port_mask_t out_request[PORTS];
  port_mask_t out_late_request[PORTS];
  port_mask_t out_grant[PORTS];
  port_mask_t out_priority_q[PORTS];
  logic input_won[PORTS];

  logic out_valid_q[PORTS];
  cm_flit_t out_flit_d[PORTS];
  cm_flit_t out_flit_q[PORTS];

  // direction tables indexed by a route coordinate
  logic [COORDS-1:0] x_lower;
  logic [COORDS-1:0] x_higher;
  logic [COORDS-1:0] y_lower;
  logic [COORDS-1:0] y_higher;

  always_comb begin
    for (int unsigned coord = 0; coord < COORDS; coord++) begin
      x_lower[coord]  = coord_t'(coord) < router_id_i[COORD_W-1:0];
      x_higher[coord] = coord_t'(coord) > router_id_i[COORD_W-1:0];
      y_lower[coord]  = coord_t'(coord) < router_id_i[ROUTER_W-1:COORD_W];
      y_higher[coord] = coord_t'(coord) > router_id_i[ROUTER_W-1:COORD_W];
    end
  end

  // round robin, requesters at or above the pointer first
  function automatic port_mask_t round_robin(input port_mask_t request, input port_mask_t pointer);
    port_mask_t masked;
    masked = request & pointer;
    return (masked != '0) ? (masked & (~masked + port_mask_t'(1))) :
        (request & (~request + port_mask_t'(1)));
  endfunction

  function automatic port_mask_t next_pointer(input port_mask_t grant);
    return ~(grant | (grant - port_mask_t'(1)));
  endfunction

  // dimension order, x first
  function automatic port_mask_t route_target(input cm_router_t route, input cm_ep_t src);
    coord_t route_x;
    coord_t route_y;
    logic x_same;
    logic here;
    logic second_local;
    port_mask_t target;
    route_x = route[COORD_W-1:0];
    route_y = route[ROUTER_W-1:COORD_W];
    x_same = !x_lower[route_x] && !x_higher[route_x];
    here = x_same && !y_lower[route_y] && !y_higher[route_y];
    second_local = NUM_LOCAL > 1 && SIDE_OF[src];
    target = '0;
    target[PORT_WEST] = x_lower[route_x];
    target[PORT_EAST] = x_higher[route_x];
    target[PORT_NORTH] = x_same && y_lower[route_y];
    target[PORT_SOUTH] = x_same && y_higher[route_y];
    for (int unsigned slot = 0; slot < NUM_LOCAL; slot++) begin
      target[PORT_LOCAL+slot] = here && (32'(second_local) == slot);
    end
    return target;
  endfunction

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned out = 0; out < PORTS; out++) begin
        credit_ready[vc][out] = credit_available[out][vc];
      end
    end
  end

  // input buffers
  for (genvar port = 0; port < PORTS; port++) begin : g_input
    localparam bit BYPASS = LOCAL_BYPASS && port >= PORT_LOCAL;

    cm_mesh_vc_buffer #(
        .BYPASS(BYPASS),
        .ARRIVAL_HEAD(1'b0)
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

    // A flit that bypasses its buffer is known only late in the cycle. It takes an output only
    // when no stored head wants it, and a refused flit is stored and competes in turn from the
    // next cycle. The grants of the stored heads therefore never wait for a bypassing flit.
    port_mask_t link_target;

    assign link_target = route_target(in_flit_i[port].hdr.route, in_flit_i[port].hdr.src);

    // each input offers one virtual channel whose output has a credit
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        head_target[port][vc] =
            route_target(head_flit[port][vc].hdr.route, head_flit[port][vc].hdr.src);
        vc_request[port][vc] =
            head_valid[port][vc] && ((head_target[port][vc] & credit_ready[vc]) != '0);
        late_request[port][vc] = BYPASS && in_valid_i[port] &&
            (in_flit_i[port].hdr.cls == cm_class_e'(vc)) && !head_valid[port][vc] &&
            ((link_target & credit_ready[vc]) != '0);
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_vc_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(vc_request[port]),
        .grant_o(early_grant[port]),
        .advance_i(input_won[port])
    );

    // a bypassing flit is offered only when no stored head is
    assign late_grant[port] = (vc_request[port] != '0) ? '0 : late_request[port];
    assign vc_grant[port] = early_grant[port] | late_grant[port];
    assign late_target[port] = (late_grant[port] != '0) ? link_target : '0;

    // one-hot selects keep the grants off wide multiplexers
    always_comb begin
      chosen_target[port] = '0;
      chosen_flit[port]   = (late_grant[port] != '0) ? in_flit_i[port] : '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (early_grant[port][vc]) begin
          chosen_target[port] = chosen_target[port] | head_target[port][vc];
          chosen_flit[port]   = chosen_flit[port] | head_flit[port][vc];
        end
      end
    end

    always_comb begin
      input_won[port] = 1'b0;
      for (int unsigned out = 0; out < PORTS; out++) begin
        input_won[port] = input_won[port] | out_grant[out][port];
      end
    end

    assign head_pop[port] = input_won[port] ? vc_grant[port] : '0;

    `CM_ASSERT_ONEHOT0(router_target_onehot, chosen_target[port] | late_target[port])
    `CM_ASSERT(router_target_known,
               (vc_grant[port] != '0) |-> $onehot(chosen_target[port] | late_target[port]))
    `CM_ASSERT_ONEHOT0(router_late_single, late_request[port])
  end

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        vc_granted[vc][port] = vc_grant[port][vc];
      end
    end
  end

  // output allocation and link registers
  for (genvar out = 0; out < PORTS; out++) begin : g_output
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        out_request[out][port] = chosen_target[port][out];
        out_late_request[out][port] = late_target[port][out];
      end
    end

    // round robin among the stored heads, and a bypassing flit only on an otherwise idle output
    port_mask_t early_choice;
    port_mask_t late_choice;

    assign early_choice = round_robin(out_request[out], out_priority_q[out]);
    assign late_choice = (out_request[out] != '0) ? '0 : round_robin(
        out_late_request[out], out_priority_q[out]
    );
    assign out_grant[out] = early_choice | late_choice;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_priority_q[out] <= '1;
      end else if (out_request[out] != '0) begin
        out_priority_q[out] <= next_pointer(early_choice);
      end else if (out_late_request[out] != '0) begin
        out_priority_q[out] <= next_pointer(late_choice);
      end
    end

    `CM_ASSERT_ONEHOT0(router_output_grant_onehot, out_grant[out])
    `CM_ASSERT(router_output_grant_requested,
               (out_grant[out] & ~(out_request[out] | out_late_request[out])) == '0)
    `CM_ASSERT(router_output_grant_any,
               ((out_request[out] | out_late_request[out]) != '0) |-> (out_grant[out] != '0))

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      logic [COUNT_W-1:0] credit_count;

      assign credit_take[out][vc] = (out_grant[out] & vc_granted[vc]) != '0;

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

    always_comb begin
      out_flit_d[out] = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (out_grant[out][port]) begin
          out_flit_d[out] = out_flit_d[out] | chosen_flit[port];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_grant[out] != '0) begin
        out_flit_q[out] <= out_flit_d[out];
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
