`include "cm_assert.svh"

module cm_mem_if
  import cm_pkg::*;
  import cm_mem_if_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // endpoint ports on the memory corner router
    output logic     [NUM_CLASSES-1:0] ep_tx_valid_o[EP_PORTS],
    output cm_flit_t [NUM_CLASSES-1:0] ep_tx_flit_o [EP_PORTS],
    input  logic     [NUM_CLASSES-1:0] ep_tx_ready_i[EP_PORTS],
    input  logic                       ep_rx_valid_i[EP_PORTS],
    input  cm_flit_t                   ep_rx_flit_i [EP_PORTS],
    output logic     [NUM_CLASSES-1:0] ep_rx_ready_o[EP_PORTS],

    // memory reads from the locators of banksets PORT and PORT + 2
    input cm_miss_read_t miss_read_i[EP_PORTS],

    // axi write address
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awuser_o,

    // axi write data
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wuser_o,

    // axi write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    // axi read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,

    // axi read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_ruser_i,

    // sidebands to the locators
    output cm_fill_sent_t                         fill_sent_o,
    output logic          [MAX_BANKSETS-1:0][1:0] wb_credit_o,

    // axi error events to maintenance
    output logic      axi_error_valid_o,
    output logic      axi_error_write_o,
    output cm_laddr_t axi_error_addr_o,

    // write-back drain for maintenance completion
    input  logic drain_request_i,
    output logic drain_done_o
);

  localparam cm_ep_t SELF = ep_mem(PORT[0]);

  typedef struct packed {
    logic        valid;
    cm_bankset_t bankset;
    cm_mshr_t    mshr;
  } sent_t;

  logic                                    active_q;

  // intake queues
  logic          [EP_PORTS-1:0]            read_push;
  cm_mem_read_t  [EP_PORTS-1:0]            read_push_data;
  logic          [EP_PORTS-1:0]            rx_write;
  cm_mem_write_t [EP_PORTS-1:0]            rx_write_data;
  logic          [EP_PORTS-1:0]            read_queue_ready;
  logic          [EP_PORTS-1:0]            read_queue_valid;
  cm_mem_read_t  [EP_PORTS-1:0]            read_queue_data;
  logic          [EP_PORTS-1:0]            read_queue_pop;
  logic          [EP_PORTS-1:0]            write_queue_ready;
  logic          [EP_PORTS-1:0]            write_queue_valid;
  cm_mem_write_t [EP_PORTS-1:0]            write_queue_data;
  logic          [EP_PORTS-1:0]            write_queue_pop;
  logic          [EP_PORTS-1:0]            read_grant;
  logic          [EP_PORTS-1:0]            write_grant;

  logic                                    request_valid;
  cm_mem_read_t                            request;
  logic                                    beat_valid;
  cm_mem_write_t                           beat;

  // buffer lookup and forwarding
  logic                                    lookup_valid;
  cm_laddr_t                               lookup_addr;
  logic                                    lookup_forward;
  cm_wb_entry_t                            lookup_entry;
  cm_wb_mask_t                             lookup_wait;
  cm_wb_mask_t                             write_done;
  logic                                    forward_read;
  cm_wb_entry_t                            forward_read_entry;
  cm_mem_beat_t  [   BEATS-1:0]            forward_data;

  // output ports
  logic          [EP_PORTS-1:0]            start_ok;
  logic          [EP_PORTS-1:0]            line_valid;
  cm_flit_t      [EP_PORTS-1:0][BEATS-1:0] line_flit;
  logic          [EP_PORTS-1:0]            ack_valid;
  cm_flit_t      [EP_PORTS-1:0]            ack_flit;
  logic          [EP_PORTS-1:0]            ack_taken;
  logic          [EP_PORTS-1:0]            line_sent;
  cm_mem_read_t  [EP_PORTS-1:0]            line_sent_read;

  // fill sent merge
  sent_t         [EP_PORTS-1:0]            sent_done;
  sent_t         [EP_PORTS-1:0]            sent_pending_q;
  sent_t         [EP_PORTS-1:0]            sent_pending_d;
  logic          [EP_PORTS-1:0]            sent_free;
  logic          [EP_PORTS-1:0]            sent_take_pending;
  logic          [EP_PORTS-1:0]            sent_take_done;
  logic                                    sent_turn_q;
  logic                                    sent_turn_d;
  sent_t                                   sent_q;
  sent_t                                   sent_d;

  // error events
  logic                                    read_error;
  cm_laddr_t                               read_error_addr;
  logic                                    write_error_valid;
  cm_laddr_t                               write_error_addr;
  logic                                    write_error_taken;
  logic                                    error_valid_q;
  logic                                    error_write_q;
  cm_laddr_t                               error_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Each locator issues at most one read every other cycle and the tracker takes one read per
  // cycle from the two queues in turn, so a queue of two never overflows.
  for (genvar source = 0; source < EP_PORTS; source++) begin : g_read_source
    localparam int unsigned BANKSET = 2 * source + PORT;

    cm_miss_read_t       read;
    logic          [1:0] read_queue_count;
    logic                unused_read;

    assign read = miss_read_i[source];
    assign read_push[source] = read.valid;

    always_comb begin
      read_push_data[source] = '0;
      read_push_data[source].addr = read.addr;
      read_push_data[source].mshr = read.mshr;
      read_push_data[source].fill = read.fill;
      read_push_data[source].bank = read.bank;
      read_push_data[source].dst = ep_bank(read.bank, cm_bankset_t'(BANKSET), NUM_CORES);
    end

    cm_fifo #(
        .T    (cm_mem_read_t),
        .DEPTH(2)
    ) u_read_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (read_push[source]),
        .in_ready_o (read_queue_ready[source]),
        .in_data_i  (read_push_data[source]),
        .out_valid_o(read_queue_valid[source]),
        .out_ready_i(read_queue_pop[source]),
        .out_data_o (read_queue_data[source]),
        .count_o    (read_queue_count)
    );

    assign unused_read = ^read_queue_count;

    `CM_ASSERT_NEVER(read_source_absent, read.valid && BANKSET >= NUM_BANKSETS)
    `CM_ASSERT_NEVER(read_queue_overflow, read_push[source] && !read_queue_ready[source])
    `CM_ASSERT(read_source_bankset,
               read.valid |-> addr_bankset(read.addr, NUM_BANKSETS) == cm_bankset_t'(BANKSET))
    `CM_ASSERT(read_source_bank, read.valid |-> read.bank <= cm_bank_t'(NUM_CORES))
  end

  // receive side, write-back data only
  for (genvar port = 0; port < EP_PORTS; port++) begin : g_rx
    cm_hdr_t       header;
    logic    [1:0] write_queue_count;
    logic          unused_rx;

    assign header = ep_rx_flit_i[port].hdr;

    assign rx_write[port] = ep_rx_valid_i[port] && header.cls == CLASS_REQ &&
        header.op == OP_MEM_WRITE;

    always_comb begin
      rx_write_data[port] = '0;
      rx_write_data[port].addr = header.addr;
      rx_write_data[port].src = header.src;
      rx_write_data[port].beat = header.beat;
      rx_write_data[port].poison = header.poison;
      rx_write_data[port].data = ep_rx_flit_i[port].data;
    end

    // the response and snoop classes carry nothing for this unit
    assign ep_rx_ready_o[port][CLASS_REQ] = active_q && write_queue_ready[port];
    assign ep_rx_ready_o[port][CLASS_SNP] = 1'b1;
    assign ep_rx_ready_o[port][CLASS_RSP] = 1'b1;

    cm_fifo #(
        .T    (cm_mem_write_t),
        .DEPTH(2)
    ) u_write_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rx_write[port] && ep_rx_ready_o[port][CLASS_REQ]),
        .in_ready_o (write_queue_ready[port]),
        .in_data_i  (rx_write_data[port]),
        .out_valid_o(write_queue_valid[port]),
        .out_ready_i(write_queue_pop[port]),
        .out_data_o (write_queue_data[port]),
        .count_o    (write_queue_count)
    );

    assign unused_rx = ^{header, write_queue_count};

    `CM_ASSERT_NEVER(rx_unexpected_class, ep_rx_valid_i[port] && header.cls != CLASS_REQ)
    `CM_ASSERT_NEVER(rx_unexpected_op,
                     ep_rx_valid_i[port] && header.cls == CLASS_REQ && !rx_write[port])
    `CM_ASSERT_NEVER(
        rx_not_ready,
        ep_rx_valid_i[port] && header.cls == CLASS_REQ && !ep_rx_ready_o[port][CLASS_REQ])
  end

  // one read and one write-back flit per cycle
  cm_rr_arbiter #(
      .N(EP_PORTS)
  ) u_read_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(read_queue_valid),
      .grant_o  (read_grant),
      .advance_i(1'b1)
  );

  cm_rr_arbiter #(
      .N(EP_PORTS)
  ) u_write_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(write_queue_valid),
      .grant_o  (write_grant),
      .advance_i(1'b1)
  );

  assign read_queue_pop = read_grant;
  assign write_queue_pop = write_grant;
  assign request_valid = |read_grant;
  assign request = read_grant[1] ? read_queue_data[1] : read_queue_data[0];
  assign beat_valid = |write_grant;
  assign beat = write_grant[1] ? write_queue_data[1] : write_queue_data[0];

  cm_mem_if_read #(
      .PORT(PORT)
  ) u_read (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_i),
      .request_valid_i     (request_valid),
      .request_i           (request),
      .lookup_valid_o      (lookup_valid),
      .lookup_addr_o       (lookup_addr),
      .lookup_forward_i    (lookup_forward),
      .lookup_entry_i      (lookup_entry),
      .lookup_wait_i       (lookup_wait),
      .write_done_i        (write_done),
      .forward_read_o      (forward_read),
      .forward_read_entry_o(forward_read_entry),
      .forward_data_i      (forward_data),
      .start_ok_i          (start_ok),
      .line_valid_o        (line_valid),
      .line_flit_o         (line_flit),
      .sent_valid_o        (line_sent),
      .sent_read_o         (line_sent_read),
      .read_error_o        (read_error),
      .read_error_addr_o   (read_error_addr),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_ruser_i       (m_axi_ruser_i)
  );

  cm_mem_if_wb #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .PORT        (PORT)
  ) u_wb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_i),
      .beat_valid_i        (beat_valid),
      .beat_i              (beat),
      .lookup_valid_i      (lookup_valid),
      .lookup_addr_i       (lookup_addr),
      .lookup_forward_o    (lookup_forward),
      .lookup_entry_o      (lookup_entry),
      .lookup_wait_o       (lookup_wait),
      .write_done_o        (write_done),
      .forward_read_i      (forward_read),
      .forward_read_entry_i(forward_read_entry),
      .forward_data_o      (forward_data),
      .ack_valid_o         (ack_valid),
      .ack_flit_o          (ack_flit),
      .ack_taken_i         (ack_taken),
      .wb_credit_o         (wb_credit_o),
      .write_error_valid_o (write_error_valid),
      .write_error_addr_o  (write_error_addr),
      .write_error_taken_i (write_error_taken),
      .read_issue_i        (m_axi_arvalid_o && m_axi_arready_i),
      .read_issue_line_i   (m_axi_araddr_o[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .drain_request_i     (drain_request_i),
      .drain_done_o        (drain_done_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awuser_o      (m_axi_awuser_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_wuser_o       (m_axi_wuser_o),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i)
  );

  // transmit side, response class only
  for (genvar port = 0; port < EP_PORTS; port++) begin : g_tx
    cm_mem_if_tx u_tx (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .line_valid_i(line_valid[port]),
        .line_flit_i (line_flit[port]),
        .ack_valid_i (ack_valid[port]),
        .ack_flit_i  (ack_flit[port]),
        .ack_taken_o (ack_taken[port]),
        .sent_free_i (sent_free[port]),
        .start_ok_o  (start_ok[port]),
        .tx_valid_o  (ep_tx_valid_o[port][CLASS_RSP]),
        .tx_flit_o   (ep_tx_flit_o[port][CLASS_RSP]),
        .tx_ready_i  (ep_tx_ready_i[port][CLASS_RSP])
    );

    assign ep_tx_valid_o[port][CLASS_REQ] = 1'b0;
    assign ep_tx_flit_o[port][CLASS_REQ] = '0;
    assign ep_tx_valid_o[port][CLASS_SNP] = 1'b0;
    assign ep_tx_flit_o[port][CLASS_SNP] = '0;

    assign sent_done[port].valid = line_sent[port];
    assign sent_done[port].bankset = addr_bankset(line_sent_read[port].addr, NUM_BANKSETS);
    assign sent_done[port].mshr = line_sent_read[port].mshr;
    assign sent_free[port] = !sent_pending_q[port].valid;

    logic   tx_valid;
    cm_ep_t tx_dst;
    cm_ep_t tx_src;
    logic   unused_tx;

    assign tx_valid = ep_tx_valid_o[port][CLASS_RSP];
    assign tx_dst = ep_tx_flit_o[port][CLASS_RSP].hdr.dst;
    assign tx_src = ep_tx_flit_o[port][CLASS_RSP].hdr.src;
    assign unused_tx = ^{ep_tx_ready_i[port][CLASS_REQ], ep_tx_ready_i[port][CLASS_SNP], tx_dst[5:3],
                         tx_dst[0]};

    `CM_ASSERT(tx_port_fixed, tx_valid |-> mem_tx_port(tx_dst[2:1]) == port[0])
    `CM_ASSERT(tx_source, tx_valid |-> tx_src == SELF)
    `CM_ASSERT_NEVER(fill_sent_overflow,
                     sent_done[port].valid && !sent_take_done[port] &&
                     sent_pending_q[port].valid && !sent_take_pending[port])
  end

  // fill sent, one per cycle, waiting ones first and the two ports in turn
  always_comb begin
    sent_take_pending = '0;
    sent_take_done = '0;
    sent_turn_d = sent_turn_q;
    if (sent_pending_q[0].valid && (!sent_pending_q[1].valid || !sent_turn_q)) begin
      sent_take_pending[0] = 1'b1;
      sent_turn_d = 1'b1;
    end else if (sent_pending_q[1].valid) begin
      sent_take_pending[1] = 1'b1;
      sent_turn_d = 1'b0;
    end else if (sent_done[0].valid) begin
      sent_take_done[0] = 1'b1;
    end else if (sent_done[1].valid) begin
      sent_take_done[1] = 1'b1;
    end
  end

  always_comb begin
    sent_d = '0;
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      if (sent_take_pending[port]) begin
        sent_d = sent_pending_q[port];
      end
      if (sent_take_done[port]) begin
        sent_d = sent_done[port];
      end
      sent_pending_d[port] = sent_pending_q[port];
      if (sent_take_pending[port]) begin
        sent_pending_d[port] = '0;
      end
      if (sent_done[port].valid && !sent_take_done[port]) begin
        sent_pending_d[port] = sent_done[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      sent_pending_q <= '0;
      sent_turn_q <= 1'b0;
    end else begin
      sent_q <= sent_d;
      sent_pending_q <= sent_pending_d;
      sent_turn_q <= sent_turn_d;
    end
  end

  assign fill_sent_o.valid = sent_q.valid;
  assign fill_sent_o.bankset = sent_q.bankset;
  assign fill_sent_o.mshr = sent_q.mshr;

  // error events, a read error first and a write error held with bready low
  assign write_error_taken = write_error_valid && !read_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_write_q <= 1'b0;
      error_addr_q  <= '0;
    end else begin
      error_valid_q <= read_error || write_error_valid;
      error_write_q <= !read_error && write_error_valid;
      if (read_error) begin
        error_addr_q <= read_error_addr;
      end else if (write_error_valid) begin
        error_addr_q <= write_error_addr;
      end
    end
  end

  assign axi_error_valid_o = error_valid_q;
  assign axi_error_write_o = error_write_q;
  assign axi_error_addr_o  = error_addr_q;

  `CM_ASSERT_INIT(mem_if_port_valid, PORT < MEM_PORTS)
  `CM_ASSERT_INIT(
      mem_if_build_valid,
      (NUM_BANKSETS >= 2) && (NUM_BANKSETS <= MAX_BANKSETS) && (NUM_CORES == 4 || NUM_CORES == 8) && (BANK_KB >= 32))
  `CM_ASSERT_INIT(mem_if_read_capacity, port_banksets(NUM_BANKSETS, PORT) * MAX_MSHRS <= AXI_READS)
  `CM_ASSERT_KNOWN(mem_if_axi_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o,
                                            m_axi_bready_o, m_axi_rready_o})
  `CM_ASSERT_KNOWN(mem_if_sideband_known, {fill_sent_o.valid, wb_credit_o, axi_error_valid_o})
  `CM_ASSERT(mem_if_no_issue_before_init,
             !init_done_i |-> !(m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o))

endmodule
