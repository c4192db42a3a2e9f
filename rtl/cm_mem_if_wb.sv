`include "cm_assert.svh"

module cm_mem_if_wb
  import cm_pkg::*;
  import cm_mem_if_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // write-back flits
    input logic          beat_valid_i,
    input cm_mem_write_t beat_i,

    // read lookup
    input  logic         lookup_valid_i,
    input  cm_laddr_t    lookup_addr_i,
    output logic         lookup_forward_o,
    output cm_wb_entry_t lookup_entry_o,
    output cm_wb_mask_t  lookup_wait_o,
    output cm_wb_mask_t  write_done_o,

    // buffered data for a forwarded read, the cycle after the request
    input  logic                     forward_read_i,
    input  cm_wb_entry_t             forward_read_entry_i,
    output cm_mem_beat_t [BEATS-1:0] forward_data_o,

    // write-back acknowledgments, one per output port
    output logic     [EP_PORTS-1:0] ack_valid_o,
    output cm_flit_t [EP_PORTS-1:0] ack_flit_o,
    input  logic     [EP_PORTS-1:0] ack_taken_i,

    // write-back credits by bankset
    output logic [MAX_BANKSETS-1:0][1:0] wb_credit_o,

    // write error event
    output logic      write_error_valid_o,
    output cm_laddr_t write_error_addr_o,
    input  logic      write_error_taken_i,

    // read address handshake, checked against pending writes
    input logic      read_issue_i,
    input cm_laddr_t read_issue_line_i,

    // The maintenance unit holds drain_request_i until drain_done_o. The writes held or issued
    // when the request is taken are marked, and drain_done_o rises once each has its B response.
    input  logic drain_request_i,
    output logic drain_done_o,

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
    input  logic [         1:0] m_axi_bresp_i
);

  localparam int unsigned ENTRIES = WB_BUFFER_DEPTH;
  localparam cm_ep_t SELF = ep_mem(PORT[0]);

  typedef struct packed {
    cm_laddr_t        addr;
    cm_ep_t           src;
    logic [BEATS-1:0] poison;
  } entry_t;

  typedef struct packed {
    logic         valid;
    cm_wb_entry_t entry;
    logic         beat;
  } w_read_t;

  typedef struct packed {
    logic         valid;
    cm_wb_entry_t entry;
    logic         beat;
    cm_mem_beat_t word;
  } w_item_t;

  logic                                 active_q;

  // buffer entries
  entry_t       [     ENTRIES-1:0]      entry_q;
  entry_t       [     ENTRIES-1:0]      entry_d;
  cm_wb_mask_t                          valid_q;
  cm_wb_mask_t                          valid_d;
  cm_wb_mask_t                          full_q;
  cm_wb_mask_t                          full_d;
  cm_wb_mask_t                          cancelled_q;
  cm_wb_mask_t                          cancelled_d;
  cm_wb_mask_t                          issued_q;
  cm_wb_mask_t                          issued_d;
  cm_wb_mask_t                          sent_q;
  cm_wb_mask_t                          sent_d;
  cm_wb_mask_t                          ack_q;
  cm_wb_mask_t                          ack_d;
  cm_wb_mask_t                          forward_q;
  cm_wb_mask_t                          forward_d;
  cm_wb_mask_t  [     ENTRIES-1:0]      wait_q;
  cm_wb_mask_t  [     ENTRIES-1:0]      wait_d;

  // write tracker, one slot per axi write id
  cm_wb_mask_t                          pending_q;
  cm_wb_mask_t                          pending_d;
  cm_laddr_t    [     ENTRIES-1:0]      pending_addr_q;
  cm_laddr_t    [     ENTRIES-1:0]      pending_addr_d;

  // intake
  logic                                 beat_first;
  logic                                 beat_second;
  cm_wb_mask_t                          alloc_open;
  cm_wb_entry_t                         alloc_id;
  cm_wb_mask_t                          same_line;
  cm_wb_mask_t                          same_pending;
  cm_wb_mask_t                          supersede;
  cm_wb_mask_t                          second_match;
  cm_wb_entry_t                         second_id;
  cm_wb_mask_t                          new_wait;

  // lookup
  cm_wb_mask_t                          lookup_line;
  cm_wb_mask_t                          lookup_newest;

  // release
  cm_wb_mask_t                          freeable;
  cm_wb_entry_t                         free_id;
  logic                                 free;
  logic         [MAX_BANKSETS-1:0][1:0] credit_q;
  logic         [MAX_BANKSETS-1:0][1:0] credit_d;

  // write address
  cm_wb_mask_t                          aw_candidates;
  cm_wb_mask_t                          aw_grant;
  cm_wb_entry_t                         aw_grant_id;
  logic                                 aw_free;
  logic                                 aw_load;
  logic                                 aw_valid_q;
  cm_wb_entry_t                         aw_id_q;
  cm_laddr_t                            aw_addr_q;
  logic                                 aw_user_q;

  // write data
  logic                                 order_ready;
  logic         [    WB_ENTRY_W:0]      order_count;
  logic                                 order_valid;
  cm_wb_entry_t                         order_head;
  logic                                 order_pop;
  logic                                 w_beat_q;
  logic                                 w_read;
  w_read_t                              w_read_q;
  w_item_t                              w_head_q;
  w_item_t                              w_head_d;
  w_item_t                              w_skid_q;
  w_item_t                              w_skid_d;
  w_item_t                              w_landing;
  logic                                 w_accept;
  logic         [             1:0]      w_occupancy;
  cm_mem_beat_t [       BEATS-1:0]      ram_rdata;

  // write response
  logic                                 b_fire;
  cm_wb_entry_t                         b_id;
  logic                                 error_valid_q;
  cm_laddr_t                            error_addr_q;

  // drain marks
  logic                                 drain_taken_q;
  logic                                 drain_start;
  cm_wb_mask_t                          mark_entry_q;
  cm_wb_mask_t                          mark_entry_d;
  cm_wb_mask_t                          mark_pending_q;
  cm_wb_mask_t                          mark_pending_d;

  // acknowledgments
  cm_wb_mask_t  [    EP_PORTS-1:0]      ack_request;
  cm_wb_mask_t  [    EP_PORTS-1:0]      ack_grant;
  cm_wb_entry_t [    EP_PORTS-1:0]      ack_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // intake matches
  assign beat_first = beat_valid_i && !beat_i.beat;
  assign beat_second = beat_valid_i && beat_i.beat;
  // The write ID is the entry number, so an entry whose last write still waits for B cannot
  // issue. A free entry with no write pending is taken first.
  assign alloc_open = ~valid_q & ~pending_q;
  assign alloc_id = (alloc_open != '0) ? wb_first(alloc_open) : wb_first(~valid_q);
  assign second_id = wb_first(second_match);

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      same_line[entry] = entry_q[entry].addr == beat_i.addr;
      same_pending[entry] = pending_q[entry] && pending_addr_q[entry] == beat_i.addr;
      // The sub-banks of a hub bank share its endpoint, and their write-backs can interleave
      // in the mesh, so a second beat is matched by its line as well as by its source.
      second_match[entry] = valid_q[entry] && !full_q[entry] && entry_q[entry].src == beat_i.src &&
          same_line[entry];

      // data not yet handed to the address channel is replaced
      supersede[entry] = beat_first && valid_q[entry] && full_q[entry] && !cancelled_q[entry] &&
          !issued_q[entry] && !(aw_load && aw_grant[entry]) && same_line[entry];

      // a write already issued must see its response before this one is issued
      new_wait[entry] = (same_pending[entry] && !write_done_o[entry]) ||
          (aw_load && aw_grant[entry] && same_line[entry]);
    end
  end

  // lookup for reads
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lookup_line[entry] = valid_q[entry] && full_q[entry] && !cancelled_q[entry] &&
          !sent_q[entry] && entry_q[entry].addr == lookup_addr_i;
      lookup_wait_o[entry] = pending_q[entry] && pending_addr_q[entry] == lookup_addr_i;
    end
  end

  // the newest copy of a line is the one not yet issued
  assign lookup_newest = lookup_line & ~issued_q;
  assign lookup_forward_o = lookup_line != '0;
  assign lookup_entry_o = (lookup_newest != '0) ? wb_first(lookup_newest) : wb_first(lookup_line);

  // release one entry per cycle once its data has left and nothing refers to it
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      freeable[entry] = valid_q[entry] && (cancelled_q[entry] || sent_q[entry]) &&
          !ack_q[entry] && !forward_q[entry];
    end
  end

  assign free = freeable != '0;
  assign free_id = wb_first(freeable);

  always_comb begin
    credit_d = '0;
    if (free) begin
      credit_d[addr_bankset(entry_q[free_id].addr, NUM_BANKSETS)] = 2'd1;
    end
  end

  // write address
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      aw_candidates[entry] = valid_q[entry] && full_q[entry] && !cancelled_q[entry] &&
          !issued_q[entry] && (wait_q[entry] == '0) && !pending_q[entry];
    end
  end

  cm_rr_arbiter #(
      .N(ENTRIES)
  ) u_aw_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(aw_candidates),
      .grant_o  (aw_grant),
      .advance_i(aw_load)
  );

  assign aw_grant_id = wb_first(aw_grant);
  assign aw_free = !aw_valid_q || m_axi_awready_i;
  assign aw_load = init_done_i && aw_free && (aw_candidates != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_user_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_id_q <= aw_grant_id;
      aw_addr_q <= entry_q[aw_grant_id].addr;
      aw_user_q <= |entry_q[aw_grant_id].poison;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = AXI_ID_W'(aw_id_q);
  assign m_axi_awaddr_o = {aw_addr_q, LINE_OFFSET_W'(0)};
  assign m_axi_awlen_o = AXI_LEN_LINE;
  assign m_axi_awsize_o = AXI_SIZE_BEAT;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awuser_o = aw_user_q;

  // write data in address order
  cm_fifo #(
      .T    (cm_wb_entry_t),
      .DEPTH(ENTRIES)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_load),
      .in_ready_o (order_ready),
      .in_data_i  (aw_grant_id),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // a forwarded read takes both buffer ports for one cycle, and the data path waits
  assign w_accept = w_head_q.valid && m_axi_wready_i;
  assign w_occupancy = 2'(w_head_q.valid) + 2'(w_skid_q.valid) + 2'(w_read_q.valid) - 2'(w_accept);
  assign w_read = order_valid && !forward_read_i && (w_occupancy <= 2'd1);
  assign order_pop = w_read && w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
      w_read_q <= '0;
    end else begin
      if (w_read) begin
        w_beat_q <= !w_beat_q;
      end
      w_read_q.valid <= w_read;
      w_read_q.entry <= order_head;
      w_read_q.beat  <= w_beat_q;
    end
  end

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_store
    logic         ram_read;
    cm_wb_entry_t ram_raddr;

    assign ram_read  = forward_read_i || (w_read && w_beat_q == beat[0]);
    assign ram_raddr = forward_read_i ? forward_read_entry_i : order_head;

    cm_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH($bits(cm_mem_beat_t))
    ) u_ram (
        .clk_i  (clk_i),
        .read_i (ram_read),
        .raddr_i(ram_raddr),
        .rdata_o(ram_rdata[beat]),
        .write_i(beat_valid_i && beat_i.beat == beat[0]),
        .waddr_i(beat_i.beat ? second_id : alloc_id),
        .wdata_i({beat_i.poison, beat_i.data})
    );
  end

  assign forward_data_o = ram_rdata;

  always_comb begin
    w_landing.valid = w_read_q.valid;
    w_landing.entry = w_read_q.entry;
    w_landing.beat = w_read_q.beat;
    w_landing.word = ram_rdata[w_read_q.beat];

    w_head_d = w_head_q;
    w_skid_d = w_skid_q;
    if (!w_head_q.valid || w_accept) begin
      if (w_skid_q.valid) begin
        w_head_d = w_skid_q;
        w_skid_d = w_landing;
      end else begin
        w_head_d = w_landing;
      end
    end else if (w_landing.valid) begin
      w_skid_d = w_landing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_q <= '0;
      w_skid_q <= '0;
    end else begin
      w_head_q <= w_head_d;
      w_skid_q <= w_skid_d;
    end
  end

  assign m_axi_wvalid_o = w_head_q.valid;
  assign m_axi_wdata_o = w_head_q.word.data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_head_q.beat;
  assign m_axi_wuser_o = w_head_q.word.poison;

  // write response
  assign m_axi_bready_o = active_q && !error_valid_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_id = cm_wb_entry_t'(m_axi_bid_i);

  always_comb begin
    write_done_o = '0;
    if (b_fire) begin
      write_done_o[b_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_addr_q  <= '0;
    end else if (b_fire && m_axi_bresp_i[1]) begin
      error_valid_q <= 1'b1;
      error_addr_q  <= pending_addr_q[b_id];
    end else if (write_error_taken_i) begin
      error_valid_q <= 1'b0;
    end
  end

  assign write_error_valid_o = error_valid_q;
  assign write_error_addr_o  = error_addr_q;

  // acknowledgments
  for (genvar port = 0; port < EP_PORTS; port++) begin : g_ack
    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        ack_request[port][entry] = ack_q[entry] && mem_tx_port(entry_q[entry].src[2:1]) == port[0];
      end
    end

    cm_rr_arbiter #(
        .N(ENTRIES)
    ) u_ack_arbiter (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(ack_request[port]),
        .grant_o  (ack_grant[port]),
        .advance_i(ack_taken_i[port])
    );

    assign ack_id[port] = wb_first(ack_grant[port]);
    assign ack_valid_o[port] = ack_request[port] != '0;

    always_comb begin
      ack_flit_o[port] = '0;
      ack_flit_o[port].hdr.cls = CLASS_RSP;
      ack_flit_o[port].hdr.dst = entry_q[ack_id[port]].src;
      ack_flit_o[port].hdr.src = SELF;
      ack_flit_o[port].hdr.op = OP_WB_ACK;
      ack_flit_o[port].hdr.addr = entry_q[ack_id[port]].addr;
      ack_flit_o[port].hdr.last = 1'b1;
    end
  end

  // entry update
  always_comb begin
    entry_d = entry_q;
    valid_d = valid_q;
    full_d = full_q;
    cancelled_d = cancelled_q | supersede;
    issued_d = issued_q;
    sent_d = sent_q;
    ack_d = ack_q;
    forward_d = forward_q;
    pending_d = pending_q;
    pending_addr_d = pending_addr_q;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      wait_d[entry] = wait_q[entry] & ~write_done_o;
    end

    if (free) begin
      valid_d[free_id] = 1'b0;
      full_d[free_id] = 1'b0;
      cancelled_d[free_id] = 1'b0;
      issued_d[free_id] = 1'b0;
      sent_d[free_id] = 1'b0;
    end

    if (beat_first) begin
      entry_d[alloc_id].addr = beat_i.addr;
      entry_d[alloc_id].src = beat_i.src;
      entry_d[alloc_id].poison = {1'b0, beat_i.poison};
      valid_d[alloc_id] = 1'b1;
      full_d[alloc_id] = 1'b0;
      cancelled_d[alloc_id] = 1'b0;
      issued_d[alloc_id] = 1'b0;
      sent_d[alloc_id] = 1'b0;
      ack_d[alloc_id] = 1'b0;
      forward_d[alloc_id] = 1'b0;
      wait_d[alloc_id] = new_wait;
    end

    if (beat_second) begin
      entry_d[second_id].poison[1] = beat_i.poison;
      full_d[second_id] = 1'b1;
      ack_d[second_id] = 1'b1;
    end

    if (lookup_valid_i && lookup_forward_o) begin
      forward_d[lookup_entry_o] = 1'b1;
    end
    if (forward_read_i) begin
      forward_d[forward_read_entry_i] = 1'b0;
    end

    if (aw_load) begin
      issued_d[aw_grant_id] = 1'b1;
      pending_d[aw_grant_id] = 1'b1;
      pending_addr_d[aw_grant_id] = entry_q[aw_grant_id].addr;
    end

    if (w_accept && w_head_q.beat) begin
      sent_d[w_head_q.entry] = 1'b1;
    end

    if (b_fire) begin
      pending_d[b_id] = 1'b0;
    end

    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      if (ack_taken_i[port]) begin
        ack_d[ack_id[port]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      valid_q <= '0;
      full_q <= '0;
      cancelled_q <= '0;
      issued_q <= '0;
      sent_q <= '0;
      ack_q <= '0;
      forward_q <= '0;
      wait_q <= '0;
      pending_q <= '0;
      pending_addr_q <= '0;
      credit_q <= '0;
    end else begin
      entry_q <= entry_d;
      valid_q <= valid_d;
      full_q <= full_d;
      cancelled_q <= cancelled_d;
      issued_q <= issued_d;
      sent_q <= sent_d;
      ack_q <= ack_d;
      forward_q <= forward_d;
      wait_q <= wait_d;
      pending_q <= pending_d;
      pending_addr_q <= pending_addr_d;
      credit_q <= credit_d;
    end
  end

  assign wb_credit_o = credit_q;

  // drain for maintenance completion
  assign drain_start = drain_request_i && !drain_taken_q;

  // A mark follows its data: from the entry to the write id at issue, and to the newer entry
  // when a write of the same line supersedes it before issue.
  always_comb begin
    mark_entry_d   = mark_entry_q;
    mark_pending_d = mark_pending_q;
    if (drain_start) begin
      mark_entry_d   = valid_q & ~cancelled_q & ~issued_q;
      mark_pending_d = pending_q;
    end

    if (aw_load && mark_entry_d[aw_grant_id]) begin
      mark_entry_d[aw_grant_id]   = 1'b0;
      mark_pending_d[aw_grant_id] = 1'b1;
    end
    if ((supersede & mark_entry_d) != '0) begin
      mark_entry_d = mark_entry_d & ~supersede;
      mark_entry_d[alloc_id] = 1'b1;
    end
    mark_pending_d = mark_pending_d & ~write_done_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_taken_q  <= 1'b0;
      mark_entry_q   <= '0;
      mark_pending_q <= '0;
    end else begin
      drain_taken_q  <= drain_request_i;
      mark_entry_q   <= mark_entry_d;
      mark_pending_q <= mark_pending_d;
    end
  end

  assign drain_done_o = drain_taken_q && mark_entry_q == '0 && mark_pending_q == '0;

  // checks
  cm_laddr_t   issue_line;
  cm_wb_mask_t issue_conflict;
  cm_wb_mask_t lookup_partial;

  assign issue_line = read_issue_line_i;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      issue_conflict[entry] = (pending_q[entry] && pending_addr_q[entry] == issue_line) ||
          (valid_q[entry] && !cancelled_q[entry] && !sent_q[entry] &&
           entry_q[entry].addr == issue_line);
      lookup_partial[entry] = valid_q[entry] && !full_q[entry] &&
          entry_q[entry].addr == lookup_addr_i;
    end
  end

  `CM_ASSERT_INIT(wb_id_width, WB_ENTRY_W < AXI_ID_W)
  `CM_ASSERT_NEVER(wb_credit_overflow, beat_first && valid_q == '1)
  `CM_ASSERT_NEVER(wb_first_beat_open, beat_first && second_match != '0)
  `CM_ASSERT(wb_second_beat_match, beat_second |-> $onehot(second_match))
  `CM_ASSERT(wb_single_buffered, $onehot0(supersede))
  `CM_ASSERT_NEVER(wb_read_hazard, read_issue_i && issue_conflict != '0)
  `CM_ASSERT_NEVER(wb_lookup_partial, lookup_valid_i && lookup_partial != '0)
  `CM_ASSERT(wb_forward_single, (lookup_valid_i && lookup_forward_o) |-> !forward_q[lookup_entry_o])
  `CM_ASSERT(wb_order_room, aw_load |-> order_ready && order_count < (WB_ENTRY_W + 1)'(ENTRIES))
  `CM_ASSERT(wb_write_id_unique, aw_load |-> !pending_q[aw_grant_id])
  `CM_ASSERT(wb_write_response_expected,
             b_fire |-> pending_q[b_id] && m_axi_bid_i[AXI_ID_W-1:WB_ENTRY_W] == '0)
  `CM_ASSERT_NEVER(wb_skid_overflow,
                   w_skid_q.valid && w_landing.valid && w_head_q.valid && !w_accept)
  `CM_ASSERT_NEVER(wb_send_collision, forward_read_i && w_read)
  `CM_ASSERT_HANDSHAKE(wb_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                 m_axi_awlen_o, m_axi_awsize_o,
                                                                 m_axi_awburst_o, m_axi_awuser_o})
  `CM_ASSERT_HANDSHAKE(wb_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o, m_axi_wuser_o})
  `CM_ASSERT_HANDSHAKE(wb_b, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i})
  `CM_ASSERT_KNOWN(wb_control_known, {beat_valid_i, m_axi_bvalid_i, aw_valid_q, w_head_q.valid})
  `CM_ASSERT_NEVER(
      wb_free_entry_clear,
      ((full_q | cancelled_q | issued_q | sent_q | ack_q | forward_q) & ~valid_q) != '0)
  `CM_ASSERT_NEVER(wb_mark_entry_free, (mark_entry_q & ~(valid_q & ~cancelled_q & ~issued_q)) != '0)
  `CM_ASSERT_NEVER(wb_mark_pending_idle, (mark_pending_q & ~pending_q) != '0)
  `CM_ASSERT_NEVER(wb_mark_while_idle, !drain_taken_q && (mark_entry_q | mark_pending_q) != '0)
  `CM_COVER(wb_drain_waits, drain_start && (valid_q | pending_q) != '0)
  `CM_COVER(wb_mark_superseded, (supersede & mark_entry_q) != '0)
  `CM_COVER(wb_replaced, supersede != '0)
  `CM_COVER(wb_write_waits, beat_first && new_wait != '0)

endmodule
