`include "cm_assert.svh"

module cm_core_port_wb
  import cm_pkg::*;
  import cm_core_port_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input cm_core_t core_i,

    // WriteBack requests accepted from the core
    input  logic      alloc_valid_i,
    input  cm_txn_t   alloc_slot_i,
    input  cm_laddr_t alloc_addr_i,
    output logic      free_o,

    // WriteBack data beats from the core
    input logic           beat_valid_i,
    input cm_core_wdata_t beat_i,

    // Pull and completion from the rob, one of each per intake
    input logic    [CORE_INTAKES-1:0] pull_valid_i,
    input cm_txn_t                    pull_slot_i    [CORE_INTAKES],
    input cm_ep_t                     pull_dst_i     [CORE_INTAKES],
    input logic    [CORE_INTAKES-1:0] release_valid_i,
    input cm_txn_t                    release_slot_i [CORE_INTAKES],

    // OP_WB_DATA flits
    output logic     tx_valid_o,
    output cm_flit_t tx_flit_o,
    input  logic     tx_take_i
);

  typedef logic [WB_BUFFERS-1:0] buffer_mask_t;

  function automatic cm_wb_buffer_t buffer_index(input buffer_mask_t mask);
    cm_wb_buffer_t index;
    index = '0;
    for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      if (mask[buffer]) begin
        index = index | cm_wb_buffer_t'(buffer);
      end
    end
    return index;
  endfunction

  buffer_mask_t  busy_q;
  buffer_mask_t  busy_d;
  buffer_mask_t  released_q;
  buffer_mask_t  released_d;
  buffer_mask_t  beat0_q;
  buffer_mask_t  beat0_d;
  buffer_mask_t  beat1_q;
  buffer_mask_t  beat1_d;
  buffer_mask_t  pulled_q;
  buffer_mask_t  pulled_d;
  cm_ep_t        dst_q        [WB_BUFFERS];
  cm_txn_t       slot_q       [WB_BUFFERS];
  cm_laddr_t     addr_q       [WB_BUFFERS];
  cm_beat_t      data_q       [WB_BUFFERS] [BEATS];

  // allocation, lowest free buffer first
  buffer_mask_t  free_mask;
  buffer_mask_t  free_first;
  cm_wb_buffer_t alloc_buffer;

  assign free_mask = ~busy_q;
  assign free_first = free_mask & (~free_mask + buffer_mask_t'(1));
  assign alloc_buffer = buffer_index(free_first);
  assign free_o = (free_mask != '0);

  // beats fill buffers in WriteBack order
  logic                                     order_valid;
  cm_wb_buffer_t                            order_head;
  logic                                     order_ready;
  cm_wb_buffer_t                            beat_buffer;
  logic                                     beat_index;
  logic          [$clog2(WB_BUFFERS+1)-1:0] order_count;

  cm_fifo #(
      .T    (cm_wb_buffer_t),
      .DEPTH(WB_BUFFERS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_valid_i),
      .in_ready_o (order_ready),
      .in_data_i  (alloc_buffer),
      .out_valid_o(order_valid),
      .out_ready_i(beat_valid_i && beat_i.last),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // a first beat may arrive in the cycle its request is accepted
  assign beat_buffer = order_valid ? order_head : alloc_buffer;
  assign beat_index  = beat0_q[beat_buffer];

  // pulled WriteBacks
  // Two Pulls can arrive in one cycle, one on each intake. Each pulled buffer waits for its
  // beats, and the buffers that are ready take turns. A job keeps its buffer for both flits.
  buffer_mask_t  pull_match   [CORE_INTAKES];
  buffer_mask_t  job_request;
  buffer_mask_t  job_grant;
  cm_wb_buffer_t job_buffer_q;
  cm_wb_buffer_t job_buffer;
  logic          job_done;
  logic          job_beat_q;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
        pull_match[intake][buffer] = busy_q[buffer] && !released_q[buffer] && !pulled_q[buffer] &&
            (slot_q[buffer] == pull_slot_i[intake]);
      end
    end
    job_request = pulled_q & beat0_q & beat1_q;
  end

  cm_rr_arbiter #(
      .N(WB_BUFFERS)
  ) u_job_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(job_request),
      .grant_o  (job_grant),
      .advance_i(tx_take_i && !job_beat_q)
  );

  // both beats must be present so that the two flits leave back to back
  assign job_buffer = job_beat_q ? job_buffer_q : buffer_index(job_grant);
  assign tx_valid_o = job_beat_q || (job_request != '0);
  assign job_done   = tx_take_i && job_beat_q;

  always_comb begin
    tx_flit_o = '0;
    tx_flit_o.hdr.cls = CLASS_RSP;
    tx_flit_o.hdr.dst = dst_q[job_buffer];
    tx_flit_o.hdr.src = ep_core(core_i);
    tx_flit_o.hdr.op = OP_WB_DATA;
    tx_flit_o.hdr.addr = addr_q[job_buffer];
    tx_flit_o.hdr.req = REQ_WRITEBACK;
    tx_flit_o.hdr.core = core_i;
    tx_flit_o.hdr.txn = slot_q[job_buffer];
    tx_flit_o.hdr.beat = job_beat_q;
    tx_flit_o.hdr.last = job_beat_q;
    tx_flit_o.hdr.poison = data_q[job_buffer][job_beat_q].poison;
    tx_flit_o.data = data_q[job_buffer][job_beat_q].data;
  end

  // release matches the buffer of the acknowledged WriteBack
  buffer_mask_t release_match[CORE_INTAKES];

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
        release_match[intake][buffer] = busy_q[buffer] && !released_q[buffer] &&
            (slot_q[buffer] == release_slot_i[intake]);
      end
    end
  end

  // buffer state
  always_comb begin
    busy_d = busy_q;
    released_d = released_q;
    beat0_d = beat0_q;
    beat1_d = beat1_q;
    pulled_d = pulled_q;

    // data of an unpulled WriteBack is dropped once both beats are in
    for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      if (busy_q[buffer] && released_q[buffer] && beat0_q[buffer] && beat1_q[buffer]) begin
        busy_d[buffer]  = 1'b0;
        beat0_d[buffer] = 1'b0;
        beat1_d[buffer] = 1'b0;
      end
    end
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (release_valid_i[intake]) begin
        released_d = released_d | release_match[intake];
      end
      if (pull_valid_i[intake]) begin
        pulled_d = pulled_d | pull_match[intake];
      end
    end
    if (job_done) begin
      pulled_d[job_buffer] = 1'b0;
    end
    if (beat_valid_i) begin
      if (beat_index) begin
        beat1_d[beat_buffer] = 1'b1;
      end else begin
        beat0_d[beat_buffer] = 1'b1;
      end
    end
    if (alloc_valid_i) begin
      busy_d[alloc_buffer] = 1'b1;
      released_d[alloc_buffer] = 1'b0;
      pulled_d[alloc_buffer] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      released_q <= '0;
      beat0_q <= '0;
      beat1_q <= '0;
      pulled_q <= '0;
      job_beat_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      released_q <= released_d;
      beat0_q <= beat0_d;
      beat1_q <= beat1_d;
      pulled_q <= pulled_d;
      if (tx_take_i) begin
        job_beat_q <= !job_beat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      slot_q[alloc_buffer] <= alloc_slot_i;
      addr_q[alloc_buffer] <= alloc_addr_i;
    end
    if (tx_take_i && !job_beat_q) begin
      job_buffer_q <= job_buffer;
    end
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (pull_valid_i[intake]) begin
        dst_q[buffer_index(pull_match[intake])] <= pull_dst_i[intake];
      end
    end
    if (beat_valid_i) begin
      data_q[beat_buffer][beat_index].poison <= beat_i.poison;
      data_q[beat_buffer][beat_index].data   <= beat_i.data;
    end
  end

  logic unused_beat;
  assign unused_beat = ^{beat_i.kind, order_ready, order_count};

  `CM_ASSERT_NEVER(wb_alloc_without_buffer, alloc_valid_i && !free_o)
  `CM_ASSERT(wb_alloc_empty, alloc_valid_i |-> !(beat0_q[alloc_buffer] || beat1_q[alloc_buffer]))
  `CM_ASSERT(wb_order_room, alloc_valid_i |-> order_ready)
  `CM_ASSERT(wb_beat_expected, beat_valid_i |-> (order_valid || alloc_valid_i))
  `CM_ASSERT(wb_beat_last, beat_valid_i |-> (beat_i.last == beat_index))
  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake_check
    `CM_ASSERT(wb_pull_match, pull_valid_i[intake] |-> $onehot(pull_match[intake]))
    `CM_ASSERT(wb_release_match, release_valid_i[intake] |-> $onehot(release_match[intake]))
  end

  `CM_ASSERT_NEVER(wb_pull_same_buffer,
                   pull_valid_i == '1 && (pull_match[INTAKE_MESH] & pull_match[INTAKE_LOCAL]) != '0)
  `CM_ASSERT_NEVER(wb_release_before_data, (released_q & pulled_q) != '0)
  `CM_ASSERT(wb_job_ready, job_beat_q |-> (pulled_q[job_buffer_q] && beat1_q[job_buffer_q]))
  `CM_COVER(wb_two_pulls, pull_valid_i == '1)
  `CM_ASSERT_NEVER(wb_take_without_valid, tx_take_i && !tx_valid_o)
  `CM_ASSERT(wb_second_flit, (tx_valid_o && job_beat_q) |-> (tx_flit_o.hdr.last))

endmodule
