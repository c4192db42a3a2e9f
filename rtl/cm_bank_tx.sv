`include "cm_assert.svh"

module cm_bank_tx
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,

    input  logic                                          core_push_i,
    input  cm_core_msg_t                                  core_msg_i,
    input  logic                                          loc_push_i,
    input  logic                                          loc_push_next_i,
    input  cm_loc_msg_t                                   loc_msg_i,
    input  logic                                          mem_push_i,
    input  cm_mem_msg_t                                   mem_msg_i,
    output logic         [$clog2(CORE_QUEUE_DEPTH+1)-1:0] core_count_o,
    output logic         [ $clog2(LOC_QUEUE_DEPTH+1)-1:0] loc_count_o,
    output logic         [ $clog2(MEM_QUEUE_DEPTH+1)-1:0] mem_count_o,
    output logic                                          core_pop_o,
    output logic                                          loc_pop_o,

    input logic      credit_i,
    input cm_laddr_t credit_addr_i,

    input  logic             forward_valid_i,
    input  cm_forward_beat_t forward_beat_i,
    output logic             forward_take_o,

    input  logic     mig_valid_i,
    input  cm_flit_t mig_flit_i,
    input  logic     mig_last_i,
    output logic     mig_take_o,

    input  logic      parity_detect_i,
    input  cm_laddr_t parity_addr_i,
    input  cm_set_t   parity_set_i,
    input  cm_way_t   parity_way_i,
    input  logic      parity_clear_i,
    input  cm_set_t   parity_clear_set_i,
    input  cm_way_t   parity_clear_way_i,
    output logic      parity_event_o,
    output cm_laddr_t parity_event_addr_o,

    output logic     req_valid_o,
    output cm_flit_t req_flit_o,
    input  logic     req_ready_i,
    output logic     rsp_valid_o,
    output cm_flit_t rsp_flit_o,
    input  logic     rsp_ready_i
);

  localparam int unsigned CREDIT_COUNT_W = $clog2(BANK_CMD_CREDITS + 1);
  localparam int unsigned AHEAD_W = $clog2(LOC_QUEUE_DEPTH + 3);
  localparam int unsigned LOC_ORDER_W = 8;

  typedef enum logic [2:0] {
    RSP_CORE = 3'd0,
    RSP_LOCATOR = 3'd1,
    RSP_CREDIT = 3'd2,
    RSP_PARITY = 3'd3,
    RSP_MIGRATION = 3'd4,
    RSP_FORWARD = 3'd5
  } rsp_source_e;

  localparam int unsigned RSP_SOURCES = 6;

  // endpoint ids
  cm_ep_t self_ep;
  cm_ep_t locator_ep;
  cm_ep_t memory_ep;

  assign self_ep = ep_bank(bank_i, bankset_i, NUM_CORES);
  assign locator_ep = ep_locator(bankset_i);
  assign memory_ep = ep_mem(bankset_mem_port(bankset_i));

  // message queues
  logic         core_valid;
  logic         core_pop;
  cm_core_msg_t core_head;
  logic         loc_valid;
  logic         loc_pop;
  cm_loc_msg_t  loc_head;
  logic         mem_valid;
  logic         mem_pop;
  cm_mem_msg_t  mem_head;
  logic         core_space;
  logic         loc_space;
  logic         mem_space;

  cm_fifo #(
      .T    (cm_core_msg_t),
      .DEPTH(CORE_QUEUE_DEPTH)
  ) u_core_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (core_push_i),
      .in_ready_o (core_space),
      .in_data_i  (core_msg_i),
      .out_valid_o(core_valid),
      .out_ready_i(core_pop),
      .out_data_o (core_head),
      .count_o    (core_count_o)
  );

  cm_fifo #(
      .T    (cm_loc_msg_t),
      .DEPTH(LOC_QUEUE_DEPTH)
  ) u_loc_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (loc_push_i),
      .in_ready_o (loc_space),
      .in_data_i  (loc_msg_i),
      .out_valid_o(loc_valid),
      .out_ready_i(loc_pop),
      .out_data_o (loc_head),
      .count_o    (loc_count_o)
  );

  cm_fifo #(
      .T    (cm_mem_msg_t),
      .DEPTH(MEM_QUEUE_DEPTH)
  ) u_mem_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mem_push_i),
      .in_ready_o (mem_space),
      .in_data_i  (mem_msg_i),
      .out_valid_o(mem_valid),
      .out_ready_i(mem_pop),
      .out_data_o (mem_head),
      .count_o    (mem_count_o)
  );

  // command credits wait in a counter
  logic      [CREDIT_COUNT_W-1:0] credit_q;
  cm_laddr_t                      credit_addr_q;
  logic                           credit_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (credit_i && !credit_pop) begin
      credit_q <= credit_q + CREDIT_COUNT_W'(1);
    end else if (credit_pop && !credit_i) begin
      credit_q <= credit_q - CREDIT_COUNT_W'(1);
    end
  end

  // any command address of this sub-bank will do, and it must hold while a credit is offered
  always_ff @(posedge clk_i) begin
    if (credit_i && credit_q == '0) begin
      credit_addr_q <= credit_addr_i;
    end
  end

  // One parity report outstanding, from its detection until the eviction or repair of its way.
  // The locator's report queue holds one report of every bank and hub sub-bank, so a second
  // report sent before then could be dropped there and its way never reported again.
  logic      pending_q;
  cm_laddr_t pending_addr_q;
  cm_set_t   pending_set_q;
  cm_way_t   pending_way_q;
  logic      reported_q;
  cm_set_t   reported_set_q;
  cm_way_t   reported_way_q;
  logic      parity_pop;
  logic      parity_capture;
  logic      parity_release;
  logic      parity_ready;

  assign parity_capture = parity_detect_i && !pending_q && !reported_q;
  assign parity_release = parity_clear_i && reported_q && parity_clear_set_i == reported_set_q &&
      parity_clear_way_i == reported_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= 1'b0;
      reported_q <= 1'b0;
    end else begin
      if (parity_pop) begin
        pending_q  <= 1'b0;
        reported_q <= 1'b1;
      end else begin
        if (parity_capture) begin
          pending_q <= 1'b1;
        end
        if (parity_release) begin
          reported_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (parity_pop) begin
      reported_set_q <= pending_set_q;
      reported_way_q <= pending_way_q;
    end
    if (parity_capture) begin
      pending_addr_q <= parity_addr_i;
      pending_set_q  <= parity_set_i;
      pending_way_q  <= parity_way_i;
    end
  end

  // A report waits for the locator messages of earlier actions, which are still two stages
  // behind the detection (loc_push_next_i and loc_push_i) or in the queue. Sent ahead of the
  // OP_CMD_DONE of its own way's eviction, the report would be dropped and the way would stay
  // reported at the bank for good.
  logic [AHEAD_W-1:0] ahead_q;
  logic [AHEAD_W-1:0] queued;

  always_comb begin
    queued = '0;
    queued[$bits(loc_count_o)-1:0] = loc_count_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (parity_capture) begin
      ahead_q <= queued + AHEAD_W'(loc_push_i) + AHEAD_W'(loc_push_next_i) - AHEAD_W'(loc_pop);
    end else if (loc_pop && ahead_q != '0) begin
      ahead_q <= ahead_q - AHEAD_W'(1);
    end
  end

  assign parity_ready = pending_q && ahead_q == '0;

  assign parity_event_o = parity_pop;
  assign parity_event_addr_o = pending_addr_q;

  // response class: whole messages, round robin between sources
  logic        [RSP_SOURCES-1:0] rsp_request;
  logic        [RSP_SOURCES-1:0] rsp_grant;
  logic                          lock_q;
  rsp_source_e                   lock_source_q;
  rsp_source_e                   source;
  logic                          rsp_last;
  logic                          rsp_take;
  logic                          beat_q;
  cm_sharers_t                   sent_q;
  cm_sharers_t                   remaining;
  cm_core_t                      target;
  logic                          core_last;
  cm_flit_t                      core_flit;
  cm_flit_t                      loc_flit;
  cm_flit_t                      credit_flit;
  cm_flit_t                      parity_flit;
  cm_flit_t                      forward_flit;

  assign rsp_request = {
    forward_valid_i, mig_valid_i, parity_ready, credit_q != '0, loc_valid, core_valid
  };

  cm_rr_arbiter #(
      .N(RSP_SOURCES)
  ) u_rsp_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(rsp_request),
      .grant_o  (rsp_grant),
      .advance_i(rsp_valid_o && !lock_q)
  );

  always_comb begin
    source = lock_source_q;
    if (!lock_q) begin
      source = RSP_CORE;
      for (int unsigned index = 0; index < RSP_SOURCES; index++) begin
        if (rsp_grant[index]) begin
          source = rsp_source_e'(index);
        end
      end
    end
  end

  // an ordered invalidate goes to each target in turn
  always_comb begin
    remaining = core_head.hdr.targets & ~sent_q;
    target = core_head.hdr.core;
    if (core_head.hdr.op == OP_INV_ORDERED) begin
      for (int core = MAX_CORES - 1; core >= 0; core--) begin
        if (remaining[core]) begin
          target = cm_core_t'(core);
        end
      end
    end
  end

  always_comb begin
    core_flit = '0;
    core_flit.hdr.cls = CLASS_RSP;
    core_flit.hdr.dst = ep_core(target);
    core_flit.hdr.src = self_ep;
    core_flit.hdr.op = core_head.hdr.op;
    core_flit.hdr.addr = core_head.hdr.addr;
    core_flit.hdr.req = core_head.hdr.req;
    core_flit.hdr.core = target;
    core_flit.hdr.txn = core_head.hdr.txn;
    core_flit.hdr.state = core_head.hdr.state;
    core_flit.hdr.miss = core_head.hdr.miss;
    core_flit.hdr.bank = bank_i;
    core_flit.hdr.beat = beat_q;
    core_flit.hdr.last = 1'b1;
    if (core_head.hdr.op == OP_RSP_DATA) begin
      core_flit.hdr.last = beat_q;
      core_flit.hdr.poison = core_head.poison[beat_q];
      core_flit.data = core_head.data[beat_q];
    end
    core_last = core_flit.hdr.last;
    if (core_head.hdr.op == OP_INV_ORDERED) begin
      core_last = ((remaining & ~core_bit(target)) == '0);
    end
  end

  always_comb begin
    loc_flit = '0;
    loc_flit.hdr.cls = CLASS_RSP;
    loc_flit.hdr.dst = locator_ep;
    loc_flit.hdr.src = self_ep;
    loc_flit.hdr.op = loc_head.op;
    loc_flit.hdr.addr = loc_head.addr;
    loc_flit.hdr.way = loc_head.way;
    loc_flit.hdr.mshr = loc_head.mshr;
    loc_flit.hdr.fill = loc_head.fill;
    loc_flit.hdr.bank = bank_i;
    loc_flit.hdr.valid_line = loc_head.valid_line;
    loc_flit.hdr.state = loc_head.state;
    loc_flit.hdr.dirty = loc_head.dirty;
    loc_flit.hdr.sharers = loc_head.sharers;
    loc_flit.hdr.credit = loc_head.credit;
    loc_flit.hdr.last = 1'b1;

    credit_flit = '0;
    credit_flit.hdr.cls = CLASS_RSP;
    credit_flit.hdr.dst = locator_ep;
    credit_flit.hdr.src = self_ep;
    credit_flit.hdr.op = OP_CREDIT;
    credit_flit.hdr.addr = credit_addr_q;
    credit_flit.hdr.bank = bank_i;
    credit_flit.hdr.credit = CREDIT_BANK_CMD;
    credit_flit.hdr.last = 1'b1;

    parity_flit = '0;
    parity_flit.hdr.cls = CLASS_RSP;
    parity_flit.hdr.dst = locator_ep;
    parity_flit.hdr.src = self_ep;
    parity_flit.hdr.op = OP_PARITY_ERR;
    parity_flit.hdr.addr = pending_addr_q;
    parity_flit.hdr.way = pending_way_q;
    parity_flit.hdr.bank = bank_i;
    parity_flit.hdr.last = 1'b1;

    // each fill beat leaves as it comes, so the two beats of a line may have others between them
    forward_flit = '0;
    forward_flit.hdr.cls = CLASS_RSP;
    forward_flit.hdr.dst = ep_core(forward_beat_i.core);
    forward_flit.hdr.src = self_ep;
    forward_flit.hdr.op = OP_RSP_DATA;
    forward_flit.hdr.addr = forward_beat_i.addr;
    forward_flit.hdr.req = forward_beat_i.req;
    forward_flit.hdr.core = forward_beat_i.core;
    forward_flit.hdr.txn = forward_beat_i.txn;
    forward_flit.hdr.state = forward_beat_i.grant;
    forward_flit.hdr.miss = 1'b1;
    forward_flit.hdr.bank = bank_i;
    forward_flit.hdr.beat = forward_beat_i.beat;
    forward_flit.hdr.last = forward_beat_i.beat;
    forward_flit.hdr.poison = forward_beat_i.poison;
    forward_flit.data = forward_beat_i.data;
  end

  always_comb begin
    case (source)
      RSP_LOCATOR: begin
        rsp_valid_o = loc_valid;
        rsp_flit_o  = loc_flit;
        rsp_last    = 1'b1;
      end
      RSP_CREDIT: begin
        rsp_valid_o = (credit_q != '0);
        rsp_flit_o  = credit_flit;
        rsp_last    = 1'b1;
      end
      RSP_PARITY: begin
        rsp_valid_o = parity_ready;
        rsp_flit_o  = parity_flit;
        rsp_last    = 1'b1;
      end
      RSP_MIGRATION: begin
        rsp_valid_o = mig_valid_i;
        rsp_flit_o  = mig_flit_i;
        rsp_last    = mig_last_i;
      end
      RSP_FORWARD: begin
        rsp_valid_o = forward_valid_i;
        rsp_flit_o  = forward_flit;
        rsp_last    = 1'b1;
      end
      default: begin
        rsp_valid_o = core_valid;
        rsp_flit_o  = core_flit;
        rsp_last    = core_last;
      end
    endcase
  end

  assign rsp_take = rsp_valid_o && rsp_ready_i;
  assign core_pop = rsp_take && rsp_last && source == RSP_CORE;
  assign loc_pop = rsp_take && source == RSP_LOCATOR;
  assign core_pop_o = core_pop;
  assign loc_pop_o = loc_pop;
  assign credit_pop = rsp_take && source == RSP_CREDIT;
  assign parity_pop = rsp_take && source == RSP_PARITY;
  assign mig_take_o = rsp_take && source == RSP_MIGRATION;
  assign forward_take_o = rsp_take && source == RSP_FORWARD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q        <= 1'b0;
      lock_source_q <= RSP_CORE;
      beat_q        <= 1'b0;
      sent_q        <= '0;
    end else begin
      lock_q        <= rsp_valid_o && !(rsp_ready_i && rsp_last);
      lock_source_q <= source;
      if (rsp_take && source == RSP_CORE) begin
        if (rsp_last) begin
          beat_q <= 1'b0;
          sent_q <= '0;
        end else if (core_head.hdr.op == OP_INV_ORDERED) begin
          sent_q <= sent_q | core_bit(target);
        end else begin
          beat_q <= 1'b1;
        end
      end
    end
  end

  // request class carries write-backs only
  logic mem_beat_q;

  always_comb begin
    req_flit_o = '0;
    req_flit_o.hdr.cls = CLASS_REQ;
    req_flit_o.hdr.dst = memory_ep;
    req_flit_o.hdr.src = self_ep;
    req_flit_o.hdr.op = OP_MEM_WRITE;
    req_flit_o.hdr.addr = mem_head.addr;
    req_flit_o.hdr.bank = bank_i;
    req_flit_o.hdr.beat = mem_beat_q;
    req_flit_o.hdr.last = mem_beat_q;
    req_flit_o.hdr.poison = mem_head.poison[mem_beat_q];
    req_flit_o.data = mem_head.data[mem_beat_q];
  end

  assign req_valid_o = mem_valid;
  assign mem_pop = req_valid_o && req_ready_i && mem_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_beat_q <= 1'b0;
    end else if (req_valid_o && req_ready_i) begin
      mem_beat_q <= !mem_beat_q;
    end
  end

  `CM_ASSERT_NEVER(tx_core_overflow, core_push_i && !core_space)
  `CM_ASSERT_NEVER(tx_loc_overflow, loc_push_i && !loc_space)
`ifdef CM_ASSERTIONS_ON
  // locator messages numbered in push and pop order for the report order check
  logic [LOC_ORDER_W-1:0] loc_pushed_q;
  logic [LOC_ORDER_W-1:0] loc_popped_q;
  logic [LOC_ORDER_W-1:0] report_after_q;
  logic [LOC_ORDER_W-1:0] earlier_count;
  logic                   earlier_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_pushed_q   <= '0;
      loc_popped_q   <= '0;
      report_after_q <= '0;
    end else begin
      loc_pushed_q <= loc_pushed_q + LOC_ORDER_W'(loc_push_i);
      loc_popped_q <= loc_popped_q + LOC_ORDER_W'(loc_pop);
      if (parity_capture) begin
        report_after_q <= loc_pushed_q + LOC_ORDER_W'(loc_push_i) + LOC_ORDER_W'(loc_push_next_i);
      end
    end
  end

  assign earlier_count = report_after_q - loc_popped_q;
  assign earlier_waiting = earlier_count != '0 && earlier_count <= LOC_ORDER_W'(LOC_QUEUE_DEPTH + 2);

  `CM_ASSERT_NEVER(tx_parity_overtakes_locator, parity_pop && earlier_waiting)
`endif

  `CM_ASSERT_NEVER(tx_mem_overflow, mem_push_i && !mem_space)
  `CM_ASSERT_NEVER(tx_credit_overflow,
                   credit_i && !credit_pop && credit_q == CREDIT_COUNT_W'(BANK_CMD_CREDITS))
  `CM_ASSERT_NEVER(tx_ordered_without_targets,
                   core_valid && core_head.hdr.op == OP_INV_ORDERED && core_head.hdr.targets == '0)
  `CM_ASSERT_NEVER(tx_second_parity_report, pending_q && reported_q)
  `CM_COVER(tx_parity_waits_for_locator, pending_q && !parity_ready && rsp_ready_i)
  `CM_COVER(tx_parity_detect_behind_report, parity_detect_i && reported_q && !parity_release)
  `CM_ASSERT_HANDSHAKE(tx_rsp, rsp_valid_o, rsp_ready_i, rsp_flit_o)
  `CM_ASSERT_HANDSHAKE(tx_req, req_valid_o, req_ready_i, req_flit_o)

endmodule
