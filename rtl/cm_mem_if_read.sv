`include "cm_assert.svh"

module cm_mem_if_read
  import cm_pkg::*;
  import cm_mem_if_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // read requests
    input logic         request_valid_i,
    input cm_mem_read_t request_i,

    // write-back buffer lookup
    output logic         lookup_valid_o,
    output cm_laddr_t    lookup_addr_o,
    input  logic         lookup_forward_i,
    input  cm_wb_entry_t lookup_entry_i,
    input  cm_wb_mask_t  lookup_wait_i,
    input  cm_wb_mask_t  write_done_i,

    // data read from the write-back buffer
    output logic                     forward_read_o,
    output cm_wb_entry_t             forward_read_entry_o,
    input  cm_mem_beat_t [BEATS-1:0] forward_data_i,

    // fill lines to the output ports
    input  logic     [EP_PORTS-1:0]            start_ok_i,
    output logic     [EP_PORTS-1:0]            line_valid_o,
    output cm_flit_t [EP_PORTS-1:0][BEATS-1:0] line_flit_o,

    // a line that left the tracker for its output port
    output logic         [EP_PORTS-1:0] sent_valid_o,
    output cm_mem_read_t [EP_PORTS-1:0] sent_read_o,

    // read error event
    output logic      read_error_o,
    output cm_laddr_t read_error_addr_o,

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
    input  logic                  m_axi_ruser_i
);

  localparam cm_ep_t SELF = ep_mem(PORT[0]);

  typedef logic [AXI_READS-1:0] read_mask_t;

  typedef struct packed {
    cm_mem_read_t read;
    logic         error;
  } line_t;

  typedef struct packed {
    logic         valid;
    cm_read_id_t  id;
    cm_mem_beat_t beat;
  } first_beat_t;

  logic                                    active_q;

  // read tracker, indexed by the axi read id
  cm_mem_read_t [AXI_READS-1:0]            entry_q;
  cm_mem_read_t [AXI_READS-1:0]            entry_d;
  cm_wb_entry_t [AXI_READS-1:0]            wb_entry_q;
  cm_wb_entry_t [AXI_READS-1:0]            wb_entry_d;
  cm_wb_mask_t  [AXI_READS-1:0]            wait_q;
  cm_wb_mask_t  [AXI_READS-1:0]            wait_d;
  read_mask_t                              valid_q;
  read_mask_t                              valid_d;
  read_mask_t                              need_ar_q;
  read_mask_t                              need_ar_d;
  read_mask_t                              outstanding_q;
  read_mask_t                              outstanding_d;
  read_mask_t                              first_seen_q;
  read_mask_t                              first_seen_d;
  read_mask_t                              ready_q;
  read_mask_t                              ready_d;
  read_mask_t                              forward_q;
  read_mask_t                              forward_d;
  read_mask_t                              error_q;
  read_mask_t                              error_d;

  // intake
  cm_read_id_t                             alloc_id;
  logic                                    request_wait;
  logic                                    request_ar;

  // read address
  read_mask_t                              ar_candidates;
  read_mask_t                              ar_grant;
  cm_read_id_t                             ar_grant_id;
  logic                                    ar_free;
  logic                                    ar_load_queued;
  logic                                    ar_load_direct;
  logic                                    ar_valid_q;
  cm_read_id_t                             ar_id_q;
  cm_laddr_t                               ar_addr_q;

  // read data
  logic                                    r_fire;
  cm_read_id_t                             r_id;
  logic                                    r_second;
  logic                                    r_error;
  logic                                    line_error;
  cm_mem_read_t                            r_entry;
  cm_mem_beat_t                            r_beat;
  first_beat_t                             first_q;
  logic         [ EP_PORTS-1:0]            fast;
  logic         [ EP_PORTS-1:0]            queued;
  cm_flit_t     [    BEATS-1:0]            fast_flit;

  // stored lines are read ahead into one line register per port
  logic         [ EP_PORTS-1:0]            fetch_open;
  read_mask_t                              fetch_candidates;
  read_mask_t                              fetch_grant;
  cm_read_id_t                             fetch_id;
  logic                                    fetch_port;
  logic                                    fetch;
  logic                                    fetch_forward_q;
  cm_mem_beat_t [    BEATS-1:0]            ram_rdata;
  cm_mem_beat_t [    BEATS-1:0]            fetched;
  logic         [ EP_PORTS-1:0]            line_valid_q;
  logic         [ EP_PORTS-1:0]            line_fresh_q;
  line_t        [ EP_PORTS-1:0]            line_q;
  cm_mem_beat_t [ EP_PORTS-1:0][BEATS-1:0] line_data_q;
  cm_mem_beat_t [ EP_PORTS-1:0][BEATS-1:0] line_data;
  logic         [ EP_PORTS-1:0]            port_open;
  logic         [ EP_PORTS-1:0]            launch;
  cm_flit_t     [ EP_PORTS-1:0][BEATS-1:0] line_flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // intake
  assign alloc_id = read_first(~valid_q);
  assign request_wait = |(lookup_wait_i & ~write_done_i);
  assign request_ar = request_valid_i && !lookup_forward_i;
  assign lookup_valid_o = request_valid_i;
  assign lookup_addr_o = request_i.addr;

  // read address, queued reads first, a new read straight into an idle register
  always_comb begin
    for (int unsigned id = 0; id < AXI_READS; id++) begin
      ar_candidates[id] = need_ar_q[id] && (wait_q[id] == '0);
    end
  end

  cm_rr_arbiter #(
      .N(AXI_READS)
  ) u_ar_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ar_candidates),
      .grant_o  (ar_grant),
      .advance_i(ar_load_queued)
  );

  assign ar_grant_id = read_first(ar_grant);
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign ar_load_queued = init_done_i && ar_free && (ar_candidates != '0);
  assign ar_load_direct = init_done_i && ar_free && (ar_candidates == '0) && request_ar &&
      !request_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
    end else begin
      if (ar_load_queued) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ar_grant_id;
        ar_addr_q <= entry_q[ar_grant_id].addr;
      end else if (ar_load_direct) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= alloc_id;
        ar_addr_q <= request_i.addr;
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr_o = {ar_addr_q, LINE_OFFSET_W'(0)};
  assign m_axi_arlen_o = AXI_LEN_LINE;
  assign m_axi_arsize_o = AXI_SIZE_BEAT;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // read data, always accepted because every id owns two beats of storage
  assign m_axi_rready_o = active_q;
  assign r_fire = m_axi_rvalid_i && active_q;
  assign r_id = cm_read_id_t'(m_axi_rid_i);
  assign r_second = first_seen_q[r_id];
  assign r_error = m_axi_rresp_i[1];
  assign line_error = error_q[r_id] || r_error;
  assign r_entry = entry_q[r_id];
  assign r_beat.poison = m_axi_ruser_i;
  assign r_beat.data = m_axi_rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (r_fire && !r_second) begin
      first_q.valid <= 1'b1;
      first_q.id <= r_id;
      first_q.beat <= r_beat;
    end
  end

  // a line whose first beat is still in the holding register skips the buffer
  always_comb begin
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      queued[port] = line_valid_q[port];
      for (int unsigned id = 0; id < AXI_READS; id++) begin
        if (ready_q[id] && mem_tx_port(entry_q[id].dst[2:1]) == port[0]) begin
          queued[port] = 1'b1;
        end
      end
      fast[port] = r_fire && r_second && first_q.valid && first_q.id == r_id &&
          mem_tx_port(r_entry.dst[2:1]) == port[0] && start_ok_i[port] && !queued[port];
    end
  end

  // an error on either beat poisons both
  assign fast_flit[0] = fill_flit(
      r_entry, 1'b0, first_q.beat.poison || line_error, first_q.beat.data, SELF
  );
  assign fast_flit[1] = fill_flit(r_entry, 1'b1, m_axi_ruser_i || line_error, m_axi_rdata_i, SELF);

  assign read_error_o = r_fire && r_second && line_error;
  assign read_error_addr_o = r_entry.addr;

  // Read ahead. A port whose line register is empty takes the next stored line for it, chosen
  // from registered state only, so the buffer addresses never depend on the fabric's ready.
  always_comb begin
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      fetch_open[port] = !line_valid_q[port];
    end
    for (int unsigned id = 0; id < AXI_READS; id++) begin
      fetch_candidates[id] = ready_q[id] && fetch_open[mem_tx_port(entry_q[id].dst[2:1])];
    end
  end

  cm_rr_arbiter #(
      .N(AXI_READS)
  ) u_fetch_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(fetch_candidates),
      .grant_o  (fetch_grant),
      .advance_i(fetch)
  );

  assign fetch = fetch_candidates != '0;
  assign fetch_id = read_first(fetch_grant);
  assign fetch_port = mem_tx_port(entry_q[fetch_id].dst[2:1]);
  assign forward_read_o = fetch && forward_q[fetch_id];
  assign forward_read_entry_o = wb_entry_q[fetch_id];

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_store
    cm_ram_1r1w #(
        .DEPTH(AXI_READS),
        .WIDTH($bits(cm_mem_beat_t))
    ) u_ram (
        .clk_i  (clk_i),
        .read_i (fetch && !forward_q[fetch_id]),
        .raddr_i(fetch_id),
        .rdata_o(ram_rdata[beat]),
        .write_i(r_fire && (r_second == beat[0])),
        .waddr_i(r_id),
        .wdata_i(r_beat)
    );

    assign fetched[beat] = fetch_forward_q ? forward_data_i[beat] : ram_rdata[beat];
  end

  // the data of a fresh line is still at the buffer outputs and is kept from the next cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_forward_q <= 1'b0;
      line_valid_q <= '0;
      line_fresh_q <= '0;
      line_q <= '0;
    end else begin
      if (fetch) begin
        fetch_forward_q <= forward_q[fetch_id];
      end
      for (int unsigned port = 0; port < EP_PORTS; port++) begin
        line_fresh_q[port] <= fetch && fetch_port == port[0];
        if (fetch && fetch_port == port[0]) begin
          line_valid_q[port] <= 1'b1;
          line_q[port].read  <= entry_q[fetch_id];
          line_q[port].error <= error_q[fetch_id];
        end else if (launch[port]) begin
          line_valid_q[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      if (line_fresh_q[port]) begin
        line_data_q[port] <= fetched;
      end
    end
  end

  // launch a line register to its idle port
  always_comb begin
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      port_open[port] = start_ok_i[port] && !fast[port];
      launch[port] = line_valid_q[port] && port_open[port];
      line_data[port] = line_fresh_q[port] ? fetched : line_data_q[port];
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        line_flit[port][beat] = fill_flit(
          line_q[port].read,
          beat[0],
          line_data[port][beat].poison || line_q[port].error,
          line_data[port][beat].data,
          SELF
        );
      end
      line_valid_o[port] = fast[port] || launch[port];
      line_flit_o[port]  = fast[port] ? fast_flit : line_flit[port];
    end
  end

  // The tracker entry is free once its line is in a line register, and FillSent is sent once the
  // line is in the output register, so it need not wait for the mesh to take the two flits.
  always_comb begin
    for (int unsigned port = 0; port < EP_PORTS; port++) begin
      sent_valid_o[port] = fast[port] || launch[port];
      sent_read_o[port]  = fast[port] ? r_entry : line_q[port].read;
    end
  end

  // tracker update
  always_comb begin
    entry_d = entry_q;
    wb_entry_d = wb_entry_q;
    valid_d = valid_q;
    need_ar_d = need_ar_q;
    outstanding_d = outstanding_q;
    first_seen_d = first_seen_q;
    ready_d = ready_q;
    forward_d = forward_q;
    error_d = error_q;
    for (int unsigned id = 0; id < AXI_READS; id++) begin
      wait_d[id] = wait_q[id] & ~write_done_i;
    end

    if (request_valid_i) begin
      entry_d[alloc_id] = request_i;
      wb_entry_d[alloc_id] = lookup_entry_i;
      wait_d[alloc_id] = lookup_forward_i ? '0 : (lookup_wait_i & ~write_done_i);
      valid_d[alloc_id] = 1'b1;
      need_ar_d[alloc_id] = request_ar && !ar_load_direct;
      outstanding_d[alloc_id] = ar_load_direct;
      first_seen_d[alloc_id] = 1'b0;
      ready_d[alloc_id] = lookup_forward_i;
      forward_d[alloc_id] = lookup_forward_i;
      error_d[alloc_id] = 1'b0;
    end

    if (ar_load_queued) begin
      need_ar_d[ar_grant_id] = 1'b0;
      outstanding_d[ar_grant_id] = 1'b1;
    end

    if (r_fire && !r_second) begin
      first_seen_d[r_id] = 1'b1;
      error_d[r_id] = r_error;
    end

    if (r_fire && r_second) begin
      first_seen_d[r_id] = 1'b0;
      outstanding_d[r_id] = 1'b0;
      error_d[r_id] = line_error;
      if (|fast) begin
        valid_d[r_id] = 1'b0;
      end else begin
        ready_d[r_id] = 1'b1;
      end
    end

    if (fetch) begin
      valid_d[fetch_id]   = 1'b0;
      ready_d[fetch_id]   = 1'b0;
      forward_d[fetch_id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      need_ar_q <= '0;
      outstanding_q <= '0;
      first_seen_q <= '0;
      ready_q <= '0;
      forward_q <= '0;
      error_q <= '0;
      wait_q <= '0;
      entry_q <= '0;
      wb_entry_q <= '0;
    end else begin
      valid_q <= valid_d;
      need_ar_q <= need_ar_d;
      outstanding_q <= outstanding_d;
      first_seen_q <= first_seen_d;
      ready_q <= ready_d;
      forward_q <= forward_d;
      error_q <= error_d;
      wait_q <= wait_d;
      entry_q <= entry_d;
      wb_entry_q <= wb_entry_d;
    end
  end

  `CM_ASSERT_INIT(read_id_width, READ_ID_W == AXI_ID_W)
  `CM_ASSERT_NEVER(read_credit_overflow, request_valid_i && valid_q == '1)
  `CM_ASSERT(read_data_expected, r_fire |-> outstanding_q[r_id])
  `CM_ASSERT(read_last_beat, r_fire |-> (m_axi_rlast_i == r_second))
  `CM_ASSERT(read_id_unique, ar_load_queued |-> !outstanding_q[ar_grant_id])
  `CM_ASSERT(read_fast_single, $onehot0(fast))
  `CM_ASSERT(read_sent_starts_line, (sent_valid_o & ~start_ok_i) == '0)
  `CM_ASSERT(read_ready_idle, (ready_q & (need_ar_q | outstanding_q)) == '0)
  `CM_ASSERT(read_tracker_consistent,
             ((need_ar_q | outstanding_q | ready_q | forward_q) & ~valid_q) == '0)
  `CM_ASSERT_HANDSHAKE(read_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                   m_axi_arlen_o, m_axi_arsize_o,
                                                                   m_axi_arburst_o})
  `CM_ASSERT_HANDSHAKE(read_r, m_axi_rvalid_i, m_axi_rready_o, {
                       m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i, m_axi_ruser_i})
  `CM_ASSERT_KNOWN(read_control_known, {m_axi_rvalid_i, request_valid_i, fetch, ar_valid_q})
  `CM_ASSERT_NEVER(read_fetch_full, fetch && line_valid_q[fetch_port])
  `CM_ASSERT(read_fresh_valid, (line_fresh_q & ~line_valid_q) == '0)
  `CM_COVER(read_fast_path, |fast)
  `CM_COVER(read_interleaved, r_fire && r_second && first_q.id != r_id)
  `CM_COVER(read_forwarded, fetch && forward_q[fetch_id])
  `CM_COVER(read_line_waits, (line_valid_q & ~line_fresh_q) != '0)

endmodule
