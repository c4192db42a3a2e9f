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

    // Pull and completion from the rob
    input logic    pull_valid_i,
    input cm_txn_t pull_slot_i,
    input cm_ep_t  pull_dst_i,
    input logic    release_valid_i,
    input cm_txn_t release_slot_i,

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

  // pulled WriteBacks in Pull order
  buffer_mask_t                                  pull_match;
  cm_pull_job_t                                  pull_job;
  logic                                          pull_ready;
  cm_pull_job_t                                  job;
  logic                                          job_valid;
  logic                                          job_done;
  logic                                          job_beat_q;
  logic         [$clog2(PULL_QUEUE_DEPTH+1)-1:0] pull_count;

  always_comb begin
    for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      pull_match[buffer] = busy_q[buffer] && !released_q[buffer] && (slot_q[buffer] == pull_slot_i);
    end
  end

  assign pull_job.buffer = buffer_index(pull_match);
  assign pull_job.dst = pull_dst_i;

  cm_fifo #(
      .T    (cm_pull_job_t),
      .DEPTH(PULL_QUEUE_DEPTH)
  ) u_pulls (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pull_valid_i),
      .in_ready_o (pull_ready),
      .in_data_i  (pull_job),
      .out_valid_o(job_valid),
      .out_ready_i(job_done),
      .out_data_o (job),
      .count_o    (pull_count)
  );

  // both beats must be present so that the two flits leave back to back
  assign tx_valid_o = job_valid && beat0_q[job.buffer] && beat1_q[job.buffer];
  assign job_done   = tx_take_i && job_beat_q;

  always_comb begin
    tx_flit_o = '0;
    tx_flit_o.hdr.cls = CLASS_RSP;
    tx_flit_o.hdr.dst = job.dst;
    tx_flit_o.hdr.src = ep_core(core_i);
    tx_flit_o.hdr.op = OP_WB_DATA;
    tx_flit_o.hdr.addr = addr_q[job.buffer];
    tx_flit_o.hdr.req = REQ_WRITEBACK;
    tx_flit_o.hdr.core = core_i;
    tx_flit_o.hdr.txn = slot_q[job.buffer];
    tx_flit_o.hdr.beat = job_beat_q;
    tx_flit_o.hdr.last = job_beat_q;
    tx_flit_o.hdr.poison = data_q[job.buffer][job_beat_q].poison;
    tx_flit_o.data = data_q[job.buffer][job_beat_q].data;
  end

  // release matches the buffer of the acknowledged WriteBack
  buffer_mask_t release_match;

  always_comb begin
    for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      release_match[buffer] = busy_q[buffer] && !released_q[buffer] &&
                              (slot_q[buffer] == release_slot_i);
    end
  end

  // buffer state
  always_comb begin
    busy_d = busy_q;
    released_d = released_q;
    beat0_d = beat0_q;
    beat1_d = beat1_q;

    // data of an unpulled WriteBack is dropped once both beats are in
    for (int unsigned buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      if (busy_q[buffer] && released_q[buffer] && beat0_q[buffer] && beat1_q[buffer]) begin
        busy_d[buffer]  = 1'b0;
        beat0_d[buffer] = 1'b0;
        beat1_d[buffer] = 1'b0;
      end
    end
    if (release_valid_i) begin
      released_d = released_q | release_match;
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
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      released_q <= '0;
      beat0_q <= '0;
      beat1_q <= '0;
      job_beat_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      released_q <= released_d;
      beat0_q <= beat0_d;
      beat1_q <= beat1_d;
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
    if (beat_valid_i) begin
      data_q[beat_buffer][beat_index].poison <= beat_i.poison;
      data_q[beat_buffer][beat_index].data   <= beat_i.data;
    end
  end

  logic unused_beat;
  assign unused_beat = ^{beat_i.kind, order_ready, pull_ready, order_count, pull_count};

  `CM_ASSERT_NEVER(wb_alloc_without_buffer, alloc_valid_i && !free_o)
  `CM_ASSERT(wb_alloc_empty, alloc_valid_i |-> !(beat0_q[alloc_buffer] || beat1_q[alloc_buffer]))
  `CM_ASSERT(wb_order_room, alloc_valid_i |-> order_ready)
  `CM_ASSERT(wb_beat_expected, beat_valid_i |-> (order_valid || alloc_valid_i))
  `CM_ASSERT(wb_beat_last, beat_valid_i |-> (beat_i.last == beat_index))
  `CM_ASSERT(wb_pull_match, pull_valid_i |-> $onehot(pull_match))
  `CM_ASSERT(wb_pull_room, pull_valid_i |-> pull_ready)
  `CM_ASSERT(wb_release_match, release_valid_i |-> $onehot(release_match))
  `CM_ASSERT_NEVER(wb_take_without_valid, tx_take_i && !tx_valid_o)
  `CM_ASSERT(wb_second_flit, (tx_valid_o && job_beat_q) |-> (tx_flit_o.hdr.last))

endmodule
