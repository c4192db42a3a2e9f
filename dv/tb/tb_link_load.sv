// counts the flits that pass every link, local port, hub switch port and intake into tb_load
module tb_link_load
  import cm_pkg::*;
  import cm_mesh_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256
) (
    input logic clk_i
);

  function automatic bit edge_router(int unsigned router);
    for (int unsigned slot = 0; slot < MAX_CORES; slot++) begin
      if (router == int'(SLOT_ROUTER[slot])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned local_ports(int unsigned router);
    bit two;
    two = is_center(cm_router_t'(router)) || edge_router(router);
    two = two || router == int'(ROUTER_MEM0) || router == int'(ROUTER_MEM1);
    return two ? MAX_LOCAL : 1;
  endfunction

  function automatic bit has_neighbor(int unsigned router, int unsigned direction);
    case (direction)
      PORT_NORTH: return router >= MESH_DIM;
      PORT_EAST: return router % MESH_DIM != MESH_DIM - 1;
      PORT_SOUTH: return router < ROUTERS - MESH_DIM;
      default: return router % MESH_DIM != 0;
    endcase
  endfunction

  function automatic int unsigned neighbor(int unsigned router, int unsigned direction);
    case (direction)
      PORT_NORTH: return router - MESH_DIM;
      PORT_EAST: return router + 1;
      PORT_SOUTH: return router + MESH_DIM;
      default: return router - 1;
    endcase
  endfunction

  function automatic int unsigned handshakes(logic [NUM_CLASSES-1:0] valid,
                                             logic [NUM_CLASSES-1:0] ready);
    return $countones(valid & ready);
  endfunction

  // mesh links and router local ports
  for (genvar router = 0; router < ROUTERS; router++) begin : g_router
    for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_link
      if (has_neighbor(router, direction)) begin : g_inner
        localparam int ID = tb_load::LINK_BASE + router * DIRECTIONS + direction;

        initial begin
          string from;
          string to;
          from = tb_load::router_name(router, NUM_CORES);
          to   = tb_load::router_name(neighbor(router, direction), NUM_CORES);
          tb_load::define(ID, tb_load::GROUP_LINK, {from, " to ", to});
        end

        always @(posedge clk_i) begin
          if (tb_top.dut.u_mesh.out_valid[router][direction]) tb_load::add(ID);
        end
      end
    end

    // the local ports of a center router are the hub switch's center ports
    if (!is_center(cm_router_t'(router))) begin : g_outer
      for (genvar side = 0; side < local_ports(router); side++) begin : g_local
        localparam int IN_ID = tb_load::LOCAL_IN_BASE + router * MAX_LOCAL + side;
        localparam int OUT_ID = tb_load::LOCAL_OUT_BASE + router * MAX_LOCAL + side;

        initial begin
          string name;
          name = $sformatf("%s local %0d", tb_load::router_name(router, NUM_CORES), side);
          tb_load::define(IN_ID, tb_load::GROUP_ROUTER_LOCAL, {name, " into the router"});
          tb_load::define(OUT_ID, tb_load::GROUP_ROUTER_LOCAL, {name, " out of the router"});
        end

        always @(posedge clk_i) begin
          if (tb_top.dut.u_mesh.in_valid[router][PORT_LOCAL+side]) tb_load::add(IN_ID);
          if (tb_top.dut.u_mesh.out_valid[router][PORT_LOCAL+side]) tb_load::add(OUT_ID);
        end
      end
    end
  end

  // hub switch center ports, two per center router
  for (genvar port = 0; port < CENTER_PORTS; port++) begin : g_center
    localparam int IN_ID = tb_load::CENTER_IN_BASE + port;
    localparam int OUT_ID = tb_load::CENTER_OUT_BASE + port;

    initial begin
      string router;
      router = tb_load::router_name(CENTER_ROUTER[port/MAX_LOCAL], NUM_CORES);
      tb_load::define(IN_ID, tb_load::GROUP_SWITCH_CENTER, $sformatf(
                      "switch port %0d from %s local %0d", port, router, port % MAX_LOCAL));
      tb_load::define(OUT_ID, tb_load::GROUP_SWITCH_CENTER, $sformatf(
                      "switch port %0d to %s local %0d", port, router, port % MAX_LOCAL));
    end

    always @(posedge clk_i) begin
      if (tb_top.dut.u_mesh.u_hub_switch.center_valid_i[port]) tb_load::add(IN_ID);
      if (tb_top.dut.u_mesh.u_hub_switch.center_valid_o[port]) tb_load::add(OUT_ID);
    end
  end

  // hub endpoints at the switch
  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_hub
    for (genvar subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin : g_subbank
      localparam int TX_ID = tb_load::HUB_TX_BASE + bankset * HUB_SUBBANKS + subbank;
      localparam int RX_ID = tb_load::HUB_RX_BASE + bankset * HUB_SUBBANKS + subbank;

      initial begin
        tb_load::define(TX_ID, tb_load::GROUP_SWITCH_HUB, $sformatf(
                        "hub bank %0d sub-bank %0d into the switch", bankset, subbank));
        tb_load::define(RX_ID, tb_load::GROUP_SWITCH_HUB, $sformatf(
                        "hub bank %0d sub-bank %0d out of the switch", bankset, subbank));
      end

      always @(posedge clk_i) begin
        cm_flit_t flit;
        int unsigned count;
        count = handshakes(
          tb_top.dut.u_mesh.u_hub_switch.hub_tx_valid_i[bankset][subbank],
          tb_top.dut.u_mesh.u_hub_switch.hub_tx_ready_o[bankset][subbank]
        );
        if (count != 0) tb_load::add(TX_ID, count);
        flit = tb_top.dut.u_mesh.u_hub_switch.hub_rx_flit_o[bankset][subbank];
        if (tb_top.dut.u_mesh.u_hub_switch.hub_rx_valid_o[bankset][subbank] &&
            tb_top.dut.u_mesh.u_hub_switch.hub_rx_ready_i[bankset][subbank][flit.hdr.cls]) begin
          tb_load::add(RX_ID);
        end
      end
    end

    localparam int LOCATOR_TX_ID = tb_load::LOCATOR_TX_BASE + bankset;
    localparam int LOCATOR_RX_ID = tb_load::LOCATOR_RX_BASE + bankset;
    localparam int MIGRATION_TX_ID = tb_load::MIGRATION_TX_BASE + bankset;
    localparam int MIGRATION_RX_ID = tb_load::MIGRATION_RX_BASE + bankset;

    initial begin
      tb_load::define(LOCATOR_TX_ID, tb_load::GROUP_SWITCH_HUB, $sformatf(
                      "locator %0d into the switch", bankset));
      tb_load::define(LOCATOR_RX_ID, tb_load::GROUP_LOCATOR_INTAKE, $sformatf(
                      "locator %0d intake", bankset));
      tb_load::define(MIGRATION_TX_ID, tb_load::GROUP_SWITCH_HUB, $sformatf(
                      "migration engine %0d into the switch", bankset));
      tb_load::define(MIGRATION_RX_ID, tb_load::GROUP_SWITCH_HUB, $sformatf(
                      "migration engine %0d out of the switch", bankset));
    end

    always @(posedge clk_i) begin
      cm_flit_t flit;
      int unsigned count;
      count = handshakes(
        tb_top.dut.u_mesh.u_hub_switch.locator_tx_valid_i[bankset],
        tb_top.dut.u_mesh.u_hub_switch.locator_tx_ready_o[bankset]
      );
      if (count != 0) tb_load::add(LOCATOR_TX_ID, count);
      flit = tb_top.dut.u_mesh.u_hub_switch.locator_rx_flit_o[bankset];
      if (tb_top.dut.u_mesh.u_hub_switch.locator_rx_valid_o[bankset] &&
          tb_top.dut.u_mesh.u_hub_switch.locator_rx_ready_i[bankset][flit.hdr.cls]) begin
        tb_load::add(LOCATOR_RX_ID);
      end
      count = handshakes(
        tb_top.dut.u_mesh.u_hub_switch.migration_tx_valid_i[bankset],
        tb_top.dut.u_mesh.u_hub_switch.migration_tx_ready_o[bankset]
      );
      if (count != 0) tb_load::add(MIGRATION_TX_ID, count);
      flit = tb_top.dut.u_mesh.u_hub_switch.migration_rx_flit_o[bankset];
      if (tb_top.dut.u_mesh.u_hub_switch.migration_rx_valid_o[bankset] &&
          tb_top.dut.u_mesh.u_hub_switch.migration_rx_ready_i[bankset][flit.hdr.cls]) begin
        tb_load::add(MIGRATION_RX_ID);
      end
    end
  end

  // victim choices, commands leaving each locator and the reports that answer them
  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_choice
    always @(posedge clk_i) begin
      cm_flit_t flit;
      flit = tb_top.dut.u_mesh.u_hub_switch.locator_tx_flit_i[bankset][CLASS_REQ];
      if (tb_top.dut.u_mesh.u_hub_switch.locator_tx_valid_i[bankset][CLASS_REQ] &&
          tb_top.dut.u_mesh.u_hub_switch.locator_tx_ready_o[bankset][CLASS_REQ] &&
          (flit.hdr.op == OP_ALLOCATE || flit.hdr.op == OP_LOCK_VICTIM)) begin
        tb_load::victim_command(int'(flit.hdr.dst), int'(addr_set(
                                flit.hdr.addr, NUM_BANKSETS, BANK_KB)), flit.hdr.op == OP_ALLOCATE);
      end
      flit = tb_top.dut.u_mesh.u_hub_switch.locator_rx_flit_o[bankset];
      if (tb_top.dut.u_mesh.u_hub_switch.locator_rx_valid_o[bankset] &&
          tb_top.dut.u_mesh.u_hub_switch.locator_rx_ready_i[bankset][flit.hdr.cls] &&
          flit.hdr.op == OP_VICTIM) begin
        tb_load::victim_report(int'(flit.hdr.src), int'(addr_set(
                               flit.hdr.addr, NUM_BANKSETS, BANK_KB)), flit.hdr.valid_line);
      end
    end
  end

  // Adapter intakes are taken at the edge node's port toward the adapter. The node has one intake
  // port for mesh and local-path flits, so the flits that came from the core's own yard banks are
  // also counted apart, as a share of that intake.
  for (genvar slot = 0; slot < MAX_CORES; slot++) begin : g_edge
    if (NUM_CORES == MAX_CORES || slot % 2 == 0) begin : g_node
      localparam int unsigned CORE = (NUM_CORES == MAX_CORES) ? slot : slot / 2;
      localparam int MESH_ID = tb_load::ADAPTER_BASE + CORE;
      localparam int LOCAL_ID = tb_load::ADAPTER_LOCAL_BASE + CORE;

      initial begin
        tb_load::define(MESH_ID, tb_load::GROUP_ADAPTER_INTAKE, $sformatf(
                        "adapter %0d mesh intake", CORE));
        tb_load::define(LOCAL_ID, tb_load::GROUP_ADAPTER_INTAKE, $sformatf(
                        "adapter %0d local intake, its own yard banks", CORE));
      end

      for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake
        always @(posedge clk_i) begin
          cm_flit_t flit;
          flit = tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_flit_o[intake];
          if (tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_valid_o[intake] &&
              tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_ready_i[intake][flit.hdr.cls])
          begin
            tb_load::add(intake == INTAKE_MESH ? MESH_ID : LOCAL_ID);
          end
        end
      end
    end
  end

endmodule
