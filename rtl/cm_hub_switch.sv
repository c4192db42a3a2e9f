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

  // The locator sends on two sources, its request class on one and its snoop and response
  // classes on the other, so that it can move two flits in a cycle.
  localparam int unsigned SOURCE_REQUESTS = HUB_SUBBANKS;
  localparam int unsigned SOURCE_ANSWERS = HUB_SUBBANKS + 1;
  localparam int unsigned SOURCE_MIGRATION = HUB_SUBBANKS + 2;
  localparam int unsigned GROUP_SOURCES = HUB_SUBBANKS + 3;
  localparam int unsigned HUB_SOURCES = MAX_BANKSETS * GROUP_SOURCES;

  // hub intake: the center ports, then the turn registers of the own group
  localparam int unsigned INTAKE_REQUESTERS = CENTER_PORTS + GROUP_SOURCES;

  typedef logic [NUM_CLASSES-1:0] class_mask_t;
  typedef logic [GROUP_SIZE-1:0] slot_mask_t;
  typedef logic [HUB_PORTS-1:0] target_mask_t;
  typedef cm_endpoint_mask_t [CENTERS-1:0] cm_center_masks_t;

  localparam class_mask_t REQUEST_CLASSES = class_mask_t'(1) << CLASS_REQ;
  localparam class_mask_t ANSWER_CLASSES = ~REQUEST_CLASSES;

  // classes and center-port side of each source of a group
  function automatic class_mask_t source_classes(input int unsigned slot);
    class_mask_t classes;
    classes = '1;
    if (slot == SOURCE_REQUESTS) begin
      classes = REQUEST_CLASSES;
    end else if (slot == SOURCE_ANSWERS) begin
      classes = ANSWER_CLASSES;
    end
    return classes;
  endfunction

  function automatic int unsigned source_side(input int unsigned slot);
    int unsigned side;
    side = slot % MAX_LOCAL;
    if (slot == SOURCE_REQUESTS) begin
      side = 0;
    end else if (slot >= SOURCE_ANSWERS) begin
      side = 1;
    end
    return side;
  endfunction

  function automatic int unsigned side_count(input int unsigned side);
    int unsigned count;
    count = 0;
    for (int unsigned slot = 0; slot < GROUP_SOURCES; slot++) begin
      if (source_side(slot) == side) begin
        count++;
      end
    end
    return count * MAX_BANKSETS;
  endfunction

  // position of a source among the sources of its side, group by group
  function automatic int unsigned side_position(input int unsigned source);
    int unsigned position;
    position = 0;
    for (int unsigned index = 0; index < source; index++) begin
      if (source_side(index % GROUP_SOURCES) == source_side(source % GROUP_SOURCES)) begin
        position++;
      end
    end
    return position;
  endfunction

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

  function automatic slot_mask_t slot_decode(input cm_ep_t dst, input cm_subbank_t subbank);
    return slot_mask_t'(1) << group_slot(dst, subbank);
  endfunction

  // A snoop keeps only the fields that a router buffer stores, so the other fields of the class
  // choice and the turn register fold to zero.
  function automatic cm_flit_t class_flit(input cm_flit_t flit, input int unsigned vc);
    return (vc == 32'(CLASS_SNP)) ? snoop_unpack(snoop_pack(flit)) : flit;
  endfunction

  logic live_q;

  // the hub sources and targets, flattened by group
  class_mask_t source_valid[HUB_SOURCES];
  cm_flit_t source_flit[HUB_SOURCES][NUM_CLASSES];
  class_mask_t source_ready[HUB_SOURCES];
  class_mask_t intake_ready[HUB_PORTS];
  class_mask_t intake_ready_q[HUB_PORTS];
  target_mask_t ready_by_class_q[NUM_CLASSES];
  logic intake_valid[HUB_PORTS];
  cm_flit_t intake_flit[HUB_PORTS];

  // center ports into the hub, one class each per cycle
  class_mask_t center_head_valid[CENTER_PORTS];
  cm_flit_t center_head_flit[CENTER_PORTS][NUM_CLASSES];
  class_mask_t center_pop[CENTER_PORTS];
  class_mask_t center_class[CENTER_PORTS];
  target_mask_t center_target[CENTER_PORTS];
  cm_flit_t center_chosen_flit[CENTER_PORTS];
  logic center_taken[CENTER_PORTS];

  // hub sources out, one class each per cycle
  class_mask_t source_class[HUB_SOURCES];
  logic source_direct[HUB_SOURCES];
  slot_mask_t source_slot[HUB_SOURCES];
  logic [CENTERS-1:0] source_via[HUB_SOURCES];
  cm_flit_t source_chosen_flit[HUB_SOURCES];
  logic source_injected[HUB_SOURCES];

  // traffic that turns inside a hub group, one register per source
  logic turn_valid_q[HUB_SOURCES];
  cm_flit_t turn_flit_q[HUB_SOURCES];
  slot_mask_t turn_slot_q[HUB_SOURCES];
  class_mask_t turn_class_q[HUB_SOURCES];
  logic turn_load[HUB_SOURCES];
  logic turn_pop[HUB_SOURCES];

  logic [INTAKE_REQUESTERS-1:0] intake_grant[HUB_PORTS];
  logic intake_deliver[HUB_PORTS];
  class_mask_t credit_available[CENTER_PORTS];
  logic [HUB_SOURCES-1:0] inject_grant[CENTER_PORTS];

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
      end
      for (int unsigned slot = 0; slot < GROUP_SOURCES; slot++) begin
        source_valid[bankset*GROUP_SOURCES+slot] = '0;
      end
      for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
        source_flit[bankset*GROUP_SOURCES+slot] = hub_tx_flit_i[bankset][slot];
      end
      source_flit[bankset*GROUP_SOURCES+SOURCE_REQUESTS]  = locator_tx_flit_i[bankset];
      source_flit[bankset*GROUP_SOURCES+SOURCE_ANSWERS]   = locator_tx_flit_i[bankset];
      source_flit[bankset*GROUP_SOURCES+SOURCE_MIGRATION] = migration_tx_flit_i[bankset];
      if (bankset < NUM_BANKSETS && live_q) begin
        for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
          source_valid[bankset*GROUP_SOURCES+slot] = hub_tx_valid_i[bankset][slot];
        end
        source_valid[bankset*GROUP_SOURCES+SOURCE_REQUESTS] =
            locator_tx_valid_i[bankset] & REQUEST_CLASSES;
        source_valid[bankset*GROUP_SOURCES+SOURCE_ANSWERS] =
            locator_tx_valid_i[bankset] & ANSWER_CLASSES;
        source_valid[bankset*GROUP_SOURCES+SOURCE_MIGRATION] = migration_tx_valid_i[bankset];
      end
      if (bankset < NUM_BANKSETS) begin
        for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
          intake_ready[bankset*GROUP_SIZE+slot] = hub_rx_ready_i[bankset][slot];
        end
        intake_ready[bankset*GROUP_SIZE+GROUP_LOCATOR]   = locator_rx_ready_i[bankset];
        intake_ready[bankset*GROUP_SIZE+GROUP_MIGRATION] = migration_rx_ready_i[bankset];
      end
    end
  end

  always_comb begin
    for (int unsigned bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      for (int unsigned slot = 0; slot < HUB_SUBBANKS; slot++) begin
        hub_tx_ready_o[bankset][slot] = source_ready[bankset*GROUP_SOURCES+slot];
        hub_rx_valid_o[bankset][slot] = intake_valid[bankset*GROUP_SIZE+slot];
        hub_rx_flit_o[bankset][slot]  = intake_flit[bankset*GROUP_SIZE+slot];
      end
      locator_tx_ready_o[bankset] = source_ready[bankset*GROUP_SOURCES+SOURCE_REQUESTS] |
          source_ready[bankset*GROUP_SOURCES+SOURCE_ANSWERS];
      locator_rx_valid_o[bankset] = intake_valid[bankset*GROUP_SIZE+GROUP_LOCATOR];
      locator_rx_flit_o[bankset] = intake_flit[bankset*GROUP_SIZE+GROUP_LOCATOR];
      migration_tx_ready_o[bankset] = source_ready[bankset*GROUP_SOURCES+SOURCE_MIGRATION];
      migration_rx_valid_o[bankset] = intake_valid[bankset*GROUP_SIZE+GROUP_MIGRATION];
      migration_rx_flit_o[bankset] = intake_flit[bankset*GROUP_SIZE+GROUP_MIGRATION];
    end
  end

  // A source picks its class from the ready inputs of the previous cycle, which keeps the ready
  // inputs off the class choice and the intake arbiters. The intake still checks the present
  // ready input, so a class that stops being ready costs one idle cycle and never a lost flit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        intake_ready_q[target] <= '0;
      end
    end else begin
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        intake_ready_q[target] <= intake_ready[target];
      end
    end
  end

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        ready_by_class_q[vc][target] = intake_ready_q[target][vc];
      end
    end
  end

  // center ports in, decoded in the same cycle
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center_in
    target_mask_t head_target[NUM_CLASSES];
    class_mask_t eligible;
    class_mask_t select_class;
    cm_flit_t class_flits[NUM_CLASSES];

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

    // a class is offered only while its target was ready in the previous cycle
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        cm_ep_t dst;
        slot_mask_t slot;
        dst  = center_head_flit[port][vc].hdr.dst;
        slot = slot_decode(dst, center_head_flit[port][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W]);
        for (int unsigned target = 0; target < HUB_PORTS; target++) begin
          head_target[vc][target] = ep_in_hub(dst) &&
              hub_bankset(dst) == cm_bankset_t'(target / GROUP_SIZE) && slot[target%GROUP_SIZE];
        end
        eligible[vc] = center_head_valid[port][vc] &&
            (head_target[vc] & ready_by_class_q[vc]) != '0;
        class_flits[vc] = class_flit(center_head_flit[port][vc], vc);
      end
    end

    // Every arbiter whose grant selects a flit has a second copy with the same requests, whose
    // grant drives only the selection. The control signals then do not wait behind the buffer
    // tree that spreads a grant over every bit of the flit.
    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(eligible),
        .grant_o(center_class[port]),
        .advance_i(center_taken[port])
    );

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_select_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(eligible),
        .grant_o(select_class),
        .advance_i(center_taken[port])
    );

    cm_flit_select #(
        .N(NUM_CLASSES)
    ) u_class_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(select_class),
        .flit_i(class_flits),
        .flit_o(center_chosen_flit[port])
    );

    always_comb begin
      center_target[port] = '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (center_class[port][vc]) begin
          center_target[port] = center_target[port] | head_target[vc];
        end
      end
      center_taken[port] = 1'b0;
      for (int unsigned target = 0; target < HUB_PORTS; target++) begin
        center_taken[port] = center_taken[port] |
            (intake_grant[target][port] && intake_deliver[target]);
      end
    end

    assign center_pop[port] = center_taken[port] ? center_class[port] : '0;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      `CM_ASSERT_NEVER(center_in_not_hub, center_head_valid[port][vc] && !(ep_in_hub(
                       center_head_flit[port][vc].hdr.dst
                       ) && PRESENT[center_head_flit[port][vc].hdr.dst]))
      `CM_ASSERT(center_in_one_target, center_head_valid[port][vc] |-> $onehot(head_target[vc]))
    end

    `CM_ASSERT_ONEHOT0(center_in_chosen_target, center_target[port])
    `CM_ASSERT(center_in_copies_agree, select_class == center_class[port])
    `CM_ASSERT(center_in_taken_chosen, center_taken[port] |-> center_class[port] != '0)
  end

  // hub sources out
  for (genvar source = 0; source < HUB_SOURCES; source++) begin : g_source
    localparam int unsigned BANKSET = source / GROUP_SOURCES;
    localparam int unsigned SLOT = source % GROUP_SOURCES;
    localparam int unsigned SIDE = source_side(SLOT);
    localparam class_mask_t CLASSES = source_classes(SLOT);
    localparam cm_ep_t SOURCE_EP = SLOT < HUB_SUBBANKS ? ep_hub(
        cm_bankset_t'(BANKSET)
    ) : SLOT == SOURCE_MIGRATION ? ep_migration(
        cm_bankset_t'(BANKSET)
    ) : ep_locator(
        cm_bankset_t'(BANKSET)
    );

    // Another group's endpoint is reached through its own center router. An endpoint of the own
    // group is reached through the turn register.
    localparam cm_endpoint_mask_t OWN_GROUP = group_mask(cm_bankset_t'(BANKSET));
    localparam cm_center_masks_t VIA_CENTER = center_masks(CENTER_OF, cm_bankset_t'(BANKSET));

    localparam cm_ep_t OWN_HUB = ep_hub(cm_bankset_t'(BANKSET));
    localparam cm_ep_t OWN_LOCATOR = ep_locator(cm_bankset_t'(BANKSET));
    localparam cm_ep_t OWN_MIGRATION = ep_migration(cm_bankset_t'(BANKSET));

    logic [NUM_CLASSES-1:0] direct;
    slot_mask_t slot[NUM_CLASSES];
    logic [CENTERS-1:0] via[NUM_CLASSES];
    cm_flit_t routed_flit[NUM_CLASSES];
    class_mask_t eligible;
    class_mask_t select_class;
    class_mask_t refill_request;
    class_mask_t refill_pick;
    class_mask_t refill_class;
    class_mask_t moving_class;
    slot_mask_t target_ready[NUM_CLASSES];
    slot_mask_t own_ready[NUM_CLASSES];
    logic [CENTERS-1:0] center_credit[NUM_CLASSES];
    cm_endpoint_mask_t open_to[NUM_CLASSES];
    logic [HUB_SUBBANKS-1:0] subbank_open[NUM_CLASSES];

    // destinations that can take each class at once
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        for (int unsigned target = 0; target < GROUP_SIZE; target++) begin
          target_ready[vc][target] = intake_ready_q[BANKSET*GROUP_SIZE+target][vc];
          own_ready[vc][target] = !turn_valid_q[source] && target_ready[vc][target];
        end
        open_to[vc] = '0;
        for (int unsigned center = 0; center < CENTERS; center++) begin
          center_credit[vc][center] = credit_available[center*MAX_LOCAL+SIDE][vc];
          if (center_credit[vc][center]) begin
            open_to[vc] = open_to[vc] | VIA_CENTER[center];
          end
        end
        open_to[vc][OWN_LOCATOR] = own_ready[vc][GROUP_LOCATOR];
        open_to[vc][OWN_MIGRATION] = own_ready[vc][GROUP_MIGRATION];
        subbank_open[vc] = own_ready[vc][HUB_SUBBANKS-1:0];
      end
    end

    // A class is offered only when it can move at once: a credit at its center port, or an empty
    // turn register and a target that was ready. So the class that is chosen waits at most for
    // the round-robin of its port or target, and never behind a class that is held. The
    // destination only selects a bit of the open mask, because it arrives late in the cycle.
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        cm_ep_t dst;
        cm_subbank_t subbank;
        dst = source_flit[source][vc].hdr.dst;
        subbank = source_flit[source][vc].hdr.addr[SUBBANK_LSB+:SUBBANK_W];
        direct[vc] = OWN_GROUP[dst];
        slot[vc] = slot_decode(dst, subbank);
        for (int unsigned center = 0; center < CENTERS; center++) begin
          via[vc][center] = VIA_CENTER[center][dst];
        end
        routed_flit[vc] = source_flit[source][vc];
        routed_flit[vc].hdr.route = ep_in_hub(dst) ? HUB_ROUTER[hub_bankset(dst)] : ROUTER_OF[dst];
        routed_flit[vc] = class_flit(routed_flit[vc], vc);
        eligible[vc] = source_valid[source][vc] &&
            (open_to[vc][dst] || (dst == OWN_HUB && subbank_open[vc][subbank]));
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(eligible),
        .grant_o(source_class[source]),
        .advance_i(source_ready[source] != '0)
    );

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_class_select_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(eligible),
        .grant_o(select_class),
        .advance_i(source_ready[source] != '0)
    );

    always_comb begin
      turn_pop[source] = 1'b0;
      for (int unsigned target = 0; target < GROUP_SIZE; target++) begin
        turn_pop[source] = turn_pop[source] |
            (intake_grant[BANKSET*GROUP_SIZE+target][CENTER_PORTS+SLOT] &&
             intake_deliver[BANKSET*GROUP_SIZE+target]);
      end
    end

    // A full turn register that empties in this cycle takes the next flit for the own group at
    // once, when the source has chosen no other class. The pop is decided late by the intake
    // arbiters, so the refill class is picked without it and neither choice waits for it.
    always_comb begin
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        refill_request[vc] = source_valid[source][vc] && direct[vc] &&
            (slot[vc] & target_ready[vc]) != '0 && turn_valid_q[source] &&
            source_class[source] == '0;
      end
    end

    cm_rr_arbiter #(
        .N(NUM_CLASSES)
    ) u_refill_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(refill_request),
        .grant_o(refill_pick),
        .advance_i(turn_pop[source])
    );

    assign refill_class = turn_pop[source] ? refill_pick : '0;

    // The flit, slot and class of a refill are selected without the pop, because the turn
    // register takes them only when it loads. The pop then reaches only the load and the ready.
    assign moving_class = source_class[source] | refill_pick;

    cm_flit_select #(
        .N(NUM_CLASSES)
    ) u_class_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(select_class | refill_pick),
        .flit_i(routed_flit),
        .flit_o(source_chosen_flit[source])
    );

    always_comb begin
      source_direct[source] = 1'b0;
      source_slot[source] = '0;
      source_via[source] = '0;
      for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
        if (source_class[source][vc]) begin
          source_direct[source] = source_direct[source] | direct[vc];
          source_via[source] = source_via[source] | via[vc];
        end
        if (moving_class[vc]) begin
          source_slot[source] = source_slot[source] | slot[vc];
        end
      end
      source_injected[source] = 1'b0;
      for (int unsigned center = 0; center < CENTERS; center++) begin
        source_injected[source] = source_injected[source] |
            inject_grant[center*MAX_LOCAL+SIDE][source];
      end
      turn_load[source] = (source_class[source] != '0 && source_direct[source]) ||
          refill_class != '0;
    end

    assign source_ready[source] = ((source_class[source] != '0 && source_direct[source]) ||
                                   source_injected[source]) ? source_class[source] : refill_class;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_valid_q[source] <= 1'b0;
      end else if (turn_load[source] || turn_pop[source]) begin
        turn_valid_q[source] <= turn_load[source];
      end
    end

    always_ff @(posedge clk_i) begin
      if (turn_load[source]) begin
        turn_flit_q[source]  <= source_chosen_flit[source];
        turn_slot_q[source]  <= source_slot[source];
        turn_class_q[source] <= moving_class;
      end
    end

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_class
      if (CLASSES[vc]) begin : g_check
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

      if (vc == int'(CLASS_SNP)) begin : g_snoop
        `CM_ASSERT(source_snoop_fields,
                   source_valid[source][vc] |-> class_flit(
                       source_flit[source][vc], vc
                   ) == source_flit[source][vc])
      end

      // a destination outside the group names exactly one center router
      `CM_ASSERT(source_one_center, source_valid[source][vc] && !direct[vc] |-> $onehot(via[vc]))

      `CM_ASSERT(source_open_mask,
                 source_valid[source][vc] |-> eligible[vc] == (direct[vc] ?
                     (slot[vc] & own_ready[vc]) != '0 : (via[vc] & center_credit[vc]) != '0))
    end

    `CM_ASSERT_ONEHOT0(source_one_class, source_ready[source])
    `CM_ASSERT_NEVER(source_ready_idle, (source_ready[source] & ~source_valid[source]) != '0)
    `CM_ASSERT_NEVER(source_twice, turn_load[source] && source_injected[source])
    `CM_ASSERT_NEVER(turn_overwrite, turn_load[source] && turn_valid_q[source] && !turn_pop[source])
    `CM_ASSERT_NEVER(refill_alone, refill_class != '0 && source_class[source] != '0)
    `CM_ASSERT(source_copies_agree, select_class == source_class[source])
    `CM_ASSERT_NEVER(turn_pop_empty, turn_pop[source] && !turn_valid_q[source])
    `CM_ASSERT(turn_one_target, turn_valid_q[source] |-> $onehot(turn_slot_q[source]))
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

    logic [INTAKE_REQUESTERS-1:0] request;
    logic [INTAKE_REQUESTERS-1:0] ready_now;
    logic [INTAKE_REQUESTERS-1:0] select_grant;
    cm_flit_t requester_flit[INTAKE_REQUESTERS];

    // The choice does not wait for the ready input, which only lets the chosen flit through.
    always_comb begin
      for (int unsigned port = 0; port < CENTER_PORTS; port++) begin
        request[port] = center_target[port][target];
        ready_now[port] = (center_class[port] & intake_ready[target]) != '0;
        requester_flit[port] = center_chosen_flit[port];
      end
      for (int unsigned slot = 0; slot < GROUP_SOURCES; slot++) begin
        request[CENTER_PORTS+slot] = turn_valid_q[BANKSET*GROUP_SOURCES+slot] &&
            turn_slot_q[BANKSET*GROUP_SOURCES+slot][SLOT] &&
            (turn_class_q[BANKSET*GROUP_SOURCES+slot] & intake_ready_q[target]) != '0;
        ready_now[CENTER_PORTS+slot] =
            (turn_class_q[BANKSET*GROUP_SOURCES+slot] & intake_ready[target]) != '0;
        requester_flit[CENTER_PORTS+slot] = turn_flit_q[BANKSET*GROUP_SOURCES+slot];
      end
    end

    cm_rr_arbiter #(
        .N(INTAKE_REQUESTERS)
    ) u_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .grant_o(intake_grant[target]),
        .advance_i(intake_deliver[target])
    );

    cm_rr_arbiter #(
        .N(INTAKE_REQUESTERS)
    ) u_select_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .grant_o(select_grant),
        .advance_i(intake_deliver[target])
    );

    cm_flit_select #(
        .N(INTAKE_REQUESTERS)
    ) u_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(select_grant),
        .flit_i(requester_flit),
        .flit_o(intake_flit[target])
    );

    assign intake_deliver[target] = (intake_grant[target] & ready_now) != '0;
    assign intake_valid[target]   = intake_deliver[target];

    if (BANKSET < NUM_BANKSETS) begin : g_check
      `CM_ASSERT(hub_response_ready, live_q |-> intake_ready[target][CLASS_RSP])
    end
    if (SLOT < HUB_SUBBANKS) begin : g_subbank_check
      `CM_ASSERT_NEVER(hub_rx_subbank, intake_valid[target] && 32'(addr_subbank(
                       intake_flit[target].hdr.addr, NUM_BANKSETS, BANK_KB)) != SLOT)
    end
    `CM_ASSERT(intake_copies_agree, select_grant == intake_grant[target])
    `CM_ASSERT_NEVER(hub_rx_destination,
                     intake_valid[target] && intake_flit[target].hdr.dst != TARGET_EP)
    `CM_ASSERT_NEVER(hub_rx_not_ready,
                     intake_valid[target] && !intake_ready[target][intake_flit[target].hdr.cls])
  end

  // center ports out, into the center routers' local inputs
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center_out
    localparam int unsigned CENTER = port / MAX_LOCAL;
    localparam int unsigned SIDE = port % MAX_LOCAL;
    localparam int unsigned MEMBERS = side_count(SIDE);

    logic [MEMBERS-1:0] request;
    logic [MEMBERS-1:0] grant;
    logic [MEMBERS-1:0] select_grant;
    cm_flit_t requester_flit[MEMBERS];
    class_mask_t requester_class[MEMBERS];
    class_mask_t take;
    cm_flit_t chosen_flit;
    logic out_valid_q;
    cm_flit_t out_flit_q;

    // the credits are registered and already checked by the class choice of every source
    for (genvar source = 0; source < HUB_SOURCES; source++) begin : g_member
      localparam int unsigned MEMBER = side_position(source);

      if (source_side(source % GROUP_SOURCES) == SIDE) begin : g_side
        assign request[MEMBER] = source_via[source][CENTER];
        assign requester_flit[MEMBER] = source_chosen_flit[source];
        assign requester_class[MEMBER] = source_class[source];
        assign inject_grant[port][source] = grant[MEMBER];
      end else begin : g_other
        assign inject_grant[port][source] = 1'b0;
      end
    end

    always_comb begin
      take = '0;
      for (int unsigned member = 0; member < MEMBERS; member++) begin
        if (grant[member]) begin
          take = take | requester_class[member];
        end
      end
    end

    cm_rr_arbiter #(
        .N(MEMBERS)
    ) u_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .grant_o(grant),
        .advance_i(1'b1)
    );

    cm_rr_arbiter #(
        .N(MEMBERS)
    ) u_select_arbiter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .grant_o(select_grant),
        .advance_i(1'b1)
    );

    cm_flit_select #(
        .N(MEMBERS)
    ) u_select (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(select_grant),
        .flit_i(requester_flit),
        .flit_o(chosen_flit)
    );

    // The chosen flit is registered before the center router, because the choice starts from
    // the destination of a source flit, which arrives late. The credit is taken at the choice.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= grant != '0;
      end
    end

    always_ff @(posedge clk_i) begin
      out_flit_q <= chosen_flit;
    end

    assign center_valid_o[port] = out_valid_q;
    assign center_flit_o[port]  = out_flit_q;

    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_credit
      logic [COUNT_W-1:0] credit_count;

      cm_credit_counter #(
          .CREDITS(VC_DEPTH),
          .MAX_RETURN(1)
      ) u_credit (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .take_i(take[vc]),
          .return_i(center_credit_i[port][vc]),
          .available_o(credit_available[port][vc]),
          .count_o(credit_count)
      );

      `CM_ASSERT(switch_credit_range, 32'(credit_count) <= VC_DEPTH)
      `CM_ASSERT_NEVER(switch_credit_taken_empty, take[vc] && !credit_available[port][vc])
    end

    `CM_ASSERT(center_out_copies_agree, select_grant == grant)
    `CM_ASSERT(center_out_class_matches,
               grant != '0 |-> take == class_mask_t'(1) << chosen_flit.hdr.cls)
  end

endmodule
