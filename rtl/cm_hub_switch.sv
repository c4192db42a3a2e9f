`include "cm_assert.svh"

module cm_hub_switch
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // center router local ports, two per center router
    input  logic                       center_valid_i [CENTER_PORTS],
    input  cm_flit_t                   center_flit_i  [CENTER_PORTS],
    output logic     [NUM_CLASSES-1:0] center_credit_o[CENTER_PORTS],
    output logic                       center_valid_o [CENTER_PORTS],
    output cm_flit_t                   center_flit_o  [CENTER_PORTS],
    input  logic     [NUM_CLASSES-1:0] center_credit_i[CENTER_PORTS],

    // hub endpoints
    input logic [NUM_CLASSES-1:0] hub_tx_valid_i[MAX_BANKSETS][HUB_SUBBANKS],
    input cm_flit_t hub_tx_flit_i[MAX_BANKSETS][HUB_SUBBANKS][NUM_CLASSES],
    output logic [NUM_CLASSES-1:0] hub_tx_ready_o[MAX_BANKSETS][HUB_SUBBANKS],
    output logic hub_rx_valid_o[MAX_BANKSETS][HUB_SUBBANKS],
    output cm_flit_t hub_rx_flit_o[MAX_BANKSETS][HUB_SUBBANKS],
    input logic [NUM_CLASSES-1:0] hub_rx_ready_i[MAX_BANKSETS][HUB_SUBBANKS],
    input logic [NUM_CLASSES-1:0] locator_tx_valid_i[MAX_BANKSETS],
    input cm_flit_t locator_tx_flit_i[MAX_BANKSETS][NUM_CLASSES],
    output logic [NUM_CLASSES-1:0] locator_tx_ready_o[MAX_BANKSETS],
    output logic locator_rx_valid_o[MAX_BANKSETS],
    output cm_flit_t locator_rx_flit_o[MAX_BANKSETS],
    input logic [NUM_CLASSES-1:0] locator_rx_ready_i[MAX_BANKSETS],
    input logic [NUM_CLASSES-1:0] migration_tx_valid_i[MAX_BANKSETS],
    input cm_flit_t migration_tx_flit_i[MAX_BANKSETS][NUM_CLASSES],
    output logic [NUM_CLASSES-1:0] migration_tx_ready_o[MAX_BANKSETS],
    output logic migration_rx_valid_o[MAX_BANKSETS],
    output cm_flit_t migration_rx_flit_o[MAX_BANKSETS],
    input logic [NUM_CLASSES-1:0] migration_rx_ready_i[MAX_BANKSETS]
);

  localparam int unsigned HUB_W = $clog2(HUB_PORTS);
  localparam int unsigned CENTER_W = $clog2(CENTER_PORTS);
  localparam int unsigned SUBBANK_LSB = bankset_field_w(NUM_BANKSETS);
  localparam cm_router_table_t ROUTER_OF = router_table(NUM_CORES);
  localparam cm_router_table_t CENTER_OF = center_table(NUM_CORES);
  localparam cm_endpoint_mask_t PRESENT = present_table(NUM_CORES, NUM_BANKSETS);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  // hub intake: the center ports, then the endpoints of the own group
  localparam int unsigned INTAKE_REQUESTERS = CENTER_PORTS + GROUP_SIZE;

  // center injection: the endpoints on the same side, which alternates through every group
  localparam int unsigned SIDE_SOURCES = HUB_PORTS / MAX_LOCAL;

  typedef logic [HUB_W-1:0] hub_index_t;
  typedef logic [CENTER_W-1:0] center_port_t;

  // the sub-bank bits sit right above the bankset field, as addr_subbank gives them
  function automatic hub_index_t hub_index(input cm_ep_t dst, input cm_subbank_t subbank);
    return hub_index_t'(hub_bankset(dst)) * hub_index_t'(GROUP_SIZE) +
        hub_index_t'(group_slot(dst, subbank));
  endfunction

  logic live_q;

  // the hub endpoints, flattened by group
  logic [NUM_CLASSES-1:0] source_valid[HUB_PORTS];
  cm_flit_t source_flit[HUB_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] source_ready[HUB_PORTS];
  logic [NUM_CLASSES-1:0] intake_ready[HUB_PORTS];
  logic intake_valid[HUB_PORTS];
  cm_flit_t intake_flit[HUB_PORTS];

  // center ports into the hub
  logic [NUM_CLASSES-1:0] center_head_valid[CENTER_PORTS];
  cm_flit_t center_head_flit[CENTER_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] center_pop[CENTER_PORTS];
  hub_index_t center_head_target[CENTER_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] center_vc_request[CENTER_PORTS];
  logic [NUM_CLASSES-1:0] center_vc_grant[CENTER_PORTS];
  hub_index_t center_target[CENTER_PORTS];
  cm_flit_t center_chosen_flit[CENTER_PORTS];
  logic [CENTER_PORTS-1:0] center_won;

  // hub endpoints out
  logic [NUM_CLASSES-1:0] source_direct[HUB_PORTS];
  hub_index_t source_hub_target[HUB_PORTS][NUM_CLASSES];
  center_port_t source_center_target[HUB_PORTS][NUM_CLASSES];
  cm_flit_t source_routed_flit[HUB_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] source_request[HUB_PORTS];
  logic [NUM_CLASSES-1:0] source_grant[HUB_PORTS];
  cm_flit_t source_chosen_flit[HUB_PORTS];
  logic chosen_direct[HUB_PORTS];
  hub_index_t chosen_hub_target[HUB_PORTS];
  center_port_t chosen_center_target[HUB_PORTS];
  logic [HUB_PORTS-1:0] source_won;

  logic [INTAKE_REQUESTERS-1:0] intake_request[HUB_PORTS];
  logic [INTAKE_REQUESTERS-1:0] intake_grant[HUB_PORTS];
  logic [SIDE_SOURCES-1:0] inject_request[CENTER_PORTS];
  logic [SIDE_SOURCES-1:0] inject_grant[CENTER_PORTS];
  logic [NUM_CLASSES-1:0] credit_available[CENTER_PORTS];

  // nothing is taken from an endpoint until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // flatten
  always_comb begin
    for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
        intake_ready[bankset*GROUP_SIZE+slot] = '0;
        source_valid[bankset*GROUP_SIZE+slot] = '0;
      end
      for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
        source_flit[bankset*GROUP_SIZE+slot] = hub_tx_flit_i[bankset][slot];
      end
      source_flit[bankset*GROUP_SIZE+GROUP_LOCATOR]   = locator_tx_flit_i[bankset];
      source_flit[bankset*GROUP_SIZE+GROUP_MIGRATION] = migration_tx_flit_i[bankset];
      if (bankset < NUM_BANKSETS) begin
        for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
          source_valid[bankset*GROUP_SIZE+slot] = live_q ? hub_tx_valid_i[bankset][slot] : '0;
          intake_ready[bankset*GROUP_SIZE+slot] = hub_rx_ready_i[bankset][slot];
        end
        source_valid[bankset*GROUP_SIZE+GROUP_LOCATOR] = live_q ? locator_tx_valid_i[bankset] : '0;
        intake_ready[bankset*GROUP_SIZE+GROUP_LOCATOR] = locator_rx_ready_i[bankset];
        source_valid[bankset*GROUP_SIZE+GROUP_MIGRATION] = live_q ? migration_tx_valid_i[bankset] :
            '0;
        intake_ready[bankset*GROUP_SIZE+GROUP_MIGRATION] = migration_rx_ready_i[bankset];
      end
    end
  end

  always_comb begin
    for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
        hub_tx_ready_o[bankset][slot] = source_ready[bankset*GROUP_SIZE+slot];
        hub_rx_valid_o[bankset][slot] = intake_valid[bankset*GROUP_SIZE+slot];
        hub_rx_flit_o[bankset][slot]  = intake_flit[bankset*GROUP_SIZE+slot];
      end
      locator_tx_ready_o[bankset] = source_ready[bankset*GROUP_SIZE+GROUP_LOCATOR];
      locator_rx_valid_o[bankset] = intake_valid[bankset*GROUP_SIZE+GROUP_LOCATOR];
      locator_rx_flit_o[bankset] = intake_flit[bankset*GROUP_SIZE+GROUP_LOCATOR];
      migration_tx_ready_o[bankset] = source_ready[bankset*GROUP_SIZE+GROUP_MIGRATION];
      migration_rx_valid_o[bankset] = intake_valid[bankset*GROUP_SIZE+GROUP_MIGRATION];
      migration_rx_flit_o[bankset] = intake_flit[bankset*GROUP_SIZE+GROUP_MIGRATION];
    end
  end

  // center ports in, decoded in the same cycle
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center_in
    cm_mesh_vc_buffer #(
        .BYPASS(1'b1)
    ) u_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .link_valid_i(center_valid_i[port]),
        .link_flit_i(center_flit_i[port]),
        .link_credit_o(center_credit_o[port]),
        .head_valid_o(center_head_valid[port]),
        .head_flit_o(center_head_flit[port]),
        .head_pop_i(center_pop[port])
    );

    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        center_head_target[port][vc] = hub_index(
          center_head_flit[port][vc].hdr.dst,
          center_head_flit[port][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W]
        );
        center_vc_request[port][vc] = center_head_valid[port][vc] &&
            intake_ready[center_head_target[port][vc]][vc];
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_vc_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(center_vc_request[port]),
        .grant_o(center_vc_grant[port]),
        .advance_i(center_won[port])
    );

    // grants select by AND-OR, so that no encoder sits between an arbiter and its mux
    always_comb begin
      center_target[port] = '0;
      center_chosen_flit[port] = '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (center_vc_grant[port][vc]) begin
          center_target[port] = center_target[port] | center_head_target[port][vc];
          center_chosen_flit[port] = center_chosen_flit[port] | center_head_flit[port][vc];
        end
      end
    end

    always_comb begin
      center_won[port] = 1'b0;
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        center_won[port] = center_won[port] | intake_grant[target][port];
      end
    end

    assign center_pop[port] = center_won[port] ? center_vc_grant[port] : '0;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      `CM_ASSERT_NEVER(center_in_not_hub, center_head_valid[port][vc] && !(ep_in_hub(
                       center_head_flit[port][vc].hdr.dst
                       ) && PRESENT[center_head_flit[port][vc].hdr.dst]))
    end
  end

  // hub endpoints out, each offers one class per cycle
  for (genvar source = 0; source < HUB_PORTS; source++) begin : g_source
    localparam int unsigned BANKSET = source / GROUP_SIZE;
    localparam logic SIDE = 1'((source % GROUP_SIZE) % MAX_LOCAL);
    localparam cm_ep_t SOURCE_EP = (source % GROUP_SIZE) < HUB_SUBBANKS ? ep_hub(
        cm_bankset_t'(BANKSET)
    ) : (source % GROUP_SIZE) == GROUP_LOCATOR ? ep_locator(
        cm_bankset_t'(BANKSET)
    ) : ep_migration(
        cm_bankset_t'(BANKSET)
    );

    // another group's endpoint is reached through its own center router
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        cm_ep_t dst;
        cm_router_t center;
        dst = source_flit[source][vc].hdr.dst;
        source_direct[source][vc] = ep_in_hub(dst) && hub_bankset(dst) == cm_bankset_t'(BANKSET);
        source_hub_target[source][vc] =
            hub_index(dst, source_flit[source][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W]);
        source_routed_flit[source][vc] = source_flit[source][vc];
        if (ep_in_hub(dst)) begin
          center = HUB_ROUTER[hub_bankset(dst)];
          source_routed_flit[source][vc].hdr.route = center;
        end else begin
          center = CENTER_OF[dst];
          source_routed_flit[source][vc].hdr.route = ROUTER_OF[dst];
        end
        source_center_target[source][vc] = {center_index(center), SIDE};
        source_request[source][vc] = source_valid[source][vc] && (source_direct[source][vc] ?
            intake_ready[source_hub_target[source][vc]][vc] :
            credit_available[source_center_target[source][vc]][vc]);
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(source_request[source]),
        .grant_o(source_grant[source]),
        .advance_i(source_won[source])
    );

    always_comb begin
      source_chosen_flit[source] = '0;
      chosen_direct[source] = 1'b0;
      chosen_hub_target[source] = '0;
      chosen_center_target[source] = '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (source_grant[source][vc]) begin
          source_chosen_flit[source] = source_chosen_flit[source] | source_routed_flit[source][vc];
          chosen_direct[source] = chosen_direct[source] | source_direct[source][vc];
          chosen_hub_target[source] = chosen_hub_target[source] | source_hub_target[source][vc];
          chosen_center_target[source] =
              chosen_center_target[source] | source_center_target[source][vc];
        end
      end
    end

    always_comb begin
      source_won[source] = chosen_direct[source] &&
          intake_grant[chosen_hub_target[source]][CENTER_PORTS+source%GROUP_SIZE];
      for (int unsigned port = 0; port < CENTER_PORTS; port++) begin
        if (port % MAX_LOCAL == 32'(SIDE) && inject_grant[port][source/MAX_LOCAL]) begin
          source_won[source] = 1'b1;
        end
      end
    end

    assign source_ready[source] = source_won[source] ? source_grant[source] : '0;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      cm_mesh_tx_check #(
          .PRESENT(PRESENT)
      ) u_tx_check (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .class_i(cm_class_e'(vc)),
          .source_i(SOURCE_EP),
          .valid_i(source_valid[source][vc]),
          .ready_i(source_ready[source][vc]),
          .flit_i(source_flit[source][vc])
      );
    end
  end

  // hub endpoint intake, one flit per cycle
  for (genvar target = 0; target < HUB_PORTS; target++) begin : g_intake
    localparam int unsigned BANKSET = target / GROUP_SIZE;
    localparam cm_ep_t TARGET_EP = (target % GROUP_SIZE) < HUB_SUBBANKS ? ep_hub(
        cm_bankset_t'(BANKSET)
    ) : (target % GROUP_SIZE) == GROUP_LOCATOR ? ep_locator(
        cm_bankset_t'(BANKSET)
    ) : ep_migration(
        cm_bankset_t'(BANKSET)
    );

    always_comb begin
      for (int unsigned port = 0; port < CENTER_PORTS; port++) begin
        intake_request[target][port] = center_vc_grant[port] != '0 &&
            center_target[port] == hub_index_t'(target);
      end
      for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
        intake_request[target][CENTER_PORTS+slot] =
            source_grant[BANKSET*GROUP_SIZE+slot] != '0 &&
            chosen_direct[BANKSET*GROUP_SIZE+slot] &&
            chosen_hub_target[BANKSET*GROUP_SIZE+slot] == hub_index_t'(target);
      end
    end

    cm_rr_arbiter #(
        .N(INTAKE_REQUESTERS)
    ) u_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(intake_request[target]),
        .grant_o(intake_grant[target]),
        .advance_i(1'b1)
    );

    always_comb begin
      intake_flit[target] = '0;
      for (int unsigned port = 0; port < CENTER_PORTS; port++) begin
        if (intake_grant[target][port]) begin
          intake_flit[target] = intake_flit[target] | center_chosen_flit[port];
        end
      end
      for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
        if (intake_grant[target][CENTER_PORTS+slot]) begin
          intake_flit[target] = intake_flit[target] | source_chosen_flit[BANKSET*GROUP_SIZE+slot];
        end
      end
    end

    assign intake_valid[target] = intake_grant[target] != '0;

    if (BANKSET < NUM_BANKSETS) begin : g_check
      `CM_ASSERT(hub_response_ready, live_q |-> intake_ready[target][CLASS_RSP])
    end
    if (target % GROUP_SIZE < HUB_SUBBANKS) begin : g_subbank_check
      `CM_ASSERT_NEVER(hub_rx_subbank, intake_valid[target] && 32'(addr_subbank(
                       intake_flit[target].hdr.addr, NUM_BANKSETS, BANK_KB)) != target % GROUP_SIZE)
    end
    `CM_ASSERT_NEVER(hub_rx_destination,
                     intake_valid[target] && intake_flit[target].hdr.dst != TARGET_EP)
    `CM_ASSERT_NEVER(hub_rx_not_ready,
                     intake_valid[target] && !intake_ready[target][intake_flit[target].hdr.cls])
  end

  // center ports out, into the center routers' local inputs
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center_out
    localparam int unsigned SIDE = port % MAX_LOCAL;

    logic [NUM_CLASSES-1:0] inject_class;

    for (genvar side_source = 0; side_source < SIDE_SOURCES; side_source++) begin : g_request
      localparam int unsigned SOURCE = side_source * MAX_LOCAL + SIDE;

      assign inject_request[port][side_source] = source_grant[SOURCE] != '0 &&
          !chosen_direct[SOURCE] && chosen_center_target[SOURCE] == center_port_t'(port);
    end

    cm_rr_arbiter #(
        .N(SIDE_SOURCES)
    ) u_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(inject_request[port]),
        .grant_o(inject_grant[port]),
        .advance_i(1'b1)
    );

    always_comb begin
      center_flit_o[port] = '0;
      inject_class = '0;
      for (int unsigned side_source = 0; side_source < SIDE_SOURCES; side_source++) begin
        if (inject_grant[port][side_source]) begin
          center_flit_o[port] = center_flit_o[port] |
              source_chosen_flit[side_source*MAX_LOCAL+SIDE];
          inject_class = inject_class | source_grant[side_source*MAX_LOCAL+SIDE];
        end
      end
    end

    assign center_valid_o[port] = inject_grant[port] != '0;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      logic [COUNT_W-1:0] credit_count;

      cm_credit_counter #(
          .CREDITS(VC_DEPTH),
          .MAX_RETURN(1)
      ) u_credit (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .take_i(center_valid_o[port] && inject_class[vc]),
          .return_i(center_credit_i[port][vc]),
          .available_o(credit_available[port][vc]),
          .count_o(credit_count)
      );

      `CM_ASSERT(switch_credit_range, 32'(credit_count) <= VC_DEPTH)
    end
  end

  `CM_ASSERT_INIT(switch_group_pairs, GROUP_SIZE % MAX_LOCAL == 0)

endmodule
