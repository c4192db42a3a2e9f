// stamps the steps of every load into tb_steps and samples the queues along its path
module tb_lifetime_steps
  import cm_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input logic clk_i
);

  localparam int unsigned TARGETS = NUM_CORES + HUB_SUBBANKS;
  localparam real CORES = real'(NUM_CORES);
  localparam real LOCATORS = real'(NUM_BANKSETS);
  localparam real YARDS = real'(NUM_CORES * NUM_BANKSETS);
  localparam real HUBS = real'(NUM_BANKSETS * HUB_SUBBANKS);

  always @(posedge clk_i) tb_steps::tick();

  // adapters
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    always @(posedge clk_i) begin
      cm_flit_t flit;
      if (tb_top.core_rsp_valid[core] && tb_top.core_rsp_ready[core]) begin
        tb_steps::response(core, tb_top.core_rsp[core].last);
      end
      if (tb_top.core_req_valid[core] && tb_top.core_req_ready[core]) begin
        tb_steps::accept(core, tb_top.core_req[core].op, tb_top.core_req[core].addr);
      end

      flit = tb_top.dut.core_tx_flit[core][CLASS_REQ];
      if (tb_top.dut.core_tx_valid[core][CLASS_REQ] && tb_top.dut.core_tx_ready[core][CLASS_REQ])
      begin
        if (flit.hdr.op == OP_REQ_NEAR) tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_NEAR_SENT);
        if (flit.hdr.op == OP_REQ_FAR) begin
          tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_FAR_SENT);
          tb_steps::credit_take(core, addr_bankset(flit.hdr.addr, NUM_BANKSETS));
        end
      end

      for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
        flit = tb_top.dut.core_rx_flit[core][intake];
        if (!tb_top.dut.core_rx_valid[core][intake] ||
            !tb_top.dut.core_rx_ready[core][intake][flit.hdr.cls]) begin
          continue;
        end
        begin
          cm_bankset_t bankset;
          bankset = addr_bankset(flit.hdr.addr, NUM_BANKSETS);
          if (flit.hdr.op == OP_RSP_MISS || flit.hdr.op == OP_RSP_ACK ||
            flit.hdr.op == OP_RSP_PULL || (flit.hdr.op == OP_RSP_DATA && !flit.hdr.beat)) begin
            if (flit.hdr.src == ep_yard(cm_core_t'(core), bankset)) begin
              tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_YARD_ANSWER);
            end
            if (flit.hdr.src == ep_hub(bankset)) begin
              tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_HUB_ANSWER);
            end
          end
          if (flit.hdr.op == OP_RSP_DATA && !flit.hdr.beat) begin
            tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_ARRIVAL);
          end
          if (flit.hdr.op == OP_CREDIT && flit.hdr.credit == CREDIT_LOC_REQ) begin
            for (int unsigned source = 0; source < NUM_BANKSETS; source++) begin
              if (flit.hdr.src == ep_locator(cm_bankset_t'(source))) begin
                tb_steps::credit_return(core, source);
              end
            end
          end
        end
      end
    end

    // reorder buffer and request credits
    always @(posedge clk_i) begin
      tb_steps::add("reorder buffer entries per adapter", real'($countones(
                    tb_top.dut.g_core[core].g_present.u_core_port.u_rob.valid_q)) / CORES);
      tb_steps::add("adapter request register held by the fabric",
                    real'(
                    tb_top.dut.core_tx_valid[core][CLASS_REQ] &&
                    !tb_top.dut.core_tx_ready[core][CLASS_REQ]) / CORES);
    end

    for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_bankset
      always @(posedge clk_i) begin
        int unsigned left;
        left = int'(tb_top.dut.g_core[core].g_present.u_core_port.g_bankset[bankset].g_present.
                    u_locator_credits.count_q);
        tb_steps::add("far request credits in use per adapter and locator",
                      real'(LOC_REQ_CREDITS - left) / YARDS);
        tb_steps::add("  share of cycles with none left", real'(left == 0) / YARDS);
        left = int'(tb_top.dut.g_core[core].g_present.u_core_port.g_bankset[bankset].g_present.
                    u_yard_credits.count_q);
        tb_steps::add("yard probe credits in use per adapter and yard bank",
                      real'(YARD_REQ_CREDITS - left) / YARDS);
      end
    end
  end

  // edge nodes
  for (genvar slot = 0; slot < MAX_CORES; slot++) begin : g_edge
    if (NUM_CORES == MAX_CORES || slot % 2 == 0) begin : g_node
      always @(posedge clk_i) begin
        tb_steps::add("edge adapter mesh intake busy",
                      real'(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_valid_o[INTAKE_MESH]) /
                      CORES);
        tb_steps::add("  mesh requesters refused per edge", real'($countones(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.mesh_request &
                      ~tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.mesh_grant
                      )) / CORES);
        tb_steps::add("edge adapter local intake busy",
                      real'(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_valid_o[INTAKE_LOCAL]) /
                      CORES);
        tb_steps::add("  local requesters refused per edge", real'($countones(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.local_request &
                      ~tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.local_grant
                      )) / CORES);
        tb_steps::add("edge adapter intakes both busy",
                      real'(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_valid_o[INTAKE_MESH] &&
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.core_rx_valid_o[INTAKE_LOCAL]) /
                      CORES);
        tb_steps::add("edge router injection refused requesters", real'($countones(
                      tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.router_request &
                      ~tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.router_grant
                      )) / CORES);
        for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
          tb_steps::add(
              "edge yard intake busy per yard bank",
              real'(tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.yard_transfer[bankset]) / YARDS);
          tb_steps::add("  requesters refused per yard bank", real'($countones(
                        tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.yard_request[bankset] &
                        ~tb_top.dut.u_mesh.g_slot[slot].g_node.u_node.yard_grant[bankset]
                        )) / YARDS);
        end
      end
    end
  end

  // banks
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_yard_core
    for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_yard
      always @(posedge clk_i) begin
        cm_flit_t flit;
        int unsigned free;
        flit = tb_top.dut.yard_rx_flit[core][bankset];
        if (tb_top.dut.yard_rx_valid[core][bankset] && flit.hdr.op == OP_FILL && !flit.hdr.beat) begin
          tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_FILL_AT_BANK);
        end
        flit = tb_top.dut.yard_tx_flit[core][bankset][CLASS_RSP];
        if (tb_top.dut.yard_tx_valid[core][bankset][CLASS_RSP] &&
            tb_top.dut.yard_tx_ready[core][bankset][CLASS_RSP] && flit.hdr.op == OP_RSP_DATA &&
            flit.hdr.miss && !flit.hdr.beat) begin
          tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_INSTALL);
        end
        free = int'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].
                    u_subbank.u_txn_table.free_count_o);
        tb_steps::add("yard transaction table entries in use",
                      real'(TXN_TABLE_DEPTH - free) / YARDS);
        tb_steps::add("  share of cycles with fewer than two free", real'(free < 2) / YARDS);
        tb_steps::add("yard response output held by the fabric",
                      real'(
                      tb_top.dut.yard_tx_valid[core][bankset][CLASS_RSP] &&
                      !tb_top.dut.yard_tx_ready[core][bankset][CLASS_RSP]) / YARDS);
      end
    end
  end

  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_hub
    for (genvar subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin : g_subbank
      always @(posedge clk_i) begin
        cm_flit_t flit;
        int unsigned free;
        flit = tb_top.dut.hub_rx_flit[bankset][subbank];
        if (tb_top.dut.hub_rx_valid[bankset][subbank] && flit.hdr.op == OP_FILL && !flit.hdr.beat)
        begin
          tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_FILL_AT_BANK);
        end
        flit = tb_top.dut.hub_tx_flit[bankset][subbank][CLASS_RSP];
        if (tb_top.dut.hub_tx_valid[bankset][subbank][CLASS_RSP] &&
            tb_top.dut.hub_tx_ready[bankset][subbank][CLASS_RSP] && flit.hdr.op == OP_RSP_DATA &&
            flit.hdr.miss && !flit.hdr.beat) begin
          tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_INSTALL);
        end
        free = int'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.
                    u_txn_table.free_count_o);
        tb_steps::add("hub transaction table entries in use", real'(TXN_TABLE_DEPTH - free) / HUBS);
        tb_steps::add("hub response output held by the fabric",
                      real'(
                      tb_top.dut.hub_tx_valid[bankset][subbank][CLASS_RSP] &&
                      !tb_top.dut.hub_tx_ready[bankset][subbank][CLASS_RSP]) / HUBS);
      end
    end
  end

  // locators
  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_locator
    always @(posedge clk_i) begin
      cm_flit_t flit;
      int unsigned empty;
      int unsigned in_use;
      int unsigned exhausted;
      flit = tb_top.dut.locator_rx_flit[bankset];
      if (tb_top.dut.locator_rx_valid[bankset] && flit.hdr.cls == CLASS_REQ &&
          flit.hdr.op == OP_REQ_FAR) begin
        tb_steps::stamp(flit.hdr.addr, tb_steps::POINT_LOCATOR_QUEUE);
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.request_take) begin
        tb_steps::stamp(tb_top.dut.g_bankset[bankset].g_present.u_locator.request_op.addr,
                        tb_steps::POINT_LOOKUP);
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.alloc_i) begin
        tb_steps::stamp(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.alloc_op_i.addr,
                        tb_steps::POINT_ALLOC);
      end

      tb_steps::add(
          "locator miss register allocations",
          real'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.alloc_i) / LOCATORS);
      tb_steps::add(
          "locator lookup issues",
          real'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s0_issue) / LOCATORS);
      tb_steps::add("locator lookup stage 1 held",
                    real'(
                    tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s1_valid_q &&
                    !tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s1_advance) /
                    LOCATORS);
      tb_steps::add("locator table reads",
                    real'(tb_top.dut.g_bankset[bankset].g_present.u_locator.table_read) / LOCATORS);
      tb_steps::add(
          "locator table writes",
          real'(tb_top.dut.g_bankset[bankset].g_present.u_locator.table_write) / LOCATORS);
      tb_steps::add("locator new request not taken",
                    real'(
                    tb_top.dut.g_bankset[bankset].g_present.u_locator.request_valid &&
                    !tb_top.dut.g_bankset[bankset].g_present.u_locator.request_take) / LOCATORS);
      tb_steps::add("locator input queue entries",
                    real'(
                    tb_top.dut.g_bankset[bankset].g_present.u_locator.u_input_queue.count_q) /
                    LOCATORS);
      tb_steps::add("locator lookup command refused by the command port",
                    real'(
                    tb_top.dut.g_bankset[bankset].g_present.u_locator.cmd_valid &&
                    !tb_top.dut.g_bankset[bankset].g_present.u_locator.cmd_ready) / LOCATORS);
      tb_steps::add("locator request output held by the fabric",
                    real'(
                    tb_top.dut.locator_tx_valid[bankset][CLASS_REQ] &&
                    !tb_top.dut.locator_tx_ready[bankset][CLASS_REQ]) / LOCATORS);
      tb_steps::add("locator response output held by the fabric",
                    real'(
                    tb_top.dut.locator_tx_valid[bankset][CLASS_RSP] &&
                    !tb_top.dut.locator_tx_ready[bankset][CLASS_RSP]) / LOCATORS);
      empty = 0;
      in_use = 0;
      exhausted = 0;
      for (int unsigned target = 0; target < TARGETS; target++) begin
        if (!tb_top.dut.g_bankset[bankset].g_present.u_locator.cmd_available[target]) empty++;
        in_use += FILL_BUFFERS - $countones(
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_credits.fill_free_q[target]
        );
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_credits.fill_free_q[target] == '0)
          exhausted++;
      end
      tb_steps::add("bank command pools empty per locator", real'(empty) / LOCATORS);
      tb_steps::add("fill buffers in use per bank or sub-bank",
                    real'(in_use) / (LOCATORS * real'(TARGETS)));
      tb_steps::add("  banks with none free per locator", real'(exhausted) / LOCATORS);
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        tb_steps::add("far request credits owed by a locator per adapter",
                      real'(
                      tb_top.dut.g_bankset[bankset].g_present.u_locator.u_credits.owed_q[core]) /
                      YARDS);
      end
    end
  end

  // hub switch ports, both directions
  for (genvar port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin : g_switch_port
    always @(posedge clk_i) begin
      tb_steps::add($sformatf("switch port %0d flits into the hub", port),
                    real'(tb_top.dut.u_mesh.center_in_valid[port]));
      tb_steps::add($sformatf("switch port %0d flits out of the hub", port),
                    real'(tb_top.dut.u_mesh.center_out_valid[port]));
    end
  end

  // memory ports and their corner routers
  for (genvar port = 0; port < MEM_PORTS; port++) begin : g_port
    always @(posedge clk_i) begin
      if (tb_top.m_axi_arvalid[port] && tb_top.m_axi_arready[port]) begin
        tb_steps::address(port, int'(tb_top.m_axi_arid[port]),
                          tb_addr_t'(tb_top.m_axi_araddr[port] >> LINE_OFFSET_W));
      end
      if (tb_top.m_axi_rvalid[port] && tb_top.m_axi_rready[port]) begin
        tb_steps::read_beat(port, int'(tb_top.m_axi_rid[port]), tb_top.m_axi_rlast[port]);
      end
      for (int unsigned local_port = 0; local_port < cm_mesh_pkg::MAX_LOCAL; local_port++) begin
        tb_steps::add($sformatf("corner local port %0d flits received", local_port),
                      real'(tb_top.dut.mem_rx_valid[port][local_port] &&
                            tb_top.dut.mem_rx_ready[port][local_port][
                            tb_top.dut.mem_rx_flit[port][local_port].hdr.cls]) / real'(MEM_PORTS));
        tb_steps::add($sformatf("corner local port %0d busy", local_port),
                      real'(
                      |(tb_top.dut.mem_tx_valid[port][local_port] &
                        tb_top.dut.mem_tx_ready[port][local_port])) / real'(MEM_PORTS));
        tb_steps::add($sformatf("  port %0d held by the fabric", local_port),
                      real'(
                      |(tb_top.dut.mem_tx_valid[port][local_port] &
                        ~tb_top.dut.mem_tx_ready[port][local_port])) / real'(MEM_PORTS));
      end
    end
  end

endmodule
