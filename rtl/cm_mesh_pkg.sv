package cm_mesh_pkg;

  import cm_pkg::*;

  // router ports, north is y - 1 and east is x + 1
  localparam int unsigned DIRECTIONS = 4;
  localparam int unsigned PORT_NORTH = 0;
  localparam int unsigned PORT_EAST = 1;
  localparam int unsigned PORT_SOUTH = 2;
  localparam int unsigned PORT_WEST = 3;
  localparam int unsigned PORT_LOCAL = 4;
  localparam int unsigned MAX_LOCAL = 2;
  localparam int unsigned MAX_PORTS = DIRECTIONS + MAX_LOCAL;
  localparam int unsigned COORD_W = 2;

  // center routers in switch order
  localparam int unsigned CENTERS = 4;
  localparam int unsigned CENTER_PORTS = CENTERS * MAX_LOCAL;
  localparam cm_router_t [CENTERS-1:0] CENTER_ROUTER = {4'd10, 4'd9, 4'd6, 4'd5};

  // every bankset has a group of hub endpoints: sub-banks, then locator, then migration engine
  localparam int unsigned GROUP_LOCATOR = HUB_SUBBANKS;
  localparam int unsigned GROUP_MIGRATION = HUB_SUBBANKS + 1;
  localparam int unsigned GROUP_SIZE = HUB_SUBBANKS + 2;
  localparam int unsigned HUB_PORTS = MAX_BANKSETS * GROUP_SIZE;

  localparam int unsigned ENDPOINTS = 1 << EP_W;

  typedef logic [$clog2(CENTERS)-1:0] cm_center_t;
  typedef cm_router_t [ENDPOINTS-1:0] cm_router_table_t;
  typedef logic [ENDPOINTS-1:0] cm_endpoint_mask_t;
  typedef logic [$clog2(GROUP_SIZE)-1:0] cm_group_slot_t;

  function automatic cm_center_t center_index(input cm_router_t router);
    cm_center_t index;
    case (router)
      CENTER_ROUTER[0]: index = 2'd0;
      CENTER_ROUTER[1]: index = 2'd1;
      CENTER_ROUTER[2]: index = 2'd2;
      default: index = 2'd3;
    endcase
    return index;
  endfunction

  function automatic logic is_center(input cm_router_t router);
    return router == 4'd5 || router == 4'd6 || router == 4'd9 || router == 4'd10;
  endfunction

  // hub, locator and migration bases are multiples of four
  function automatic cm_bankset_t hub_bankset(input cm_ep_t ep);
    return BANKSET_W'(ep - EP_HUB_BASE);
  endfunction

  // A router with two local ports picks one from the source alone, so that every flow keeps one
  // path and stays in order. The side of a core's adapter and yard banks comes from these
  // tables. With eight cores the two cores of a center router take different sides. With four
  // cores a center router has one core, whose adapter and yard banks take different sides, and
  // the yard sides alternate by core so that each memory corner port carries two cores' yards.
  localparam logic [MAX_CORES-1:0] CORE_SIDE = 8'b1010_1010;
  localparam logic [3:0] ADAPTER_SIDE_FOUR = 4'b1010;
  localparam logic [3:0] YARD_SIDE_FOUR = 4'b0101;

  // hub endpoints by the upper bankset bit, so that the two banksets of a memory port differ
  function automatic logic endpoint_side(input cm_ep_t ep, input int unsigned num_cores);
    cm_core_t core;
    logic side;
    core = ep_owner_core(ep);
    side = 1'b1;
    if (ep_is_core(ep)) begin
      side = (num_cores == 4) ? ADAPTER_SIDE_FOUR[core[1:0]] : CORE_SIDE[core];
    end else if (ep_is_yard(ep)) begin
      side = (num_cores == 4) ? YARD_SIDE_FOUR[core[1:0]] : CORE_SIDE[core];
    end else if (ep_in_hub(ep)) begin
      side = hub_bankset(ep) >= cm_bankset_t'(2);
    end else if (ep_is_mem(ep)) begin
      side = ep[0];
    end
    return side;
  endfunction

  function automatic cm_endpoint_mask_t side_table(input int unsigned num_cores);
    cm_endpoint_mask_t table_out;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      table_out[ep] = endpoint_side(cm_ep_t'(ep), num_cores);
    end
    return table_out;
  endfunction

  // node map as constant tables indexed by endpoint
  function automatic cm_router_table_t router_table(input int unsigned num_cores);
    cm_router_table_t table_out;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      table_out[ep] = ep_router(cm_ep_t'(ep), num_cores);
    end
    return table_out;
  endfunction

  function automatic cm_router_table_t center_table(input int unsigned num_cores);
    cm_router_table_t table_out;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      table_out[ep] = ep_center(cm_ep_t'(ep), num_cores);
    end
    return table_out;
  endfunction

  // position of a hub endpoint inside its group, the sub-bank taken from the line address
  function automatic cm_group_slot_t group_slot(input cm_ep_t dst, input cm_subbank_t subbank);
    cm_group_slot_t slot;
    if (dst < EP_LOC_BASE) begin
      slot = cm_group_slot_t'(subbank);
    end else if (dst < EP_MIG_BASE) begin
      slot = cm_group_slot_t'(GROUP_LOCATOR);
    end else begin
      slot = cm_group_slot_t'(GROUP_MIGRATION);
    end
    return slot;
  endfunction

  // endpoints that exist in a build
  function automatic logic ep_present(input cm_ep_t ep, input int unsigned num_cores,
                                      input int unsigned num_banksets);
    logic present;
    present = 1'b0;
    if (ep_is_core(ep)) begin
      present = 32'(ep_owner_core(ep)) < num_cores;
    end else if (ep_is_yard(ep)) begin
      present = 32'(ep_owner_core(ep)) < num_cores && 32'(ep[BANKSET_W-1:0]) < num_banksets;
    end else if (ep_in_hub(ep)) begin
      present = 32'(hub_bankset(ep)) < num_banksets;
    end else if (ep_is_mem(ep) || ep == EP_MAINT) begin
      present = 1'b1;
    end
    return present;
  endfunction

  function automatic cm_endpoint_mask_t present_table(input int unsigned num_cores,
                                                      input int unsigned num_banksets);
    cm_endpoint_mask_t mask;
    for (int unsigned ep = 0; ep < ENDPOINTS; ep++) begin
      mask[ep] = ep_present(cm_ep_t'(ep), num_cores, num_banksets);
    end
    return mask;
  endfunction

  // A snoop carries no data and sets only these header fields, so its virtual channel stores
  // them alone. The class is implied by the channel and every other field is zero.
  typedef struct packed {
    cm_router_t route;
    cm_ep_t dst;
    cm_ep_t src;
    cm_op_e op;
    cm_laddr_t addr;
    cm_core_t core;
    logic owner;
    logic last;
  } cm_snoop_entry_t;

  // the fields a snoop leaves zero are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cm_snoop_entry_t snoop_pack(input cm_flit_t flit);
    /* verilator lint_on UNUSEDSIGNAL */
    cm_snoop_entry_t entry;
    entry.route = flit.hdr.route;
    entry.dst = flit.hdr.dst;
    entry.src = flit.hdr.src;
    entry.op = flit.hdr.op;
    entry.addr = flit.hdr.addr;
    entry.core = flit.hdr.core;
    entry.owner = flit.hdr.owner;
    entry.last = flit.hdr.last;
    return entry;
  endfunction

  function automatic cm_flit_t snoop_unpack(input cm_snoop_entry_t entry);
    cm_flit_t flit;
    flit = '0;
    flit.hdr.cls = CLASS_SNP;
    flit.hdr.route = entry.route;
    flit.hdr.dst = entry.dst;
    flit.hdr.src = entry.src;
    flit.hdr.op = entry.op;
    flit.hdr.addr = entry.addr;
    flit.hdr.core = entry.core;
    flit.hdr.owner = entry.owner;
    flit.hdr.last = entry.last;
    return flit;
  endfunction

endpackage
