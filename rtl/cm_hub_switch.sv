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

  localparam int unsigned SUBBANK_LSB = bankset_field_w(NUM_BANKSETS);
  localparam cm_router_table_t ROUTER_OF = router_table(NUM_CORES);
  localparam cm_router_table_t CENTER_OF = center_table(NUM_CORES);
  localparam cm_endpoint_mask_t PRESENT = present_table(NUM_CORES, NUM_BANKSETS);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  // hub intake of one class: the center ports, then the turn registers of the own group
  localparam int unsigned INTAKE_REQUESTERS = CENTER_PORTS + GROUP_SIZE;

  // center injection of one class: the endpoints on the same side, which alternates through
  // every group
  localparam int unsigned SIDE_SOURCES = HUB_PORTS / MAX_LOCAL;

  typedef cm_endpoint_mask_t [CENTERS-1:0] cm_center_masks_t;

  // The destinations that a source reaches through each center router, and those of its own
  // group, are constant masks, so that a destination selects one bit instead of passing a table
  // lookup and a compare.
  function automatic cm_center_masks_t center_masks(input cm_router_table_t center_of,
                                                    input cm_bankset_t bankset);
    cm_center_masks_t masks;
    masks = '0;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      if (ep_in_hub(cm_ep_t'(ep))) begin
        if (hub_bankset(cm_ep_t'(ep)) != bankset) begin
          masks[center_index(HUB_ROUTER[hub_bankset(cm_ep_t'(ep))])][ep] = 1'b1;
        end
      end else begin
        masks[center_index(center_of[ep])][ep] = 1'b1;
      end
    end
    return masks;
  endfunction

  function automatic cm_endpoint_mask_t group_mask(input cm_bankset_t bankset);
    cm_endpoint_mask_t mask;
    mask = '0;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      mask[ep] = ep_in_hub(cm_ep_t'(ep)) && hub_bankset(cm_ep_t'(ep)) == bankset;
    end
    return mask;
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

  // hub endpoints out
  logic [NUM_CLASSES-1:0] source_direct[HUB_PORTS];
  cm_group_slot_t source_slot[HUB_PORTS][NUM_CLASSES];
  logic [CENTERS-1:0] source_via[HUB_PORTS][NUM_CLASSES];
  cm_flit_t source_routed_flit[HUB_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] source_injected[HUB_PORTS];

  // traffic that turns inside a hub group, one register per endpoint and class
  logic [NUM_CLASSES-1:0] turn_valid_q[HUB_PORTS];
  logic [NUM_CLASSES-1:0] turn_valid_d[HUB_PORTS];
  cm_flit_t turn_flit_q[HUB_PORTS][NUM_CLASSES];
  cm_group_slot_t turn_slot_q[HUB_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] turn_load[HUB_PORTS];
  logic [NUM_CLASSES-1:0] turn_pop[HUB_PORTS];

  // intake: one choice per class, then one class
  logic [INTAKE_REQUESTERS-1:0] intake_request[HUB_PORTS][NUM_CLASSES];
  logic [INTAKE_REQUESTERS-1:0] intake_grant[HUB_PORTS][NUM_CLASSES];
  cm_flit_t intake_class_flit[HUB_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] intake_class_request[HUB_PORTS];
  logic [NUM_CLASSES-1:0] intake_class_grant[HUB_PORTS];

  // injection: one choice per class, then one class
  logic [SIDE_SOURCES-1:0] inject_request[CENTER_PORTS][NUM_CLASSES];
  logic [SIDE_SOURCES-1:0] inject_grant[CENTER_PORTS][NUM_CLASSES];
  cm_flit_t inject_class_flit[CENTER_PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] inject_class_request[CENTER_PORTS];
  logic [NUM_CLASSES-1:0] inject_class_grant[CENTER_PORTS];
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

    // Every class is offered to its target on its own, so a port can lose one class to another
    // port and send a second class in the same cycle. Each class head names one target.
    always_comb begin
      center_pop[port] = '0;
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          center_pop[port][vc] = center_pop[port][vc] |
              (intake_grant[target][vc][port] && intake_class_grant[target][vc]);
        end
      end
    end

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      `CM_ASSERT_NEVER(center_in_not_hub, center_head_valid[port][vc] && !(ep_in_hub(
                       center_head_flit[port][vc].hdr.dst
                       ) && PRESENT[center_head_flit[port][vc].hdr.dst]))
    end
  end

  // hub endpoints out, every class on its own
  for (genvar source = 0; source < HUB_PORTS; source++) begin : g_source
    localparam int unsigned BANKSET = source / GROUP_SIZE;
    localparam int unsigned SIDE = (source % GROUP_SIZE) % MAX_LOCAL;
    localparam cm_ep_t SOURCE_EP = (source % GROUP_SIZE) < HUB_SUBBANKS ? ep_hub(
        cm_bankset_t'(BANKSET)
    ) : (source % GROUP_SIZE) == GROUP_LOCATOR ? ep_locator(
        cm_bankset_t'(BANKSET)
    ) : ep_migration(
        cm_bankset_t'(BANKSET)
    );

    // Another group's endpoint is reached through its own center router. An endpoint of the own
    // group is reached through the turn register.
    localparam cm_endpoint_mask_t OWN_GROUP = group_mask(cm_bankset_t'(BANKSET));
    localparam cm_center_masks_t VIA_CENTER = center_masks(CENTER_OF, cm_bankset_t'(BANKSET));

    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        cm_ep_t dst;
        dst = source_flit[source][vc].hdr.dst;
        source_direct[source][vc] = OWN_GROUP[dst];
        for (int unsigned center = 0; center < CENTERS; center++) begin
          source_via[source][vc][center] = VIA_CENTER[center][dst];
        end
        source_slot[source][vc] =
            group_slot(dst, source_flit[source][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W]);
        source_routed_flit[source][vc] = source_flit[source][vc];
        source_routed_flit[source][vc].hdr.route = ep_in_hub(dst) ? HUB_ROUTER[hub_bankset(dst)] :
            ROUTER_OF[dst];
      end
    end

    // the turn register is written when it empties in the same cycle, so a stream keeps its rate
    always_comb begin
      source_injected[source] = '0;
      for (int unsigned center = 0; center < CENTERS; center++) begin
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          source_injected[source][vc] = source_injected[source][vc] |
              (inject_grant[center*MAX_LOCAL+SIDE][vc][source/MAX_LOCAL] &&
               inject_class_grant[center*MAX_LOCAL+SIDE][vc]);
        end
      end
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        turn_pop[source][vc] = 1'b0;
        for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
          turn_pop[source][vc] = turn_pop[source][vc] |
              (intake_grant[BANKSET*GROUP_SIZE+slot][vc][CENTER_PORTS+source%GROUP_SIZE] &&
               intake_class_grant[BANKSET*GROUP_SIZE+slot][vc]);
        end
      end
      turn_load[source] = source_valid[source] & source_direct[source] &
          (~turn_valid_q[source] | turn_pop[source]);
      turn_valid_d[source] = (turn_valid_q[source] & ~turn_pop[source]) | turn_load[source];
    end

    assign source_ready[source] = turn_load[source] | source_injected[source];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_valid_q[source] <= '0;
      end else begin
        turn_valid_q[source] <= turn_valid_d[source];
      end
    end

    // A snoop keeps only the fields that a router buffer stores, as in the mesh.
    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_turn
      cm_flit_t stored_flit;

      if (vc == int'(CLASS_SNP)) begin : g_snoop
        assign stored_flit = snoop_unpack(snoop_pack(source_routed_flit[source][vc]));

        `CM_ASSERT(turn_snoop_fields,
                   turn_load[source][vc] |-> stored_flit == source_routed_flit[source][vc])
      end else begin : g_full
        assign stored_flit = source_routed_flit[source][vc];
      end

      always_ff @(posedge clk_i) begin
        if (turn_load[source][vc]) begin
          turn_flit_q[source][vc] <= stored_flit;
          turn_slot_q[source][vc] <= source_slot[source][vc];
        end
      end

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

    `CM_ASSERT_NEVER(turn_pop_empty, (turn_pop[source] & ~turn_valid_q[source]) != '0)
    `CM_ASSERT_NEVER(source_twice, (turn_load[source] & source_injected[source]) != '0)
    `CM_ASSERT_NEVER(source_ready_idle, (source_ready[source] & ~source_valid[source]) != '0)
  end

  // hub endpoint intake, one flit per cycle
  for (genvar target = 0; target < HUB_PORTS; target++) begin : g_intake
    localparam int unsigned BANKSET = target / GROUP_SIZE;
    localparam int unsigned SLOT = target % GROUP_SIZE;
    localparam cm_ep_t TARGET_EP = SLOT < HUB_SUBBANKS ? ep_hub(
        cm_bankset_t'(BANKSET)
    ) : SLOT == GROUP_LOCATOR ? ep_locator(
        cm_bankset_t'(BANKSET)
    ) : ep_migration(
        cm_bankset_t'(BANKSET)
    );

    // The choice within a class does not wait for the ready input, which only picks the class.
    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      cm_flit_t requester_flit[INTAKE_REQUESTERS];

      always_comb begin
        for (int unsigned port = 0; port < CENTER_PORTS; port++) begin
          intake_request[target][vc][port] = center_head_valid[port][vc] &&
              center_head_flit[port][vc].hdr.dst == TARGET_EP && (SLOT >= HUB_SUBBANKS ||
               center_head_flit[port][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W] == cm_subbank_t'(SLOT));
          requester_flit[port] = center_head_flit[port][vc];
        end
        for (int unsigned slot = 0; slot < GROUP_SIZE; slot++) begin
          intake_request[target][vc][CENTER_PORTS+slot] =
              turn_valid_q[BANKSET*GROUP_SIZE+slot][vc] &&
              turn_slot_q[BANKSET*GROUP_SIZE+slot][vc] == cm_group_slot_t'(SLOT);
          requester_flit[CENTER_PORTS+slot] = turn_flit_q[BANKSET*GROUP_SIZE+slot][vc];
        end
      end

      cm_rr_arbiter #(
          .N(INTAKE_REQUESTERS)
      ) u_arbiter (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .request_i(intake_request[target][vc]),
          .grant_o(intake_grant[target][vc]),
          .advance_i(intake_class_grant[target][vc])
      );

      cm_flit_select #(
          .N(INTAKE_REQUESTERS)
      ) u_select (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .select_i(intake_grant[target][vc]),
          .flit_i(requester_flit),
          .flit_o(intake_class_flit[target][vc])
      );

      assign intake_class_request[target][vc] = intake_request[target][vc] != '0 &&
          intake_ready[target][vc];
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(intake_class_request[target]),
        .grant_o(intake_class_grant[target]),
        .advance_i(1'b1)
    );

    cm_flit_select #(
        .N(NUM_CLASSES)
    ) u_class_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(intake_class_grant[target]),
        .flit_i(intake_class_flit[target]),
        .flit_o(intake_flit[target])
    );

    assign intake_valid[target] = intake_class_grant[target] != '0;

    if (BANKSET < NUM_BANKSETS) begin : g_check
      `CM_ASSERT(hub_response_ready, live_q |-> intake_ready[target][CLASS_RSP])
    end
    if (SLOT < HUB_SUBBANKS) begin : g_subbank_check
      `CM_ASSERT_NEVER(hub_rx_subbank, intake_valid[target] && 32'(addr_subbank(
                       intake_flit[target].hdr.addr, NUM_BANKSETS, BANK_KB)) != SLOT)
    end
    `CM_ASSERT_NEVER(hub_rx_destination,
                     intake_valid[target] && intake_flit[target].hdr.dst != TARGET_EP)
    `CM_ASSERT_NEVER(hub_rx_not_ready,
                     intake_valid[target] && !intake_ready[target][intake_flit[target].hdr.cls])
  end

  // center ports out, into the center routers' local inputs
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center_out
    localparam int unsigned CENTER = port / MAX_LOCAL;
    localparam int unsigned SIDE = port % MAX_LOCAL;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      cm_flit_t requester_flit[SIDE_SOURCES];
      logic [COUNT_W-1:0] credit_count;

      // the credits are registered, so the choice waits only for the source flits
      always_comb begin
        for (int unsigned side_source = 0; side_source < SIDE_SOURCES; side_source++) begin
          inject_request[port][vc][side_source] =
              source_valid[side_source*MAX_LOCAL+SIDE][vc] &&
              source_via[side_source*MAX_LOCAL+SIDE][vc][CENTER] && credit_available[port][vc];
          requester_flit[side_source] = source_routed_flit[side_source*MAX_LOCAL+SIDE][vc];
        end
      end

      cm_rr_arbiter #(
          .N(SIDE_SOURCES)
      ) u_arbiter (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .request_i(inject_request[port][vc]),
          .grant_o(inject_grant[port][vc]),
          .advance_i(inject_class_grant[port][vc])
      );

      cm_flit_select #(
          .N(SIDE_SOURCES)
      ) u_select (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .select_i(inject_grant[port][vc]),
          .flit_i(requester_flit),
          .flit_o(inject_class_flit[port][vc])
      );

      assign inject_class_request[port][vc] = inject_request[port][vc] != '0;

      cm_credit_counter #(
          .CREDITS(VC_DEPTH),
          .MAX_RETURN(1)
      ) u_credit (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .take_i(inject_class_grant[port][vc]),
          .return_i(center_credit_i[port][vc]),
          .available_o(credit_available[port][vc]),
          .count_o(credit_count)
      );

      `CM_ASSERT(switch_credit_range, 32'(credit_count) <= VC_DEPTH)
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(inject_class_request[port]),
        .grant_o(inject_class_grant[port]),
        .advance_i(1'b1)
    );

    cm_flit_select #(
        .N(NUM_CLASSES)
    ) u_class_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(inject_class_grant[port]),
        .flit_i(inject_class_flit[port]),
        .flit_o(center_flit_o[port])
    );

    assign center_valid_o[port] = inject_class_grant[port] != '0;
  end

  `CM_ASSERT_INIT(switch_group_pairs, GROUP_SIZE % MAX_LOCAL == 0)

endmodule
