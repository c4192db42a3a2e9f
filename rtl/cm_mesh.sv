`include "cm_assert.svh"

module cm_mesh
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // core port adapters
    input  logic     [NUM_CLASSES-1:0] core_tx_valid_i[MAX_CORES],
    input  cm_flit_t                   core_tx_flit_i [MAX_CORES][ NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] core_tx_ready_o[MAX_CORES],
    output logic                       core_rx_valid_o[MAX_CORES][CORE_INTAKES],
    output cm_flit_t                   core_rx_flit_o [MAX_CORES][CORE_INTAKES],
    input  logic     [NUM_CLASSES-1:0] core_rx_ready_i[MAX_CORES][CORE_INTAKES],

    // yard banks
    input  logic     [NUM_CLASSES-1:0] yard_tx_valid_i[MAX_CORES][MAX_BANKSETS],
    input  cm_flit_t                   yard_tx_flit_i [MAX_CORES][MAX_BANKSETS][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] yard_tx_ready_o[MAX_CORES][MAX_BANKSETS],
    output logic                       yard_rx_valid_o[MAX_CORES][MAX_BANKSETS],
    output cm_flit_t                   yard_rx_flit_o [MAX_CORES][MAX_BANKSETS],
    input  logic     [NUM_CLASSES-1:0] yard_rx_ready_i[MAX_CORES][MAX_BANKSETS],

    // hub sub-banks
    input  logic     [NUM_CLASSES-1:0] hub_tx_valid_i[MAX_BANKSETS][HUB_SUBBANKS],
    input  cm_flit_t                   hub_tx_flit_i [MAX_BANKSETS][HUB_SUBBANKS][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] hub_tx_ready_o[MAX_BANKSETS][HUB_SUBBANKS],
    output logic                       hub_rx_valid_o[MAX_BANKSETS][HUB_SUBBANKS],
    output cm_flit_t                   hub_rx_flit_o [MAX_BANKSETS][HUB_SUBBANKS],
    input  logic     [NUM_CLASSES-1:0] hub_rx_ready_i[MAX_BANKSETS][HUB_SUBBANKS],

    // locators
    input  logic     [NUM_CLASSES-1:0] locator_tx_valid_i[MAX_BANKSETS],
    input  cm_flit_t                   locator_tx_flit_i [MAX_BANKSETS][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] locator_tx_ready_o[MAX_BANKSETS],
    output logic                       locator_rx_valid_o[MAX_BANKSETS],
    output cm_flit_t                   locator_rx_flit_o [MAX_BANKSETS],
    input  logic     [NUM_CLASSES-1:0] locator_rx_ready_i[MAX_BANKSETS],

    // migration engines
    input  logic     [NUM_CLASSES-1:0] migration_tx_valid_i[MAX_BANKSETS],
    input  cm_flit_t                   migration_tx_flit_i [MAX_BANKSETS][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] migration_tx_ready_o[MAX_BANKSETS],
    output logic                       migration_rx_valid_o[MAX_BANKSETS],
    output cm_flit_t                   migration_rx_flit_o [MAX_BANKSETS],
    input  logic     [NUM_CLASSES-1:0] migration_rx_ready_i[MAX_BANKSETS],

    // memory interfaces, two ports each
    input  logic     [NUM_CLASSES-1:0] mem_tx_valid_i[MEM_PORTS][MAX_LOCAL],
    input  cm_flit_t                   mem_tx_flit_i [MEM_PORTS][MAX_LOCAL][NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] mem_tx_ready_o[MEM_PORTS][MAX_LOCAL],
    output logic                       mem_rx_valid_o[MEM_PORTS][MAX_LOCAL],
    output cm_flit_t                   mem_rx_flit_o [MEM_PORTS][MAX_LOCAL],
    input  logic     [NUM_CLASSES-1:0] mem_rx_ready_i[MEM_PORTS][MAX_LOCAL],

    // maintenance
    input  logic     [NUM_CLASSES-1:0] maint_tx_valid_i,
    input  cm_flit_t                   maint_tx_flit_i [NUM_CLASSES],
    output logic     [NUM_CLASSES-1:0] maint_tx_ready_o,
    output logic                       maint_rx_valid_o,
    output cm_flit_t                   maint_rx_flit_o,
    input  logic     [NUM_CLASSES-1:0] maint_rx_ready_i
);

  localparam int unsigned SLOTS = MAX_CORES;

  function automatic logic is_edge(input int unsigned router);
    logic edge_router;
    edge_router = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (router == 32'(SLOT_ROUTER[slot])) begin
        edge_router = 1'b1;
      end
    end
    return edge_router;
  endfunction

  // only the maintenance and spare corners have a single local port
  function automatic int unsigned local_count(input int unsigned router);
    return (is_center(cm_router_t'(router)) || is_edge(router) || router == 32'(ROUTER_MEM0) ||
            router == 32'(ROUTER_MEM1)) ? MAX_LOCAL : 1;
  endfunction

  function automatic int unsigned neighbor(input int unsigned router, input int unsigned direction);
    int unsigned result;
    case (direction)
      PORT_NORTH: result = router - MESH_DIM;
      PORT_EAST: result = router + 1;
      PORT_SOUTH: result = router + MESH_DIM;
      default: result = router - 1;
    endcase
    return result;
  endfunction

  function automatic logic has_neighbor(input int unsigned router, input int unsigned direction);
    logic result;
    case (direction)
      PORT_NORTH: result = router >= MESH_DIM;
      PORT_EAST: result = router % MESH_DIM != MESH_DIM - 1;
      PORT_SOUTH: result = router < ROUTERS - MESH_DIM;
      default: result = router % MESH_DIM != 0;
    endcase
    return result;
  endfunction

  function automatic int unsigned opposite(input int unsigned direction);
    return (direction + 2) % DIRECTIONS;
  endfunction

  // router ports, indexed by the router that owns them
  logic in_valid[ROUTERS][MAX_PORTS];
  cm_flit_t in_flit[ROUTERS][MAX_PORTS];
  logic [NUM_CLASSES-1:0] in_credit[ROUTERS][MAX_PORTS];
  logic out_valid[ROUTERS][MAX_PORTS];
  cm_flit_t out_flit[ROUTERS][MAX_PORTS];
  logic [NUM_CLASSES-1:0] out_credit[ROUTERS][MAX_PORTS];

  // routers and links
  for (genvar router = 0; router < ROUTERS; router++) begin : g_router
    localparam int unsigned LOCALS = local_count(router);
    localparam int unsigned PORTS = DIRECTIONS + LOCALS;

    logic port_in_valid[PORTS];
    cm_flit_t port_in_flit[PORTS];
    logic [NUM_CLASSES-1:0] port_in_credit[PORTS];
    logic port_out_valid[PORTS];
    cm_flit_t port_out_flit[PORTS];
    logic [NUM_CLASSES-1:0] port_out_credit[PORTS];

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign port_in_valid[port] = in_valid[router][port];
      assign port_in_flit[port] = in_flit[router][port];
      assign in_credit[router][port] = port_in_credit[port];
      assign out_valid[router][port] = port_out_valid[port];
      assign out_flit[router][port] = port_out_flit[port];
      assign port_out_credit[port] = out_credit[router][port];
    end

    // slots of the router arrays beyond this router's ports
    for (genvar port = PORTS; port < MAX_PORTS; port++) begin : g_unused
      assign in_valid[router][port] = 1'b0;
      assign in_flit[router][port] = '0;
      assign in_credit[router][port] = '0;
      assign out_valid[router][port] = 1'b0;
      assign out_flit[router][port] = '0;
      assign out_credit[router][port] = '0;
    end

    cm_router #(
        .NUM_CORES(NUM_CORES),
        .NUM_LOCAL(LOCALS),
        .LOCAL_BYPASS(is_center(cm_router_t'(router)))
    ) u_router (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .router_id_i(cm_router_t'(router)),
        .in_valid_i(port_in_valid),
        .in_flit_i(port_in_flit),
        .in_credit_o(port_in_credit),
        .out_valid_o(port_out_valid),
        .out_flit_o(port_out_flit),
        .out_credit_i(port_out_credit)
    );

    for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_link
      if (has_neighbor(router, direction)) begin : g_inner
        localparam int unsigned NEIGHBOR = neighbor(router, direction);
        assign in_valid[router][direction] = out_valid[NEIGHBOR][opposite(direction)];
        assign in_flit[router][direction] = out_flit[NEIGHBOR][opposite(direction)];
        assign out_credit[router][direction] = in_credit[NEIGHBOR][opposite(direction)];
      end else begin : g_border
        assign in_valid[router][direction] = 1'b0;
        assign in_flit[router][direction] = '0;
        assign out_credit[router][direction] = '0;
        `CM_ASSERT_NEVER(mesh_border_exit, out_valid[router][direction])
      end
    end
  end

  // edge nodes
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam int unsigned ROUTER = 32'(SLOT_ROUTER[slot]);
    localparam int unsigned CORE = (NUM_CORES == 4) ? slot / 2 : slot;

    if (NUM_CORES == MAX_CORES || slot % 2 == 0) begin : g_node
      logic node_in_valid[MAX_LOCAL];
      cm_flit_t node_in_flit[MAX_LOCAL];
      logic [NUM_CLASSES-1:0] node_in_credit[MAX_LOCAL];
      logic node_out_valid[MAX_LOCAL];
      cm_flit_t node_out_flit[MAX_LOCAL];
      logic [NUM_CLASSES-1:0] node_out_credit[MAX_LOCAL];

      for (genvar side = 0; side < MAX_LOCAL; side++) begin : g_side
        assign in_valid[ROUTER][PORT_LOCAL+side] = node_in_valid[side];
        assign in_flit[ROUTER][PORT_LOCAL+side] = node_in_flit[side];
        assign node_in_credit[side] = in_credit[ROUTER][PORT_LOCAL+side];
        assign node_out_valid[side] = out_valid[ROUTER][PORT_LOCAL+side];
        assign node_out_flit[side] = out_flit[ROUTER][PORT_LOCAL+side];
        assign out_credit[ROUTER][PORT_LOCAL+side] = node_out_credit[side];
      end

      cm_edge_node #(
          .NUM_CORES(NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS)
      ) u_node (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .core_i(cm_core_t'(CORE)),
          .core_tx_valid_i(core_tx_valid_i[CORE]),
          .core_tx_flit_i(core_tx_flit_i[CORE]),
          .core_tx_ready_o(core_tx_ready_o[CORE]),
          .core_rx_valid_o(core_rx_valid_o[CORE]),
          .core_rx_flit_o(core_rx_flit_o[CORE]),
          .core_rx_ready_i(core_rx_ready_i[CORE]),
          .yard_tx_valid_i(yard_tx_valid_i[CORE]),
          .yard_tx_flit_i(yard_tx_flit_i[CORE]),
          .yard_tx_ready_o(yard_tx_ready_o[CORE]),
          .yard_rx_valid_o(yard_rx_valid_o[CORE]),
          .yard_rx_flit_o(yard_rx_flit_o[CORE]),
          .yard_rx_ready_i(yard_rx_ready_i[CORE]),
          .router_valid_o(node_in_valid),
          .router_flit_o(node_in_flit),
          .router_credit_i(node_in_credit),
          .router_valid_i(node_out_valid),
          .router_flit_i(node_out_flit),
          .router_credit_o(node_out_credit)
      );
    end else begin : g_empty
      for (genvar side = 0; side < MAX_LOCAL; side++) begin : g_side
        assign in_valid[ROUTER][PORT_LOCAL+side] = 1'b0;
        assign in_flit[ROUTER][PORT_LOCAL+side] = '0;
        assign out_credit[ROUTER][PORT_LOCAL+side] = '0;
        `CM_ASSERT_NEVER(mesh_empty_slot_exit, out_valid[ROUTER][PORT_LOCAL+side])
      end
    end
  end

  // endpoints of cores outside the build
  for (genvar core = NUM_CORES; core < MAX_CORES; core++) begin : g_absent_core
    assign core_tx_ready_o[core] = '0;
    for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake
      assign core_rx_valid_o[core][intake] = 1'b0;
      assign core_rx_flit_o[core][intake]  = '0;
    end
    for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_yard
      assign yard_tx_ready_o[core][bankset] = '0;
      assign yard_rx_valid_o[core][bankset] = 1'b0;
      assign yard_rx_flit_o[core][bankset]  = '0;
    end
  end

  // hub switch
  logic center_in_valid[CENTER_PORTS];
  cm_flit_t center_in_flit[CENTER_PORTS];
  logic [NUM_CLASSES-1:0] center_in_credit[CENTER_PORTS];
  logic center_out_valid[CENTER_PORTS];
  cm_flit_t center_out_flit[CENTER_PORTS];
  logic [NUM_CLASSES-1:0] center_out_credit[CENTER_PORTS];

  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center
    localparam int unsigned ROUTER = 32'(CENTER_ROUTER[port/MAX_LOCAL]);
    localparam int unsigned LOCAL = PORT_LOCAL + port % MAX_LOCAL;

    assign center_in_valid[port] = out_valid[ROUTER][LOCAL];
    assign center_in_flit[port] = out_flit[ROUTER][LOCAL];
    assign out_credit[ROUTER][LOCAL] = center_in_credit[port];
    assign in_valid[ROUTER][LOCAL] = center_out_valid[port];
    assign in_flit[ROUTER][LOCAL] = center_out_flit[port];
    assign center_out_credit[port] = in_credit[ROUTER][LOCAL];
  end

  cm_hub_switch #(
      .NUM_CORES(NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB(BANK_KB)
  ) u_hub_switch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .center_valid_i(center_in_valid),
      .center_flit_i(center_in_flit),
      .center_credit_o(center_in_credit),
      .center_valid_o(center_out_valid),
      .center_flit_o(center_out_flit),
      .center_credit_i(center_out_credit),
      .hub_tx_valid_i(hub_tx_valid_i),
      .hub_tx_flit_i(hub_tx_flit_i),
      .hub_tx_ready_o(hub_tx_ready_o),
      .hub_rx_valid_o(hub_rx_valid_o),
      .hub_rx_flit_o(hub_rx_flit_o),
      .hub_rx_ready_i(hub_rx_ready_i),
      .locator_tx_valid_i(locator_tx_valid_i),
      .locator_tx_flit_i(locator_tx_flit_i),
      .locator_tx_ready_o(locator_tx_ready_o),
      .locator_rx_valid_o(locator_rx_valid_o),
      .locator_rx_flit_o(locator_rx_flit_o),
      .locator_rx_ready_i(locator_rx_ready_i),
      .migration_tx_valid_i(migration_tx_valid_i),
      .migration_tx_flit_i(migration_tx_flit_i),
      .migration_tx_ready_o(migration_tx_ready_o),
      .migration_rx_valid_o(migration_rx_valid_o),
      .migration_rx_flit_o(migration_rx_flit_o),
      .migration_rx_ready_i(migration_rx_ready_i)
  );

  // memory corners, two local ports each
  for (genvar mem = 0; mem < MEM_PORTS; mem++) begin : g_mem
    localparam int unsigned ROUTER = 32'(MEM_ROUTER[mem]);

    for (genvar side = 0; side < MAX_LOCAL; side++) begin : g_side
      cm_mesh_endpoint #(
          .NUM_CORES(NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS)
      ) u_endpoint (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .endpoint_i(ep_mem(1'(mem))),
          .center_i(MEM_CENTER[mem]),
          .tx_valid_i(mem_tx_valid_i[mem][side]),
          .tx_flit_i(mem_tx_flit_i[mem][side]),
          .tx_ready_o(mem_tx_ready_o[mem][side]),
          .rx_valid_o(mem_rx_valid_o[mem][side]),
          .rx_flit_o(mem_rx_flit_o[mem][side]),
          .rx_ready_i(mem_rx_ready_i[mem][side]),
          .router_valid_o(in_valid[ROUTER][PORT_LOCAL+side]),
          .router_flit_o(in_flit[ROUTER][PORT_LOCAL+side]),
          .router_credit_i(in_credit[ROUTER][PORT_LOCAL+side]),
          .router_valid_i(out_valid[ROUTER][PORT_LOCAL+side]),
          .router_flit_i(out_flit[ROUTER][PORT_LOCAL+side]),
          .router_credit_o(out_credit[ROUTER][PORT_LOCAL+side])
      );
    end
  end

  // maintenance corner
  cm_mesh_endpoint #(
      .NUM_CORES(NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) u_maint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .endpoint_i(EP_MAINT),
      .center_i(MAINT_CENTER),
      .tx_valid_i(maint_tx_valid_i),
      .tx_flit_i(maint_tx_flit_i),
      .tx_ready_o(maint_tx_ready_o),
      .rx_valid_o(maint_rx_valid_o),
      .rx_flit_o(maint_rx_flit_o),
      .rx_ready_i(maint_rx_ready_i),
      .router_valid_o(in_valid[ROUTER_MAINT][PORT_LOCAL]),
      .router_flit_o(in_flit[ROUTER_MAINT][PORT_LOCAL]),
      .router_credit_i(in_credit[ROUTER_MAINT][PORT_LOCAL]),
      .router_valid_i(out_valid[ROUTER_MAINT][PORT_LOCAL]),
      .router_flit_i(out_flit[ROUTER_MAINT][PORT_LOCAL]),
      .router_credit_o(out_credit[ROUTER_MAINT][PORT_LOCAL])
  );

  // the spare corner has no endpoint
  assign in_valid[ROUTER_SPARE][PORT_LOCAL] = 1'b0;
  assign in_flit[ROUTER_SPARE][PORT_LOCAL] = '0;
  assign out_credit[ROUTER_SPARE][PORT_LOCAL] = '0;

  `CM_ASSERT_INIT(mesh_core_count, NUM_CORES == 4 || NUM_CORES == MAX_CORES)
  `CM_ASSERT_INIT(mesh_bankset_count, NUM_BANKSETS >= 2 && NUM_BANKSETS <= MAX_BANKSETS)
  `CM_ASSERT_NEVER(mesh_spare_exit, out_valid[ROUTER_SPARE][PORT_LOCAL])

endmodule
