`include "cm_assert.svh"

module cm_core_port_rob
  import cm_pkg::*;
  import cm_core_port_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned DEPTH = ROB_DEPTH,
    localparam int unsigned SLOT_W = $clog2(DEPTH)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cm_core_t core_i,

    // allocation
    input  logic                      alloc_valid_i,
    input  cm_core_req_t              alloc_req_i,
    output logic                      alloc_ready_o,
    output logic         [SLOT_W-1:0] alloc_slot_o,

    // issue
    input  logic         [MAX_BANKSETS-1:0]                   yard_credit_i,
    input  logic         [MAX_BANKSETS-1:0][HUB_SUBBANKS-1:0] hub_credit_i,
    input  logic         [MAX_BANKSETS-1:0]                   locator_credit_i,
    input  logic                                              issue_enable_i,
    output logic                                              issue_valid_o,
    output logic                                              issue_far_o,
    output logic         [      SLOT_W-1:0]                   issue_slot_o,
    output cm_core_req_t                                      issue_req_o,
    output cm_bankset_t                                       issue_bankset_o,
    output cm_subbank_t                                       issue_subbank_o,

    // answers from banks and locators, one per intake
    input  logic        [CORE_INTAKES-1:0] answer_valid_i,
    input  cm_flit_t                       answer_flit_i   [CORE_INTAKES],
    output logic        [CORE_INTAKES-1:0] yard_return_o,
    output logic        [CORE_INTAKES-1:0] hub_return_o,
    output cm_bankset_t                    return_bankset_o[CORE_INTAKES],
    output cm_subbank_t                    return_subbank_o[CORE_INTAKES],
    output logic        [CORE_INTAKES-1:0] pull_valid_o,
    output logic        [CORE_INTAKES-1:0] release_valid_o,

    // snoop ordering
    input  cm_laddr_t       snoop_addr_i,
    output cm_snoop_match_t snoop_match_o,
    input  logic            lower_valid_i,
    input  cm_mesi_e        lower_grant_i,
    input  logic            give_valid_i,
    input  logic            snoop_out_valid_i,
    input  cm_laddr_t       snoop_out_addr_i,
    input  logic            snoop_taken_i,

    // probe fences, one per intake
    input  cm_laddr_t             fence_addr_i [CORE_INTAKES],
    output logic      [DEPTH-1:0] fence_match_o[CORE_INTAKES],
    output logic      [DEPTH-1:0] near_wait_o,

    // responses to the core
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output cm_core_rsp_t rsp_o,
    output cm_event_t    event_o
);

  localparam int unsigned RAM_DEPTH = DEPTH * BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam int unsigned INTAKE_W = $clog2(CORE_INTAKES);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DEPTH-1:0] slot_mask_t;
  typedef logic [SLOT_W:0] slot_count_t;
  typedef logic [INTAKE_W-1:0] intake_t;
  typedef logic [CORE_INTAKES-1:0] intake_mask_t;

  typedef struct packed {
    slot_t        slot;
    cm_core_rsp_t rsp;
  } out_entry_t;

  function automatic slot_t slot_index(input slot_mask_t mask);
    slot_t index;
    index = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (mask[slot]) begin
        index = index | slot_t'(slot);
      end
    end
    return index;
  endfunction

  // slot control
  slot_mask_t  valid_q;
  slot_mask_t  valid_d;
  slot_mask_t  tail_q;
  slot_mask_t  tail_d;
  slot_mask_t  held_q;
  slot_mask_t  held_d;
  slot_mask_t  sent_q;
  slot_mask_t  sent_d;
  slot_mask_t  yard_wait_q;
  slot_mask_t  yard_wait_d;
  slot_mask_t  hub_wait_q;
  slot_mask_t  hub_wait_d;
  slot_mask_t  hit_q;
  slot_mask_t  hit_d;
  slot_mask_t  far_q;
  slot_mask_t  far_d;
  slot_mask_t  far_out_q;
  slot_mask_t  far_out_d;
  slot_mask_t  answered_q;
  slot_mask_t  answered_d;
  slot_mask_t  present_q;
  slot_mask_t  present_d;
  slot_mask_t  delivered_q;
  slot_mask_t  delivered_d;
  slot_mask_t  has_data_q;
  slot_mask_t  has_data_d;
  slot_mask_t  given_q;
  slot_mask_t  given_d;

  // slot payload
  cm_laddr_t   addr_q        [DEPTH];
  cm_req_e     op_q          [DEPTH];
  cm_bankset_t bankset_q     [DEPTH];
  cm_subbank_t subbank_q     [DEPTH];
  slot_t       dep_q         [DEPTH];
  cm_mesi_e    grant_q       [DEPTH];
  cm_served_e  served_q      [DEPTH];
  cm_ep_t      node_q        [DEPTH];
  cm_stamp_t   stamp_q       [DEPTH];
  intake_t     beat_intake_q [DEPTH];

  slot_t       alloc_ptr_q;
  slot_t       retire_ptr_q;
  slot_t       deliver_ptr_q;
  slot_t       fetch_slot_q;
  logic        fetch_beat_q;
  cm_stamp_t   cycle_q;

  slot_mask_t  done;
  slot_mask_t  line_match;
  logic        line_hit;
  slot_t       line_slot;
  logic        alloc;
  cm_bankset_t alloc_bankset;
  cm_subbank_t alloc_subbank;

  // decode of the new request
  assign alloc = alloc_valid_i && alloc_ready_o;
  assign alloc_bankset = addr_bankset(alloc_req_i.addr, NUM_BANKSETS);
  assign alloc_subbank = addr_subbank(alloc_req_i.addr, NUM_BANKSETS, BANK_KB);
  assign alloc_ready_o = !valid_q[alloc_ptr_q];
  assign alloc_slot_o = alloc_ptr_q;

  // a slot is done once the core has its response and every answer is in
  assign done = valid_q & delivered_q & present_q & ~yard_wait_q & ~hub_wait_q;

  // same-line hold behind the youngest older request to the line
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      line_match[slot] = valid_q[slot] && tail_q[slot] && !done[slot] &&
                         (addr_q[slot] == alloc_req_i.addr);
    end
  end

  assign line_hit  = (line_match != '0);
  assign line_slot = slot_index(line_match);

  // issue selection
  slot_mask_t want;
  slot_mask_t grant;
  logic       new_want;
  logic       issue_new;
  slot_t      issue_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      want[slot] = valid_q[slot] && !held_q[slot] && !sent_q[slot] &&
                   yard_credit_i[bankset_q[slot]] && hub_credit_i[bankset_q[slot]][subbank_q[slot]];
      want[slot] = want[slot] || (valid_q[slot] && far_q[slot] && locator_credit_i[bankset_q[slot]]);
    end
    if (new_want) begin
      want[alloc_ptr_q] = 1'b1;
    end
  end

  assign new_want = alloc && !line_hit && yard_credit_i[alloc_bankset] &&
                    hub_credit_i[alloc_bankset][alloc_subbank];

  cm_rr_arbiter #(
      .N(DEPTH)
  ) u_issue_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(want),
      .grant_o  (grant),
      .advance_i(issue_valid_o)
  );

  assign issue_slot = slot_index(grant);
  assign issue_new = new_want && (issue_slot == alloc_ptr_q);
  assign issue_valid_o = issue_enable_i && (want != '0);
  assign issue_slot_o = issue_slot;
  assign issue_far_o = !issue_new && far_q[issue_slot];
  assign issue_req_o.op = issue_new ? alloc_req_i.op : op_q[issue_slot];
  assign issue_req_o.addr = issue_new ? alloc_req_i.addr : addr_q[issue_slot];
  assign issue_bankset_o = issue_new ? alloc_bankset : bankset_q[issue_slot];
  assign issue_subbank_o = issue_new ? alloc_subbank : subbank_q[issue_slot];

  // answer decode, one answer per intake
  cm_hdr_t      answer       [CORE_INTAKES];
  slot_t        answer_slot  [CORE_INTAKES];
  intake_mask_t from_yard;
  intake_mask_t from_hub;
  intake_mask_t first_answer;
  intake_mask_t answer_data;
  intake_mask_t answer_ack;
  intake_mask_t answer_miss;
  intake_mask_t answer_retry;
  intake_mask_t answer_pull;
  intake_mask_t answer_final;
  intake_mask_t go_far;
  logic         same_slot;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      answer[intake] = answer_flit_i[intake].hdr;
      answer_slot[intake] = answer[intake].txn[SLOT_W-1:0];
      answer_data[intake] = answer_valid_i[intake] && (answer[intake].op == OP_RSP_DATA);
      answer_ack[intake] = answer_valid_i[intake] && (answer[intake].op == OP_RSP_ACK);
      answer_miss[intake] = answer_valid_i[intake] && (answer[intake].op == OP_RSP_MISS);
      answer_retry[intake] = answer_valid_i[intake] && (answer[intake].op == OP_RSP_RETRY);
      answer_pull[intake] = answer_valid_i[intake] && (answer[intake].op == OP_RSP_PULL);
      first_answer[intake] = (answer_data[intake] && !answer[intake].beat) || answer_ack[intake] ||
          answer_miss[intake] || answer_pull[intake];
      answer_final[intake] = (answer_data[intake] && !answer[intake].beat) || answer_ack[intake];

      // The first answer from a near bank returns its probe credit. The own yard bank answers
      // on the local intake and the hub on the mesh intake, and no far answer is owed while a
      // near answer is, so the intake names the bank without a compare of the source.
      from_yard[intake] = (intake == INTAKE_LOCAL) && yard_wait_q[answer_slot[intake]];
      from_hub[intake] = (intake == INTAKE_MESH) && hub_wait_q[answer_slot[intake]];
      yard_return_o[intake] = first_answer[intake] && from_yard[intake];
      hub_return_o[intake] = first_answer[intake] && from_hub[intake];
      return_bankset_o[intake] = bankset_q[answer_slot[intake]];
      return_subbank_o[intake] = subbank_q[answer_slot[intake]];
      pull_valid_o[intake] = answer_pull[intake];
      release_valid_o[intake] = answer_ack[intake] && (op_q[answer_slot[intake]] == REQ_WRITEBACK);
    end
  end

  // A Miss sends the request far when the other near bank has answered without a hit. The other
  // bank can answer the same probe in the same cycle on the other intake.
  assign same_slot = (answer_slot[INTAKE_MESH] == answer_slot[INTAKE_LOCAL]);

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      logic other_owed;
      logic other_now;
      other_owed = (intake == INTAKE_LOCAL) ? hub_wait_q[answer_slot[intake]] :
          yard_wait_q[answer_slot[intake]];
      other_now = same_slot && first_answer[1-intake] && (from_yard[1-intake] || from_hub[1-intake]);
      go_far[intake] = answer_miss[intake] && !hit_q[answer_slot[intake]] &&
          (other_now ? answer_miss[1-intake] : !other_owed);
    end
  end

  // snoop ordering
  slot_mask_t snoop_hits;
  slot_mask_t older;
  slot_t      snoop_slot;
  slot_t      snoop_age;

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      snoop_hits[slot] = valid_q[slot] && !held_q[slot] && !delivered_q[slot] &&
                         (addr_q[slot] == snoop_addr_i);
    end
  end

  assign snoop_slot = slot_index(snoop_hits);
  assign snoop_age  = snoop_slot - retire_ptr_q;

  // An answer arriving this cycle on either intake can pass straight into the output FIFO, so it
  // counts as answered. A snoop ordered now then waits for the response instead of meeting its
  // first beat.
  intake_mask_t answer_meets;
  logic         answer_now;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      answer_meets[intake] = answer_final[intake] && (answer_slot[intake] == snoop_slot);
    end
  end

  assign answer_now = (answer_meets != '0);

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      older[slot] = (slot_t'(slot) - retire_ptr_q) < snoop_age;
    end
  end

  assign snoop_match_o.found = (snoop_hits != '0);
  assign snoop_match_o.op = op_q[snoop_slot];
  assign snoop_match_o.sent = sent_q[snoop_slot];
  assign snoop_match_o.answered = answered_q[snoop_slot] || answer_now;
  assign snoop_match_o.arriving = answer_now;
  assign snoop_match_o.present = present_q[snoop_slot];
  assign snoop_match_o.older_missing = ((older & valid_q & ~present_q) != '0);
  assign snoop_match_o.grant = grant_q[snoop_slot];
  assign snoop_match_o.given = given_q[snoop_slot];

  // probe fences
  slot_mask_t near_wait;

  assign near_wait = yard_wait_q | hub_wait_q;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        fence_match_o[intake][slot] = near_wait[slot] && (addr_q[slot] == fence_addr_i[intake]);
      end
      if (issue_valid_o && !issue_far_o && (issue_req_o.addr == fence_addr_i[intake])) begin
        fence_match_o[intake][issue_slot] = 1'b1;
      end
    end
  end

  assign near_wait_o = near_wait;

  // response beats, one store per intake
  // Each intake writes its own store, because two data answers can arrive in one cycle. Both
  // beats of an answer come from one bank and so on one intake, which the slot records.
  logic                      ram_read;
  logic     [RAM_ADDR_W-1:0] ram_raddr;
  cm_beat_t                  ram_rdata  [CORE_INTAKES];
  cm_beat_t                  answer_beat[CORE_INTAKES];

  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_beats
    assign answer_beat[intake].poison = answer[intake].poison;
    assign answer_beat[intake].data   = answer_flit_i[intake].data;

    cm_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH($bits(cm_beat_t))
    ) u_beats (
        .clk_i  (clk_i),
        .read_i (ram_read),
        .raddr_i(ram_raddr),
        .rdata_o(ram_rdata[intake]),
        .write_i(answer_data[intake]),
        .waddr_i({answer_slot[intake], answer[intake].beat}),
        .wdata_i(answer_beat[intake])
    );
  end

  // fetch toward the core in request order
  logic                            fetch_ready;
  logic                            fetch;
  logic                            bypass;
  logic                            room;
  logic                            advance;
  logic                            advance_beat;
  logic                            stage_valid_q;
  cm_core_rsp_t                    stage_rsp_q;
  slot_t                           stage_slot_q;
  intake_t                         stage_intake_q;
  intake_mask_t                    bypass_hit;
  intake_t                         bypass_intake;
  logic                            bypass_beat;
  out_entry_t                      push_entry;
  logic                            push;
  logic                            push_ready;
  out_entry_t                      out_entry;
  logic                            pop;
  logic         [FIFO_COUNT_W-1:0] fifo_count;

  // A delivered request stays valid until its last near answer, so in a full buffer the fetch
  // slot can come round to it again. Only requests not yet fetched are counted as ready.
  slot_count_t                     unfetched_q;

  assign fetch_ready = (unfetched_q != '0) && valid_q[fetch_slot_q] &&
                       (has_data_q[fetch_slot_q] ?
                        (fetch_beat_q ? present_q[fetch_slot_q] : answered_q[fetch_slot_q]) :
                        present_q[fetch_slot_q]);
  assign room = (32'(fifo_count) + 32'(stage_valid_q)) < RSP_FIFO_DEPTH;

  // A snoop waiting for the core's ready was ordered ahead of every response to its line that
  // has not started, so the first beat of such a response waits until the core takes the snoop.
  logic snoop_ahead;

  assign snoop_ahead = snoop_out_valid_i && !fetch_beat_q &&
                       (addr_q[fetch_slot_q] == snoop_out_addr_i);
  assign fetch = room && fetch_ready && !snoop_ahead;

  // an answer for the next beat in order skips the beat store
  always_comb begin
    bypass_intake = '0;
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      bypass_hit[intake] = (answer_slot[intake] == fetch_slot_q) &&
          ((answer_data[intake] && (answer[intake].beat == fetch_beat_q)) ||
           (answer_ack[intake] && !fetch_beat_q));
      if (bypass_hit[intake]) begin
        bypass_intake = intake_t'(intake);
      end
    end
  end

  assign bypass_beat = answer[bypass_intake].beat;
  assign bypass = room && !stage_valid_q && !snoop_ahead && (bypass_hit != '0);

  assign ram_read = fetch && has_data_q[fetch_slot_q];
  assign ram_raddr = {fetch_slot_q, fetch_beat_q};
  assign advance = fetch || bypass;
  assign advance_beat = fetch ? (has_data_q[fetch_slot_q] && !fetch_beat_q) :
                                (answer_data[bypass_intake] && !fetch_beat_q);

  always_comb begin
    push_entry.slot = fetch_slot_q;
    push_entry.rsp.data = answer_flit_i[bypass_intake].data;
    push_entry.rsp.poison = answer[bypass_intake].poison;
    push_entry.rsp.has_data = answer_data[bypass_intake];
    push_entry.rsp.last = answer_ack[bypass_intake] || bypass_beat;
    push_entry.rsp.grant = bypass_beat ? grant_q[fetch_slot_q] : answer[bypass_intake].state;
    push_entry.rsp.served = bypass_beat ? served_q[fetch_slot_q] :
        served_by(answer[bypass_intake].src, core_i, answer[bypass_intake].miss);
    push_entry.rsp.node = answer[bypass_intake].src;
    if (stage_valid_q) begin
      push_entry.slot = stage_slot_q;
      push_entry.rsp  = stage_rsp_q;
      if (stage_rsp_q.has_data) begin
        push_entry.rsp.data   = ram_rdata[stage_intake_q].data;
        push_entry.rsp.poison = ram_rdata[stage_intake_q].poison;
      end
    end
  end

  assign push = stage_valid_q || bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      stage_slot_q <= fetch_slot_q;
      stage_intake_q <= beat_intake_q[fetch_slot_q];
      stage_rsp_q.data <= '0;
      stage_rsp_q.poison <= 1'b0;
      stage_rsp_q.has_data <= has_data_q[fetch_slot_q];
      stage_rsp_q.last <= !has_data_q[fetch_slot_q] || fetch_beat_q;
      stage_rsp_q.grant <= grant_q[fetch_slot_q];
      stage_rsp_q.served <= served_q[fetch_slot_q];
      stage_rsp_q.node <= node_q[fetch_slot_q];
    end
  end

  cm_fifo #(
      .T    (out_entry_t),
      .DEPTH(RSP_FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_entry),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (out_entry),
      .count_o    (fifo_count)
  );

  assign rsp_o = out_entry.rsp;
  assign pop   = rsp_valid_o && rsp_ready_i;

  // completion events
  logic      shown_q;
  cm_stamp_t latency_q;
  cm_stamp_t latency_now;
  logic      first_beat;
  cm_event_t event_q;

  assign latency_now = cycle_q - stamp_q[out_entry.slot];
  assign first_beat  = !out_entry.rsp.has_data || !out_entry.rsp.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q   <= 1'b0;
      latency_q <= '0;
      event_q   <= '0;
      cycle_q   <= '0;
    end else begin
      cycle_q <= cycle_q + cm_stamp_t'(1);
      event_q.valid <= pop && out_entry.rsp.last;
      event_q.op <= op_q[out_entry.slot];
      event_q.served <= out_entry.rsp.served;
      event_q.latency <= shown_q ? latency_q : latency_now;
      if (pop && out_entry.rsp.last) begin
        shown_q <= 1'b0;
      end else if (rsp_valid_o && first_beat && !shown_q) begin
        shown_q   <= 1'b1;
        latency_q <= latency_now;
      end
    end
  end

  assign event_o = event_q;

  // slot control next state
  always_comb begin
    valid_d = valid_q;
    tail_d = tail_q;
    held_d = held_q;
    sent_d = sent_q;
    yard_wait_d = yard_wait_q;
    hub_wait_d = hub_wait_q;
    hit_d = hit_q;
    far_d = far_q;
    far_out_d = far_out_q;
    answered_d = answered_q;
    present_d = present_q;
    delivered_d = delivered_q;
    has_data_d = has_data_q;
    given_d = given_q;

    // wake requests whose older same-line request is done
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (held_q[slot] && done[dep_q[slot]]) begin
        held_d[slot] = 1'b0;
      end
    end

    // issue
    if (issue_valid_o && !issue_new) begin
      if (issue_far_o) begin
        far_d[issue_slot] = 1'b0;
        far_out_d[issue_slot] = 1'b1;
      end else begin
        sent_d[issue_slot] = 1'b1;
        yard_wait_d[issue_slot] = 1'b1;
        hub_wait_d[issue_slot] = 1'b1;
      end
    end

    // answers
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (first_answer[intake] && from_yard[intake]) begin
        yard_wait_d[answer_slot[intake]] = 1'b0;
      end
      if (first_answer[intake] && from_hub[intake]) begin
        hub_wait_d[answer_slot[intake]] = 1'b0;
      end
      if (first_answer[intake] && !answer_miss[intake]) begin
        if (from_yard[intake] || from_hub[intake]) begin
          hit_d[answer_slot[intake]] = 1'b1;
        end else begin
          far_out_d[answer_slot[intake]] = 1'b0;
        end
      end
      if (answer_retry[intake]) begin
        far_d[answer_slot[intake]] = 1'b1;
        far_out_d[answer_slot[intake]] = 1'b0;
      end
      if (answer_final[intake]) begin
        answered_d[answer_slot[intake]] = 1'b1;
        has_data_d[answer_slot[intake]] = answer_data[intake];
      end
      if ((answer_data[intake] && answer[intake].beat) || answer_ack[intake]) begin
        present_d[answer_slot[intake]] = 1'b1;
      end

      // WriteBack data leaves the adapter once, by Pull or by one snoop answer
      if (answer_pull[intake]) begin
        given_d[answer_slot[intake]] = 1'b1;
      end
    end

    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (go_far[intake]) begin
        far_d[answer_slot[intake]] = 1'b1;
      end
    end
    if (give_valid_i) begin
      given_d[snoop_slot] = 1'b1;
    end

    // delivery and retirement
    if (pop && out_entry.rsp.last) begin
      delivered_d[out_entry.slot] = 1'b1;
    end
    if (done[retire_ptr_q]) begin
      valid_d[retire_ptr_q] = 1'b0;
    end

    // allocation
    if (alloc) begin
      valid_d[alloc_ptr_q] = 1'b1;
      tail_d[alloc_ptr_q] = 1'b1;
      held_d[alloc_ptr_q] = line_hit;
      sent_d[alloc_ptr_q] = issue_new && issue_valid_o;
      yard_wait_d[alloc_ptr_q] = issue_new && issue_valid_o;
      hub_wait_d[alloc_ptr_q] = issue_new && issue_valid_o;
      hit_d[alloc_ptr_q] = 1'b0;
      far_d[alloc_ptr_q] = 1'b0;
      far_out_d[alloc_ptr_q] = 1'b0;
      answered_d[alloc_ptr_q] = 1'b0;
      present_d[alloc_ptr_q] = 1'b0;
      delivered_d[alloc_ptr_q] = 1'b0;
      has_data_d[alloc_ptr_q] = 1'b0;
      given_d[alloc_ptr_q] = 1'b0;
      if (line_hit) begin
        tail_d[line_slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tail_q <= '0;
      held_q <= '0;
      sent_q <= '0;
      yard_wait_q <= '0;
      hub_wait_q <= '0;
      hit_q <= '0;
      far_q <= '0;
      far_out_q <= '0;
      answered_q <= '0;
      present_q <= '0;
      delivered_q <= '0;
      has_data_q <= '0;
      given_q <= '0;
      alloc_ptr_q <= '0;
      retire_ptr_q <= '0;
      deliver_ptr_q <= '0;
      fetch_slot_q <= '0;
      fetch_beat_q <= 1'b0;
      unfetched_q <= '0;
    end else begin
      valid_q <= valid_d;
      tail_q <= tail_d;
      held_q <= held_d;
      sent_q <= sent_d;
      yard_wait_q <= yard_wait_d;
      hub_wait_q <= hub_wait_d;
      hit_q <= hit_d;
      far_q <= far_d;
      far_out_q <= far_out_d;
      answered_q <= answered_d;
      present_q <= present_d;
      delivered_q <= delivered_d;
      has_data_q <= has_data_d;
      given_q <= given_d;
      if (alloc) begin
        alloc_ptr_q <= alloc_ptr_q + slot_t'(1);
      end
      if (done[retire_ptr_q]) begin
        retire_ptr_q <= retire_ptr_q + slot_t'(1);
      end
      if (pop && out_entry.rsp.last) begin
        deliver_ptr_q <= deliver_ptr_q + slot_t'(1);
      end
      if (advance) begin
        fetch_beat_q <= advance_beat;
        if (!advance_beat) begin
          fetch_slot_q <= fetch_slot_q + slot_t'(1);
        end
      end
      unfetched_q <= unfetched_q + slot_count_t'(alloc) - slot_count_t'(advance && !advance_beat);
    end
  end

  // slot payload
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      addr_q[alloc_ptr_q] <= alloc_req_i.addr;
      op_q[alloc_ptr_q] <= alloc_req_i.op;
      bankset_q[alloc_ptr_q] <= alloc_bankset;
      subbank_q[alloc_ptr_q] <= alloc_subbank;
      dep_q[alloc_ptr_q] <= line_slot;
      stamp_q[alloc_ptr_q] <= cycle_q;
    end
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      if (answer_final[intake]) begin
        grant_q[answer_slot[intake]] <= answer[intake].state;
        served_q[answer_slot[intake]] <= served_by(answer[intake].src, core_i, answer[intake].miss);
        node_q[answer_slot[intake]] <= answer[intake].src;
        beat_intake_q[answer_slot[intake]] <= intake_t'(intake);
      end
    end
    if (lower_valid_i && (lower_grant_i < grant_q[snoop_slot])) begin
      grant_q[snoop_slot] <= lower_grant_i;
    end
  end

  // unused header fields of the answers
  logic [CORE_INTAKES-1:0] unused_answer;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      unused_answer[intake] = ^{answer[intake].cls, answer[intake].route, answer[intake].dst,
                                answer[intake].addr, answer[intake].req, answer[intake].core,
                                answer[intake].mshr, answer[intake].fill, answer[intake].way,
                                answer[intake].bank, answer[intake].sharers,
                                answer[intake].credit, answer[intake].maint,
                                answer[intake].owner, answer[intake].keep, answer[intake].dirty,
                                answer[intake].valid_line, answer[intake].last};
    end
  end

  // slot numbers wrap, and the transaction field of a flit must hold one
  `CM_ASSERT_INIT(rob_depth_valid, DEPTH >= 2 && DEPTH <= ROB_DEPTH && (DEPTH & (DEPTH - 1)) == 0)
  `CM_ASSERT_NEVER(rob_overflow, alloc_valid_i && !alloc_ready_o)
  `CM_ASSERT_ONEHOT0(rob_line_match_onehot, line_match)
  `CM_ASSERT_ONEHOT0(rob_snoop_match_onehot, snoop_hits)
  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_answer_check
    `CM_ASSERT(rob_answer_reserved,
               (answer_data[intake] || answer_ack[intake] || answer_miss[intake] ||
                answer_retry[intake] || answer_pull[intake]) |->
                   (valid_q[answer_slot[intake]] && sent_q[answer_slot[intake]]))
    `CM_ASSERT(rob_miss_from_near, answer_miss[intake] |-> (from_yard[intake] || from_hub[intake]))
    `CM_ASSERT(rob_near_source,
               (first_answer[intake] && (from_yard[intake] || from_hub[intake])) |->
                   (answer[intake].src == (from_yard[intake] ?
                    ep_yard(
                   core_i, bankset_q[answer_slot[intake]]
               ) : ep_hub(
                   bankset_q[answer_slot[intake]]
               ))))
    `CM_ASSERT_NEVER(rob_near_intake,
                     first_answer[intake] && (intake == INTAKE_MESH) &&
                     yard_wait_q[answer_slot[intake]] &&
                     answer[intake].src == ep_yard(
                     core_i, bankset_q[answer_slot[intake]]))
    `CM_ASSERT(rob_retry_after_far, answer_retry[intake] |-> far_out_q[answer_slot[intake]])
    `CM_ASSERT(rob_answer_not_done,
               (answer_data[intake] || answer_ack[intake]) |-> !present_q[answer_slot[intake]])
    `CM_ASSERT(rob_second_beat_intake,
               (answer_data[intake] && answer[intake].beat) |->
                   (answered_q[answer_slot[intake]] &&
                    (beat_intake_q[answer_slot[intake]] == intake_t'(intake))))
  end

  // one bank serves a request, so two intakes never complete one slot in the same cycle
  logic same_slot_final;

  assign same_slot_final = answer_final[INTAKE_MESH] && answer_final[INTAKE_LOCAL] &&
                           (answer_slot[INTAKE_MESH] == answer_slot[INTAKE_LOCAL]);

  `CM_ASSERT_NEVER(rob_answers_one_slot, same_slot_final)
  `CM_ASSERT_ONEHOT0(rob_bypass_single, bypass_hit)
  `CM_COVER(rob_two_answers, answer_valid_i == '1)
  `CM_COVER(rob_two_data_answers, answer_data == '1)
  `CM_COVER(rob_near_answers_together,
            first_answer == '1 && answer_slot[INTAKE_MESH] == answer_slot[INTAKE_LOCAL])

  `CM_ASSERT_NEVER(rob_fetch_and_bypass, fetch && bypass)
  `CM_ASSERT(rob_push_room, push |-> push_ready)
  `CM_ASSERT(rob_in_order, pop |-> (out_entry.slot == deliver_ptr_q))
  `CM_ASSERT(rob_give_writeback,
             give_valid_i |-> (snoop_match_o.found && (snoop_match_o.op == REQ_WRITEBACK)))
  `CM_ASSERT(rob_lower_present, lower_valid_i |-> (snoop_match_o.found && snoop_match_o.present))
  `CM_ASSERT(rob_retire_in_order, done[retire_ptr_q] |-> valid_q[retire_ptr_q])
  `CM_ASSERT_HANDSHAKE(rob_rsp, rsp_valid_o, rsp_ready_i, rsp_o)

  // no snoop taken with the first beat or between the beats of a response to its line
  logic      between_beats_q;
  cm_laddr_t between_line_q;
  cm_laddr_t pop_line;

  assign pop_line = addr_q[out_entry.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      between_beats_q <= 1'b0;
      between_line_q  <= '0;
    end else if (pop) begin
      between_beats_q <= !out_entry.rsp.last;
      between_line_q  <= pop_line;
    end
  end

  `CM_ASSERT_NEVER(
      rob_snoop_between_beats,
      snoop_taken_i && ((between_beats_q && (snoop_out_addr_i == between_line_q)) || (pop && !out_entry.rsp.last && (snoop_out_addr_i == pop_line))))

endmodule
