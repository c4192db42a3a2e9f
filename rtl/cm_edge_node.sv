`include "cm_assert.svh"

module cm_edge_node
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cm_core_t                   core_i,
    input  logic     [NUM_CLASSES-1:0] core_tx_valid_i,
    input  cm_flit_t                   core_tx_flit_i [ NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] core_tx_ready_o,
    output logic                       core_rx_valid_o[CORE_INTAKES],
    output cm_flit_t                   core_rx_flit_o [CORE_INTAKES],
    input  logic     [NUM_CLASSES-1:0] core_rx_ready_i[CORE_INTAKES],
    input  logic     [NUM_CLASSES-1:0] yard_tx_valid_i[MAX_BANKSETS],
    input  cm_flit_t                   yard_tx_flit_i [MAX_BANKSETS][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] yard_tx_ready_o[MAX_BANKSETS],
    output logic                       yard_rx_valid_o[MAX_BANKSETS],
    output cm_flit_t                   yard_rx_flit_o [MAX_BANKSETS],
    input  logic     [NUM_CLASSES-1:0] yard_rx_ready_i[MAX_BANKSETS],
    output logic                       router_valid_o [   MAX_LOCAL],
    output cm_flit_t                   router_flit_o  [   MAX_LOCAL],
    input  logic     [NUM_CLASSES-1:0] router_credit_i[   MAX_LOCAL],
    input  logic                       router_valid_i [   MAX_LOCAL],
    input  cm_flit_t                   router_flit_i  [   MAX_LOCAL],
    output logic     [NUM_CLASSES-1:0] router_credit_o[   MAX_LOCAL]
);

  localparam cm_router_table_t ROUTER_OF = router_table(NUM_CORES);
  localparam cm_endpoint_mask_t PRESENT = present_table(NUM_CORES, NUM_BANKSETS);
  localparam cm_endpoint_mask_t SIDE_OF = side_table(NUM_CORES);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  // sources: the adapter, then the yard banks
  localparam int unsigned SOURCES = 1 + MAX_BANKSETS;
  localparam int unsigned CHANNELS = SOURCES * NUM_CLASSES;
  localparam int unsigned NEAR_CHANNEL = 32'(CLASS_REQ);

  // yard intake: the adapter's classes, then the classes of each ejection port
  localparam int unsigned YARD_REQUESTERS = (1 + MAX_LOCAL) * NUM_CLASSES;

  // adapter intakes: the classes of each ejection port, and the classes of each yard bank
  localparam int unsigned MESH_REQUESTERS = MAX_LOCAL * NUM_CLASSES;
  localparam int unsigned LOCAL_REQUESTERS = MAX_BANKSETS * NUM_CLASSES;

  // The request class is injected through the first local port and the snoop and response
  // classes through the second. Every class keeps one path, so the order of the node's flits
  // within a class is the same as through a single port.
  localparam int unsigned REQUEST_PORT = 0;
  localparam int unsigned ANSWER_PORT = 1;

  typedef logic [BANKSET_W-1:0] yard_index_t;

  function automatic int unsigned class_port(input int unsigned vc);
    return (vc == 32'(CLASS_REQ)) ? REQUEST_PORT : ANSWER_PORT;
  endfunction

  cm_router_t own_router;
  cm_router_t own_center;
  cm_ep_t core_ep;
  cm_ep_t yard_ep[MAX_BANKSETS];

  logic live_q;
  logic [CHANNELS-1:0] channel_valid;
  logic [CHANNELS-1:0] channel_local;
  logic [CHANNELS-1:0] channel_ready;

  logic [MAX_BANKSETS-1:0] core_to_yard[NUM_CLASSES];
  logic near_fork;
  yard_index_t near_yard;
  logic near_go;

  logic [NUM_CLASSES-1:0] eject_valid[MAX_LOCAL];
  cm_flit_t eject_flit[MAX_LOCAL][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] eject_pop[MAX_LOCAL];
  logic [NUM_CLASSES-1:0] eject_to_core[MAX_LOCAL];
  logic [MAX_BANKSETS-1:0] eject_to_yard[MAX_LOCAL][NUM_CLASSES];

  logic [YARD_REQUESTERS-1:0] yard_request[MAX_BANKSETS];
  logic [YARD_REQUESTERS-1:0] yard_grant[MAX_BANKSETS];
  logic [MAX_BANKSETS-1:0] yard_transfer;

  logic [MESH_REQUESTERS-1:0] mesh_request;
  logic [MESH_REQUESTERS-1:0] mesh_grant;
  logic [LOCAL_REQUESTERS-1:0] local_request;
  logic [LOCAL_REQUESTERS-1:0] local_grant;
  cm_flit_t core_local_flit[NUM_CLASSES];
  cm_flit_t yard_local_flit[MAX_BANKSETS][NUM_CLASSES];

  logic [CHANNELS-1:0] router_request;
  logic [CHANNELS-1:0] router_grant;
  logic [CHANNELS-1:0] port_request[MAX_LOCAL];
  logic [CHANNELS-1:0] port_grant[MAX_LOCAL];
  logic [MAX_LOCAL-1:0] router_transfer;
  cm_flit_t channel_flit[CHANNELS];
  cm_flit_t router_flit[MAX_LOCAL];
  logic [NUM_CLASSES-1:0] router_class[MAX_LOCAL];
  logic [NUM_CLASSES-1:0] credit_available[MAX_LOCAL];
  logic [NUM_CLASSES-1:0] class_credit;
  logic [NUM_CLASSES-1:0] credit_take[MAX_LOCAL];

  // own endpoints and routers
  assign own_router = SLOT_ROUTER[core_slot(core_i, NUM_CORES)];
  assign own_center = SLOT_CENTER[core_slot(core_i, NUM_CORES)];
  assign core_ep = ep_core(core_i);

  always_comb begin
    for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      yard_ep[bankset] = ep_yard(core_i, cm_bankset_t'(bankset));
    end
  end

  // nothing is taken from a source until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // channels
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      channel_valid[vc] = live_q && core_tx_valid_i[vc];
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        core_to_yard[vc][bankset] = bankset < NUM_BANKSETS &&
            core_tx_flit_i[vc].hdr.dst == yard_ep[bankset];
        channel_valid[(1+bankset)*NUM_CLASSES+vc] = live_q && bankset < NUM_BANKSETS &&
            yard_tx_valid_i[bankset][vc];
        channel_local[(1+bankset)*NUM_CLASSES+vc] = yard_tx_flit_i[bankset][vc].hdr.dst == core_ep;
      end
      channel_local[vc] = core_to_yard[vc] != '0;
    end
  end

  // a near probe goes to the yard bank and, as a copy, to the hub in the same cycle
  always_comb begin
    near_yard = '0;
    for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      if (core_to_yard[NEAR_CHANNEL][bankset]) begin
        near_yard = near_yard | yard_index_t'(bankset);
      end
    end
  end

  assign near_fork = channel_local[NEAR_CHANNEL] &&
      core_tx_flit_i[NEAR_CHANNEL].hdr.op == OP_REQ_NEAR;

  // local deliveries carry the own router as their route
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      core_local_flit[vc] = core_tx_flit_i[vc];
      core_local_flit[vc].hdr.route = own_router;
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        yard_local_flit[bankset][vc] = yard_tx_flit_i[bankset][vc];
        yard_local_flit[bankset][vc].hdr.route = own_router;
      end
    end
  end

  // ejection, one buffer per local port
  for (genvar port = 0; port < MAX_LOCAL; port++) begin : g_eject
    cm_mesh_vc_buffer #(
        .BYPASS(1'b1)
    ) u_eject (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .link_valid_i(router_valid_i[port]),
        .link_flit_i(router_flit_i[port]),
        .link_credit_o(router_credit_o[port]),
        .head_valid_o(eject_valid[port]),
        .head_flit_o(eject_flit[port]),
        .head_pop_i(eject_pop[port])
    );

    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        eject_to_core[port][vc] = eject_flit[port][vc].hdr.dst == core_ep;
        for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
          eject_to_yard[port][vc][bankset] = bankset < NUM_BANKSETS &&
              eject_flit[port][vc].hdr.dst == yard_ep[bankset];
        end
      end
    end

    // the router picks the local port from the source alone
    `CM_ASSERT_NEVER(eject_port_source,
                     router_valid_i[port] && 32'(SIDE_OF[router_flit_i[port].hdr.src]) != port)

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      `CM_ASSERT_NEVER(
          eject_stray,
          eject_valid[port][vc] && !eject_to_core[port][vc] && eject_to_yard[port][vc] == '0)
    end
  end

  // yard bank intake
  for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_yard
    if (bankset < NUM_BANKSETS) begin : g_present
      always_comb begin
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          yard_request[bankset][vc] = channel_valid[vc] && core_to_yard[vc][bankset] &&
              yard_rx_ready_i[bankset][vc];
          for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
            yard_request[bankset][(1+port)*NUM_CLASSES+vc] = eject_valid[port][vc] &&
                eject_to_yard[port][vc][bankset] && yard_rx_ready_i[bankset][vc];
          end
        end
        if (near_fork && !class_credit[CLASS_REQ]) begin
          yard_request[bankset][NEAR_CHANNEL] = 1'b0;
        end
      end

      cm_rr_arbiter #(
          .N(YARD_REQUESTERS)
      ) u_arbiter (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .request_i(yard_request[bankset]),
          .grant_o(yard_grant[bankset]),
          .advance_i(yard_transfer[bankset])
      );

      // a near probe granted here but not at the router leaves the yard idle for the cycle
      assign yard_transfer[bankset] = yard_grant[bankset] != '0 &&
          !(yard_grant[bankset][NEAR_CHANNEL] && near_fork && !near_go);

      // the one-hot grant selects the flit directly, without an encoder in the path
      always_comb begin
        yard_rx_flit_o[bankset] = '0;
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          if (yard_grant[bankset][vc]) begin
            yard_rx_flit_o[bankset] = yard_rx_flit_o[bankset] | core_local_flit[vc];
          end
          for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
            if (yard_grant[bankset][(1+port)*NUM_CLASSES+vc]) begin
              yard_rx_flit_o[bankset] = yard_rx_flit_o[bankset] | eject_flit[port][vc];
            end
          end
        end
      end

      assign yard_rx_valid_o[bankset] = yard_transfer[bankset];

      for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
        cm_mesh_tx_check #(
            .PRESENT(PRESENT)
        ) u_tx_check (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .class_i(cm_class_e'(vc)),
            .source_i(yard_ep[bankset]),
            .valid_i(yard_tx_valid_i[bankset][vc]),
            .ready_i(yard_tx_ready_o[bankset][vc]),
            .flit_i(yard_tx_flit_i[bankset][vc])
        );
      end

      `CM_ASSERT(yard_response_ready, yard_rx_ready_i[bankset][CLASS_RSP])
      `CM_ASSERT_NEVER(
          yard_rx_destination,
          yard_rx_valid_o[bankset] && yard_rx_flit_o[bankset].hdr.dst != yard_ep[bankset])
      `CM_ASSERT_NEVER(
          yard_rx_not_ready,
          yard_rx_valid_o[bankset] && !yard_rx_ready_i[bankset][yard_rx_flit_o[bankset].hdr.cls])
    end else begin : g_absent
      assign yard_request[bankset] = '0;
      assign yard_grant[bankset] = '0;
      assign yard_transfer[bankset] = 1'b0;
      assign yard_rx_valid_o[bankset] = 1'b0;
      assign yard_rx_flit_o[bankset] = '0;
    end
  end

  // adapter intakes
  // Flits from the mesh and from the yard banks reach the adapter on separate intakes, one flit
  // per cycle each. A source always uses one of them, so its flits stay in order per class.
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
        mesh_request[port*NUM_CLASSES+vc] = eject_valid[port][vc] && eject_to_core[port][vc] &&
            core_rx_ready_i[INTAKE_MESH][vc];
      end
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        local_request[bankset*NUM_CLASSES+vc] = channel_valid[(1+bankset)*NUM_CLASSES+vc] &&
            channel_local[(1+bankset)*NUM_CLASSES+vc] && core_rx_ready_i[INTAKE_LOCAL][vc];
      end
    end
  end

  cm_rr_arbiter #(
      .N(MESH_REQUESTERS)
  ) u_mesh_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(mesh_request),
      .grant_o(mesh_grant),
      .advance_i(1'b1)
  );

  cm_rr_arbiter #(
      .N(LOCAL_REQUESTERS)
  ) u_local_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(local_request),
      .grant_o(local_grant),
      .advance_i(1'b1)
  );

  always_comb begin
    core_rx_flit_o[INTAKE_MESH]  = '0;
    core_rx_flit_o[INTAKE_LOCAL] = '0;
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
        if (mesh_grant[port*NUM_CLASSES+vc]) begin
          core_rx_flit_o[INTAKE_MESH] = core_rx_flit_o[INTAKE_MESH] | eject_flit[port][vc];
        end
      end
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        if (local_grant[bankset*NUM_CLASSES+vc]) begin
          core_rx_flit_o[INTAKE_LOCAL] = core_rx_flit_o[INTAKE_LOCAL] |
              yard_local_flit[bankset][vc];
        end
      end
    end
  end

  assign core_rx_valid_o[INTAKE_MESH]  = mesh_grant != '0;
  assign core_rx_valid_o[INTAKE_LOCAL] = local_grant != '0;

  // router injection
  // Every channel is routed ahead of the arbiter, so that its grant only selects a flit. The
  // near probe's copy is turned to the hub of its bankset here as well.
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      channel_flit[vc] = core_tx_flit_i[vc];
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        channel_flit[(1+bankset)*NUM_CLASSES+vc] = yard_tx_flit_i[bankset][vc];
      end
    end
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      channel_flit[channel].hdr.route = ep_in_hub(channel_flit[channel].hdr.dst) ? own_center :
          ROUTER_OF[channel_flit[channel].hdr.dst];
    end
    if (near_fork) begin
      channel_flit[NEAR_CHANNEL].hdr.dst   = ep_hub(cm_bankset_t'(near_yard));
      channel_flit[NEAR_CHANNEL].hdr.route = own_center;
    end
  end

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      router_request[channel] = channel_valid[channel] && !channel_local[channel] &&
          class_credit[channel%NUM_CLASSES];
    end
    if (channel_local[NEAR_CHANNEL]) begin
      router_request[NEAR_CHANNEL] = near_fork && channel_valid[NEAR_CHANNEL] &&
          class_credit[CLASS_REQ] && yard_rx_ready_i[near_yard][CLASS_REQ];
    end
  end

  for (genvar port = 0; port < MAX_LOCAL; port++) begin : g_inject
    always_comb begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        port_request[port][channel] = router_request[channel] &&
            class_port(channel % NUM_CLASSES) == port;
      end
    end

    cm_rr_arbiter #(
        .N(CHANNELS)
    ) u_router_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(port_request[port]),
        .grant_o(port_grant[port]),
        .advance_i(router_transfer[port])
    );

    assign router_transfer[port] = port_grant[port] != '0 &&
        !(port_grant[port][NEAR_CHANNEL] && near_fork && !near_go);

    always_comb begin
      router_flit[port]  = '0;
      router_class[port] = '0;
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (port_grant[port][channel]) begin
          router_flit[port] = router_flit[port] | channel_flit[channel];
          router_class[port][channel%NUM_CLASSES] = 1'b1;
        end
      end
    end

    assign router_valid_o[port] = router_transfer[port];
    assign router_flit_o[port]  = router_flit[port];

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      logic [COUNT_W-1:0] credit_count;

      assign credit_take[port][vc] = router_transfer[port] && router_class[port][vc];

      cm_credit_counter #(
          .CREDITS(VC_DEPTH),
          .MAX_RETURN(1)
      ) u_credit (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .take_i(credit_take[port][vc]),
          .return_i(router_credit_i[port][vc]),
          .available_o(credit_available[port][vc]),
          .count_o(credit_count)
      );

      `CM_ASSERT(node_credit_range, 32'(credit_count) <= VC_DEPTH)
    end

    `CM_ASSERT_NEVER(inject_port_class, router_valid_o[port] && class_port(
                     32'(router_flit_o[port].hdr.cls)) != port)
  end

  always_comb begin
    router_grant = '0;
    for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
      router_grant = router_grant | port_grant[port];
    end
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      class_credit[vc] = credit_available[class_port(vc)][vc];
    end
  end

  assign near_go = near_fork && router_grant[NEAR_CHANNEL] && yard_grant[near_yard][NEAR_CHANNEL];

  // handshakes back to the sources
  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      channel_ready[channel] = router_grant[channel] &&
          router_transfer[class_port(channel%NUM_CLASSES)];
    end
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        if (yard_grant[bankset][vc] && yard_transfer[bankset]) begin
          channel_ready[vc] = 1'b1;
        end
        if (local_grant[bankset*NUM_CLASSES+vc]) begin
          channel_ready[(1+bankset)*NUM_CLASSES+vc] = 1'b1;
        end
      end
    end
    if (near_fork) begin
      channel_ready[NEAR_CHANNEL] = near_go;
    end
  end

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      core_tx_ready_o[vc] = channel_ready[vc];
      for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
        yard_tx_ready_o[bankset][vc] = channel_ready[(1+bankset)*NUM_CLASSES+vc];
      end
      for (int unsigned port = 0; port < MAX_LOCAL; port++) begin
        eject_pop[port][vc] = mesh_grant[port*NUM_CLASSES+vc];
        for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
          if (yard_grant[bankset][(1+port)*NUM_CLASSES+vc]) begin
            eject_pop[port][vc] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_core_check
    cm_mesh_tx_check #(
        .PRESENT(PRESENT)
    ) u_tx_check (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .class_i(cm_class_e'(vc)),
        .source_i(core_ep),
        .valid_i(core_tx_valid_i[vc]),
        .ready_i(core_tx_ready_o[vc]),
        .flit_i(core_tx_flit_i[vc])
    );
  end

  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake_check
    `CM_ASSERT(core_response_ready, core_rx_ready_i[intake][CLASS_RSP])
    `CM_ASSERT_NEVER(core_rx_destination,
                     core_rx_valid_o[intake] && core_rx_flit_o[intake].hdr.dst != core_ep)
    `CM_ASSERT_NEVER(
        core_rx_not_ready,
        core_rx_valid_o[intake] && !core_rx_ready_i[intake][core_rx_flit_o[intake].hdr.cls])
  end

  // the own yard banks reach the adapter on the local intake only
  logic [CORE_INTAKES-1:0] from_own_yard;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      from_own_yard[intake] = ep_is_yard(core_rx_flit_o[intake].hdr.src) &&
          ep_owner_core(core_rx_flit_o[intake].hdr.src) == core_i;
    end
  end

  `CM_ASSERT_NEVER(core_mesh_from_yard, core_rx_valid_o[INTAKE_MESH] && from_own_yard[INTAKE_MESH])
  `CM_ASSERT(core_local_from_yard, core_rx_valid_o[INTAKE_LOCAL] |-> from_own_yard[INTAKE_LOCAL])
  `CM_ASSERT_ONEHOT0(near_single_yard, core_to_yard[NEAR_CHANNEL])
  `CM_ASSERT(edge_core_present, 32'(core_i) < NUM_CORES)

endmodule
