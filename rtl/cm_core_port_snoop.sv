`include "cm_assert.svh"

module cm_core_port_snoop
  import cm_pkg::*;
  import cm_core_port_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input cm_core_t core_i,

    // snoops, fences and ordered invalidations from the fabric, one flit per intake
    input  logic     [CORE_INTAKES-1:0] snoop_valid_i,
    input  logic     [CORE_INTAKES-1:0] ordered_valid_i,
    input  cm_flit_t                    rx_flit_i      [CORE_INTAKES],
    output logic     [CORE_INTAKES-1:0] snoop_ready_o,

    // ordering against this core's requests
    output cm_laddr_t       snoop_addr_o,
    input  cm_snoop_match_t snoop_match_i,
    output logic            lower_valid_o,
    output cm_mesi_e        lower_grant_o,
    output logic            give_valid_o,
    output cm_laddr_t       fence_addr_o [CORE_INTAKES],
    input  cm_slot_mask_t   fence_match_i[CORE_INTAKES],
    input  cm_slot_mask_t   near_wait_i,

    // core snoop channels
    output logic             snp_valid_o,
    input  logic             snp_ready_i,
    output cm_core_snp_t     snp_o,
    input  logic             snp_rsp_valid_i,
    output logic             snp_rsp_ready_o,
    input  cm_core_snp_rsp_t snp_rsp_i,
    input  logic             beat_valid_i,
    input  cm_core_wdata_t   beat_i,

    // OP_SNP_RSP flits
    output logic     rsp_tx_valid_o,
    output cm_flit_t rsp_tx_flit_o,
    input  logic     rsp_tx_take_i,

    // OP_FENCE_ACK flits
    output logic     fence_tx_valid_o,
    output cm_flit_t fence_tx_flit_o,
    input  logic     fence_tx_take_i
);

  localparam int unsigned ENTRY_W = $clog2(SNOOP_RSP_ENTRIES);
  localparam int unsigned FENCE_W = $clog2(FENCE_ENTRIES);

  // waiting snoops: a snoop queue and an ordered queue for each intake
  localparam int unsigned QUEUES = 2 * CORE_INTAKES;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [FENCE_ENTRIES-1:0] fence_mask_t;
  typedef logic [FENCE_W-1:0] fence_t;
  typedef logic [QUEUES-1:0] queue_mask_t;
  typedef logic [QUEUE_W-1:0] queue_t;

  function automatic queue_t queue_index(input queue_mask_t mask);
    queue_t index;
    index = '0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      if (mask[queue]) begin
        index = index | queue_t'(queue);
      end
    end
    return index;
  endfunction

  function automatic fence_t fence_index(input fence_mask_t mask);
    fence_t index;
    index = '0;
    for (int unsigned entry = 0; entry < FENCE_ENTRIES; entry++) begin
      if (mask[entry]) begin
        index = index | fence_t'(entry);
      end
    end
    return index;
  endfunction

  // intake
  // Snoops of one source arrive on one intake and keep their order in its queue. Snoops of
  // different sources have no order between them, and the queue heads take turns.
  cm_hdr_t                            rx_hdr           [CORE_INTAKES];
  cm_snoop_entry_t                    rx_entry         [CORE_INTAKES];
  logic            [CORE_INTAKES-1:0] snoop_push;
  logic            [CORE_INTAKES-1:0] fence_push;
  logic            [CORE_INTAKES-1:0] snoop_in_ready;
  logic            [CORE_INTAKES-1:0] ordered_in_ready;
  logic            [CORE_INTAKES-1:0] fence_room;

  queue_mask_t                        queue_valid;
  cm_snoop_entry_t                    queue_head       [      QUEUES];
  queue_mask_t                        queue_pop;
  queue_mask_t                        queue_grant;
  logic                               deliver;

  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake
    logic [  $clog2(SNOOP_QUEUE_DEPTH+1)-1:0] snoop_count;
    logic [$clog2(ORDERED_QUEUE_DEPTH+1)-1:0] ordered_count;
    logic                                     unused_count;

    assign rx_hdr[intake] = rx_flit_i[intake].hdr;
    assign rx_entry[intake].op = (rx_hdr[intake].op == OP_SNP_DOWNGRADE) ? SNP_DOWNGRADE :
        SNP_INVALIDATE;
    assign rx_entry[intake].addr = rx_hdr[intake].addr;
    assign rx_entry[intake].owner = rx_hdr[intake].owner;
    assign rx_entry[intake].ordered = ordered_valid_i[intake];
    assign rx_entry[intake].src = rx_hdr[intake].src;
    assign snoop_push[intake] = snoop_valid_i[intake] &&
        ((rx_hdr[intake].op == OP_SNP_INVALIDATE) || (rx_hdr[intake].op == OP_SNP_DOWNGRADE));
    assign fence_push[intake] = snoop_valid_i[intake] && (rx_hdr[intake].op == OP_FENCE);
    assign snoop_ready_o[intake] = snoop_in_ready[intake] && fence_room[intake];

    cm_fifo #(
        .T    (cm_snoop_entry_t),
        .DEPTH(SNOOP_QUEUE_DEPTH)
    ) u_snoops (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (snoop_push[intake]),
        .in_ready_o (snoop_in_ready[intake]),
        .in_data_i  (rx_entry[intake]),
        .out_valid_o(queue_valid[2*intake]),
        .out_ready_i(queue_pop[2*intake]),
        .out_data_o (queue_head[2*intake]),
        .count_o    (snoop_count)
    );

    // ordered invalidations arrive on the response class, so they always have room
    cm_fifo #(
        .T    (cm_snoop_entry_t),
        .DEPTH(ORDERED_QUEUE_DEPTH)
    ) u_ordered (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ordered_valid_i[intake]),
        .in_ready_o (ordered_in_ready[intake]),
        .in_data_i  (rx_entry[intake]),
        .out_valid_o(queue_valid[2*intake+1]),
        .out_ready_i(queue_pop[2*intake+1]),
        .out_data_o (queue_head[2*intake+1]),
        .count_o    (ordered_count)
    );

    assign unused_count = ^{snoop_count, ordered_count};

    `CM_ASSERT_NEVER(snoop_unknown_op,
                     snoop_valid_i[intake] && !snoop_push[intake] && !fence_push[intake])
    `CM_ASSERT_NEVER(snoop_overflow, snoop_push[intake] && !snoop_in_ready[intake])
    `CM_ASSERT_NEVER(ordered_overflow, ordered_valid_i[intake] && !ordered_in_ready[intake])
  end

  // one queue head is ordered per cycle, and the turn moves on every cycle
  cm_rr_arbiter #(
      .N(QUEUES)
  ) u_queue_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(queue_valid),
      .grant_o  (queue_grant),
      .advance_i(1'b1)
  );

  assign queue_pop = deliver ? queue_grant : '0;

  // ordering decision
  cm_snoop_entry_t   head;
  logic              head_valid;
  cm_snoop_match_t   match;
  logic              from_sharer;
  logic              pass_now;
  logic              lower_now;
  cm_mesi_e          target;
  cm_mesi_e          lowered;
  logic              context_ready;
  cm_snoop_context_t context_in;
  logic              snp_valid_q;
  cm_core_snp_t      snp_q;

  assign head = queue_head[queue_index(queue_grant)];
  assign head_valid = (queue_valid != '0);
  assign snoop_addr_o = head.addr;
  assign match = snoop_match_i;

  // Deliver at once unless a grant for the line is on its way or waiting in the rob. A core in S
  // may ask for M with an Upgrade or a ReadUnique, and a sharer Invalidate is then served ahead
  // of that request, so it must not wait for its answer.
  assign from_sharer = (match.op == REQ_UPGRADE) || (match.op == REQ_READ_UNIQUE);
  assign pass_now = !match.found || (match.op == REQ_WRITEBACK) || (match.op == REQ_EVICT) ||
                    !match.sent ||
                    (from_sharer && !match.answered && !head.owner && !head.ordered) ||
                    (head.ordered && !match.answered);

  // the grant is buffered behind a missing older response, so lower it and deliver now
  assign lower_now = !pass_now && match.present && match.older_missing;

  assign target = (head.op == SNP_DOWNGRADE) ? MESI_S : MESI_I;
  assign lowered = (match.grant < target) ? match.grant : target;
  assign deliver = head_valid && (pass_now || lower_now) && (!snp_valid_q || snp_ready_i) &&
                   context_ready;
  assign lower_valid_o = deliver && lower_now;
  assign lower_grant_o = target;

  // The first answer of the request arrives while a snoop that the rows for unanswered requests
  // would deliver is ordered. The answer can enter the response queue in this cycle, so the snoop
  // must follow the rows for answered requests and stay here.
  logic unanswered_row;
  logic answer_meets;

  assign unanswered_row = (from_sharer && !head.owner && !head.ordered) || head.ordered;
  assign answer_meets = head_valid && match.found && match.sent && match.arriving &&
                        (match.op != REQ_WRITEBACK) && (match.op != REQ_EVICT) && unanswered_row &&
                        (!snp_valid_q || snp_ready_i) && context_ready;

  // the line may be written by another core once WriteBack data has left, so that data leaves
  // once only and later snoops of the line are answered without it
  logic writeback_match;

  assign writeback_match = match.found && (match.op == REQ_WRITEBACK);
  assign give_valid_o = deliver && writeback_match;

  assign context_in.dst = head.src;
  assign context_in.addr = head.addr;
  assign context_in.keep_override = lower_now;
  assign context_in.keep = (lowered != MESI_I);
  assign context_in.strip = writeback_match && match.given;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else if (deliver) begin
      snp_valid_q <= 1'b1;
    end else if (snp_ready_i) begin
      snp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      snp_q.op <= head.op;
      snp_q.addr <= head.addr;
      snp_q.owner <= head.owner;
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o = snp_q;

  // snoops delivered and not yet answered
  logic                                             context_valid;
  cm_snoop_context_t                                context_head;
  logic                                             answer;
  logic              [$clog2(SNOOP_CONTEXTS+1)-1:0] context_count;

  cm_fifo #(
      .T    (cm_snoop_context_t),
      .DEPTH(SNOOP_CONTEXTS)
  ) u_contexts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (deliver),
      .in_ready_o (context_ready),
      .in_data_i  (context_in),
      .out_valid_o(context_valid),
      .out_ready_i(answer),
      .out_data_o (context_head),
      .count_o    (context_count)
  );

  // snoop answers with their data
  logic      [SNOOP_RSP_ENTRIES-1:0] busy_q;
  logic      [SNOOP_RSP_ENTRIES-1:0] beat0_q;
  logic      [SNOOP_RSP_ENTRIES-1:0] beat1_q;
  cm_ep_t                            dst_q       [SNOOP_RSP_ENTRIES];
  cm_laddr_t                         addr_q      [SNOOP_RSP_ENTRIES];
  logic      [SNOOP_RSP_ENTRIES-1:0] keep_q;
  logic      [SNOOP_RSP_ENTRIES-1:0] dirty_q;
  logic      [SNOOP_RSP_ENTRIES-1:0] carries_q;
  cm_beat_t                          data_q      [SNOOP_RSP_ENTRIES] [BEATS];
  entry_t                            write_ptr_q;
  entry_t                            read_ptr_q;
  logic                              read_beat_q;

  assign snp_rsp_ready_o = context_valid && !busy_q[write_ptr_q];
  assign answer = snp_rsp_valid_i && snp_rsp_ready_o;

  // dirty answers take their beats in answer order
  logic order_valid;
  entry_t order_head;
  logic order_ready;
  entry_t beat_entry;
  logic beat_index;
  logic sent;
  logic [$clog2(SNOOP_RSP_ENTRIES+1)-1:0] order_count;

  cm_fifo #(
      .T    (entry_t),
      .DEPTH(SNOOP_RSP_ENTRIES)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (answer && snp_rsp_i.dirty),
      .in_ready_o (order_ready),
      .in_data_i  (write_ptr_q),
      .out_valid_o(order_valid),
      .out_ready_i(beat_valid_i && beat_i.last),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  assign beat_entry = order_valid ? order_head : write_ptr_q;
  assign beat_index = beat0_q[beat_entry];

  assign rsp_tx_valid_o = busy_q[read_ptr_q] &&
                          (!carries_q[read_ptr_q] || (beat0_q[read_ptr_q] && beat1_q[read_ptr_q]));
  assign sent = rsp_tx_take_i && (!dirty_q[read_ptr_q] || read_beat_q);

  always_comb begin
    rsp_tx_flit_o = '0;
    rsp_tx_flit_o.hdr.cls = CLASS_RSP;
    rsp_tx_flit_o.hdr.dst = dst_q[read_ptr_q];
    rsp_tx_flit_o.hdr.src = ep_core(core_i);
    rsp_tx_flit_o.hdr.op = OP_SNP_RSP;
    rsp_tx_flit_o.hdr.addr = addr_q[read_ptr_q];
    rsp_tx_flit_o.hdr.core = core_i;
    rsp_tx_flit_o.hdr.keep = keep_q[read_ptr_q];
    rsp_tx_flit_o.hdr.dirty = dirty_q[read_ptr_q];
    rsp_tx_flit_o.hdr.beat = read_beat_q;
    rsp_tx_flit_o.hdr.last = !dirty_q[read_ptr_q] || read_beat_q;
    if (dirty_q[read_ptr_q]) begin
      rsp_tx_flit_o.hdr.poison = data_q[read_ptr_q][read_beat_q].poison;
      rsp_tx_flit_o.data = data_q[read_ptr_q][read_beat_q].data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      beat0_q <= '0;
      beat1_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_beat_q <= 1'b0;
    end else begin
      if (sent) begin
        busy_q[read_ptr_q] <= 1'b0;
        beat0_q[read_ptr_q] <= 1'b0;
        beat1_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= read_ptr_q + entry_t'(1);
        read_beat_q <= 1'b0;
      end else if (rsp_tx_take_i) begin
        read_beat_q <= 1'b1;
      end
      if (beat_valid_i) begin
        if (beat_index) begin
          beat1_q[beat_entry] <= 1'b1;
        end else begin
          beat0_q[beat_entry] <= 1'b1;
        end
      end
      if (answer) begin
        busy_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= write_ptr_q + entry_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer) begin
      dst_q[write_ptr_q] <= context_head.dst;
      addr_q[write_ptr_q] <= context_head.addr;
      keep_q[write_ptr_q] <= context_head.keep_override ? context_head.keep : snp_rsp_i.keep;
      dirty_q[write_ptr_q] <= snp_rsp_i.dirty && !context_head.strip;
      carries_q[write_ptr_q] <= snp_rsp_i.dirty;
    end
    if (beat_valid_i) begin
      data_q[beat_entry][beat_index].poison <= beat_i.poison;
      data_q[beat_entry][beat_index].data   <= beat_i.data;
    end
  end

  // probe fences wait for this core's near probes to the line
  // Both intakes can take a fence in one cycle. The mesh intake takes the lowest free entry and
  // the local intake the next, so the local intake is ready only while it has an entry of its
  // own whenever the mesh intake is ready.
  fence_mask_t   fence_valid_q;
  cm_laddr_t     fence_line_q  [FENCE_ENTRIES];
  cm_ep_t        fence_src_q   [FENCE_ENTRIES];
  cm_slot_mask_t fence_wait_q  [FENCE_ENTRIES];
  fence_mask_t   fence_open;
  fence_mask_t   fence_first;
  fence_mask_t   fence_rest;
  fence_mask_t   fence_second;
  fence_mask_t   fence_ready;
  fence_mask_t   fence_pick;
  fence_t        fence_slot    [ CORE_INTAKES];
  fence_t        fence_out;

  assign fence_open = ~fence_valid_q;
  assign fence_first = fence_open & (~fence_open + fence_mask_t'(1));
  assign fence_rest = fence_open & ~fence_first;
  assign fence_second = fence_rest & (~fence_rest + fence_mask_t'(1));
  assign fence_room[INTAKE_MESH] = (fence_first != '0);
  assign fence_room[INTAKE_LOCAL] = snoop_ready_o[INTAKE_MESH] ? (fence_second != '0) :
      (fence_first != '0);
  assign fence_slot[INTAKE_MESH] = fence_index(fence_first);
  assign fence_slot[INTAKE_LOCAL] = fence_push[INTAKE_MESH] ? fence_index(
      fence_second
  ) : fence_index(
      fence_first
  );

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      fence_addr_o[intake] = rx_hdr[intake].addr;
    end
    for (int unsigned entry = 0; entry < FENCE_ENTRIES; entry++) begin
      fence_ready[entry] = fence_valid_q[entry] && (fence_wait_q[entry] == '0);
    end
  end

  assign fence_pick = fence_ready & (~fence_ready + fence_mask_t'(1));
  assign fence_out = fence_index(fence_pick);
  assign fence_tx_valid_o = (fence_ready != '0);

  always_comb begin
    fence_tx_flit_o = '0;
    fence_tx_flit_o.hdr.cls = CLASS_RSP;
    fence_tx_flit_o.hdr.dst = fence_src_q[fence_out];
    fence_tx_flit_o.hdr.src = ep_core(core_i);
    fence_tx_flit_o.hdr.op = OP_FENCE_ACK;
    fence_tx_flit_o.hdr.addr = fence_line_q[fence_out];
    fence_tx_flit_o.hdr.core = core_i;
    fence_tx_flit_o.hdr.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_valid_q <= '0;
      for (int unsigned entry = 0; entry < FENCE_ENTRIES; entry++) begin
        fence_wait_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < FENCE_ENTRIES; entry++) begin
        fence_wait_q[entry] <= fence_wait_q[entry] & near_wait_i;
      end
      if (fence_tx_take_i) begin
        fence_valid_q[fence_out] <= 1'b0;
      end
      for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
        if (fence_push[intake]) begin
          fence_valid_q[fence_slot[intake]] <= 1'b1;
          fence_wait_q[fence_slot[intake]]  <= fence_match_i[intake];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (fence_push[intake]) begin
        fence_line_q[fence_slot[intake]] <= rx_hdr[intake].addr;
        fence_src_q[fence_slot[intake]]  <= rx_hdr[intake].src;
      end
    end
  end

  logic [CORE_INTAKES-1:0] unused_rx;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      unused_rx[intake] = ^{rx_hdr[intake].cls, rx_hdr[intake].route, rx_hdr[intake].dst,
                            rx_hdr[intake].req, rx_hdr[intake].core, rx_hdr[intake].txn,
                            rx_hdr[intake].mshr, rx_hdr[intake].fill, rx_hdr[intake].way,
                            rx_hdr[intake].bank, rx_hdr[intake].state, rx_hdr[intake].sharers,
                            rx_hdr[intake].credit, rx_hdr[intake].maint, rx_hdr[intake].keep,
                            rx_hdr[intake].dirty, rx_hdr[intake].valid_line, rx_hdr[intake].miss,
                            rx_hdr[intake].beat, rx_hdr[intake].last, rx_hdr[intake].poison,
                            rx_flit_i[intake].data};
    end
  end

  logic unused_counts;
  assign unused_counts = ^{beat_i.kind, context_count, order_count};

  `CM_ASSERT_NEVER(fence_overflow, fence_push[INTAKE_MESH] && fence_first == '0)
  `CM_ASSERT_NEVER(
      fence_local_overflow,
      fence_push[INTAKE_LOCAL] && (fence_push[INTAKE_MESH] ? fence_second : fence_first) == '0)
  `CM_ASSERT(snoop_queue_pop, (queue_pop & ~queue_valid) == '0)
  `CM_COVER(snoop_two_intakes, snoop_valid_i == '1)
  `CM_COVER(fence_two_intakes, fence_push == '1)
  `CM_COVER(snoop_queues_waiting, $countones(queue_valid) > 1)

  `CM_ASSERT(snoop_answer_order_room, (answer && snp_rsp_i.dirty) |-> order_ready)
  `CM_ASSERT(snoop_beat_expected, beat_valid_i |-> (order_valid || (answer && snp_rsp_i.dirty)))
  `CM_ASSERT(snoop_beat_last, beat_valid_i |-> (beat_i.last == beat_index))
  `CM_ASSERT_NEVER(snoop_take_without_valid, rsp_tx_take_i && !rsp_tx_valid_o)
  `CM_ASSERT_NEVER(fence_take_without_valid, fence_tx_take_i && !fence_tx_valid_o)
  `CM_ASSERT_HANDSHAKE(snoop_core, snp_valid_o, snp_ready_i, snp_o)
  `CM_ASSERT_NEVER(snoop_meets_answer_held, answer_meets && deliver)
  `CM_COVER(snoop_meets_answer, answer_meets)
  `CM_COVER(snoop_lowered, lower_valid_o)
  `CM_COVER(snoop_stripped, answer && snp_rsp_i.dirty && context_head.strip)
  `CM_COVER(snoop_waits, head_valid && !pass_now && !lower_now)
  `CM_COVER(snoop_sharer_read_unique,
            deliver && match.found && match.op == REQ_READ_UNIQUE && !match.answered && !head.owner)

endmodule
