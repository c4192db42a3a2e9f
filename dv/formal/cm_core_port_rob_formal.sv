`include "cm_formal.svh"

module cm_core_port_rob_formal
  import cm_pkg::*;
  import cm_core_port_pkg::*;
#(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned DELIVER_BOUND = 4,
    parameter  int unsigned RETIRE_BOUND  = 2,
    localparam int unsigned SLOT_W        = $clog2(DEPTH),
    localparam int unsigned SEQUENCE_W    = SLOT_W + 1,
    localparam int unsigned STIMULUS_W    = 37 + CORE_INTAKES * (5 + SLOT_W) + SEQUENCE_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  localparam cm_core_t CORE = 3'd2;
  localparam int unsigned BOUND_W = 4;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DEPTH-1:0] slot_mask_t;
  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [CORE_INTAKES-1:0] intake_mask_t;

  typedef enum logic [1:0] {
    SOURCE_YARD = 2'd0,
    SOURCE_HUB  = 2'd1,
    SOURCE_FAR  = 2'd2
  } source_e;

  typedef enum logic [2:0] {
    KIND_MISS  = 3'd0,
    KIND_DATA  = 3'd1,
    KIND_ACK   = 3'd2,
    KIND_PULL  = 3'd3,
    KIND_RETRY = 3'd4
  } kind_e;

  // stimulus, with one answer and one fence line per intake
  logic                                         alloc_wanted;
  logic         [                          2:0] alloc_op;
  logic                                         alloc_line;
  logic         [             MAX_BANKSETS-1:0] yard_credit;
  logic         [MAX_BANKSETS*HUB_SUBBANKS-1:0] hub_credit;
  logic         [             MAX_BANKSETS-1:0] locator_credit;
  logic                                         issue_enable;
  intake_mask_t                                 answer_wanted;
  slot_t                                        answer_slot     [CORE_INTAKES];
  intake_mask_t                                 answer_far;
  logic         [                          2:0] answer_kind     [CORE_INTAKES];
  logic                                         rsp_ready;
  logic                                         snoop_line;
  logic                                         give_wanted;
  logic                                         snoop_out_valid;
  logic                                         snoop_out_line;
  intake_mask_t                                 fence_line;
  sequence_t                                    watch;

  assign {alloc_wanted, alloc_op, alloc_line, yard_credit, hub_credit, locator_credit,
          issue_enable, answer_wanted, answer_slot[0], answer_slot[1], answer_far,
          answer_kind[0], answer_kind[1], rsp_ready, snoop_line, give_wanted, snoop_out_valid,
          snoop_out_line, fence_line, watch} = stimulus_i;

  // reorder buffer
  logic            alloc_valid;
  cm_core_req_t    alloc_req;
  logic            alloc_ready;
  slot_t           alloc_slot;
  logic            issue_valid;
  logic            issue_far;
  slot_t           issue_slot;
  cm_core_req_t    issue_req;
  cm_bankset_t     issue_bankset;
  cm_subbank_t     issue_subbank;
  intake_mask_t    answer_valid;
  cm_flit_t        answer_flit   [CORE_INTAKES];
  intake_mask_t    yard_return;
  intake_mask_t    hub_return;
  cm_bankset_t     return_bankset[CORE_INTAKES];
  cm_subbank_t     return_subbank[CORE_INTAKES];
  intake_mask_t    pull_valid;
  intake_mask_t    release_valid;
  cm_snoop_match_t snoop_match;
  logic            give_valid;
  cm_laddr_t       fence_addr    [CORE_INTAKES];
  slot_mask_t      fence_match   [CORE_INTAKES];
  slot_mask_t      near_wait;
  logic            rsp_valid;
  cm_core_rsp_t    rsp;
  cm_event_t       rob_event;

  cm_core_port_rob #(
      .NUM_BANKSETS(MAX_BANKSETS),
      .BANK_KB     (256),
      .DEPTH       (DEPTH)
  ) u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_i           (CORE),
      .alloc_valid_i    (alloc_valid),
      .alloc_req_i      (alloc_req),
      .alloc_ready_o    (alloc_ready),
      .alloc_slot_o     (alloc_slot),
      .yard_credit_i    (yard_credit),
      .hub_credit_i     (hub_credit),
      .locator_credit_i (locator_credit),
      .issue_enable_i   (issue_enable),
      .issue_valid_o    (issue_valid),
      .issue_far_o      (issue_far),
      .issue_slot_o     (issue_slot),
      .issue_req_o      (issue_req),
      .issue_bankset_o  (issue_bankset),
      .issue_subbank_o  (issue_subbank),
      .answer_valid_i   (answer_valid),
      .answer_flit_i    (answer_flit),
      .yard_return_o    (yard_return),
      .hub_return_o     (hub_return),
      .return_bankset_o (return_bankset),
      .return_subbank_o (return_subbank),
      .pull_valid_o     (pull_valid),
      .release_valid_o  (release_valid),
      .snoop_addr_i     (cm_laddr_t'(snoop_line)),
      .snoop_match_o    (snoop_match),
      .lower_valid_i    (1'b0),
      .lower_grant_i    (MESI_I),
      .give_valid_i     (give_valid),
      .snoop_out_valid_i(snoop_out_valid),
      .snoop_out_addr_i (cm_laddr_t'(snoop_out_line)),
      .snoop_taken_i    (1'b0),
      .fence_addr_i     (fence_addr),
      .fence_match_o    (fence_match),
      .near_wait_o      (near_wait),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .rsp_o            (rsp),
      .event_o          (rob_event)
  );

  // core side
  logic alloc;
  logic pop;
  logic pop_last;

  assign alloc_valid = alloc_wanted && alloc_ready && (alloc_op <= 3'(REQ_EVICT));
  assign alloc_req.op = cm_req_e'(alloc_op);
  assign alloc_req.addr = cm_laddr_t'(alloc_line);
  assign alloc = alloc_valid && alloc_ready;
  assign pop = rsp_valid && rsp_ready;
  assign pop_last = pop && rsp.last;
  assign give_valid = give_wanted && snoop_match.found && (snoop_match.op == REQ_WRITEBACK);
  assign fence_addr[0] = cm_laddr_t'(fence_line[0]);
  assign fence_addr[1] = cm_laddr_t'(fence_line[1]);

  // shadow of every slot as the banks see it
  slot_mask_t allocated_q;
  slot_mask_t near_sent_q;
  slot_mask_t yard_owed_q;
  slot_mask_t hub_owed_q;
  slot_mask_t hit_q;
  slot_mask_t far_due_q;
  slot_mask_t far_owed_q;
  slot_mask_t beat_owed_q;
  slot_mask_t ack_owed_q;
  slot_mask_t answered_q;
  slot_mask_t complete_q;
  slot_mask_t has_data_q;
  slot_mask_t delivered_q;
  slot_mask_t marked_q;
  slot_mask_t line_q;
  slot_mask_t writeback_q;
  source_e    owed_source_q[DEPTH];
  intake_mask_t owed_intake_q[DEPTH];

  slot_mask_t finished;
  slot_mask_t busy;

  // A Miss sends the request far when the other near bank has answered earlier without a hit,
  // or answers in the same cycle on the other intake with a Miss.
  intake_mask_t go_far;

  assign finished = delivered_q & ~yard_owed_q & ~hub_owed_q;
  assign busy = allocated_q & ~finished;

  // One answer per intake and cycle, sent only where the protocol allows it. The mesh intake
  // carries the hub and far banks, and the local intake the yard and a far own yard bank. Both
  // beats of a data answer, and a Pull and its Ack, use one intake.
  source_e      source        [CORE_INTAKES];
  kind_e        kind          [CORE_INTAKES];
  cm_bankset_t  answer_bankset[CORE_INTAKES];
  intake_mask_t second_beat;
  intake_mask_t after_pull;
  intake_mask_t near_first;
  intake_mask_t far_first;
  intake_mask_t hit_now;
  intake_mask_t legal;
  logic         same_slot;
  logic         clash;

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      source[intake] = answer_far[intake] ? SOURCE_FAR :
          ((intake == INTAKE_LOCAL) ? SOURCE_YARD : SOURCE_HUB);
      kind[intake] = (answer_kind[intake] > 3'(KIND_RETRY)) ? KIND_DATA : kind_e'(answer_kind[intake]);
      answer_bankset[intake] = addr_bankset(cm_laddr_t'(line_q[answer_slot[intake]]), MAX_BANKSETS);
      second_beat[intake] = beat_owed_q[answer_slot[intake]] &&
          (owed_source_q[answer_slot[intake]] == source[intake]) &&
          owed_intake_q[answer_slot[intake]][intake];
      after_pull[intake] = ack_owed_q[answer_slot[intake]] &&
          (owed_source_q[answer_slot[intake]] == source[intake]) &&
          owed_intake_q[answer_slot[intake]][intake];
      near_first[intake] = ((source[intake] == SOURCE_YARD) && yard_owed_q[answer_slot[intake]]) ||
          ((source[intake] == SOURCE_HUB) && hub_owed_q[answer_slot[intake]]);
      far_first[intake] = (source[intake] == SOURCE_FAR) && far_owed_q[answer_slot[intake]];
      hit_now[intake] = near_first[intake] && (kind[intake] != KIND_MISS);

      legal[intake] = 1'b0;
      if (second_beat[intake]) begin
        legal[intake] = (kind[intake] == KIND_DATA);
      end else if (after_pull[intake]) begin
        legal[intake] = (kind[intake] == KIND_ACK);
      end else if (near_first[intake]) begin
        case (kind[intake])
          KIND_MISS: legal[intake] = 1'b1;
          KIND_DATA, KIND_ACK: legal[intake] = !hit_q[answer_slot[intake]];
          KIND_PULL:
          legal[intake] = !hit_q[answer_slot[intake]] && writeback_q[answer_slot[intake]];
          default: legal[intake] = 1'b0;
        endcase
      end else if (far_first[intake]) begin
        case (kind[intake])
          KIND_DATA, KIND_ACK, KIND_RETRY: legal[intake] = 1'b1;
          KIND_PULL: legal[intake] = writeback_q[answer_slot[intake]];
          default: legal[intake] = 1'b0;
        endcase
      end
    end
  end

  // at most one bank hits, one far answer is owed, and one data answer is in flight per slot
  assign same_slot = answer_slot[0] == answer_slot[1];
  assign clash = same_slot && ((hit_now[0] && hit_now[1]) || (far_first[0] && far_first[1]) ||
                               (second_beat[0] && second_beat[1]) || (after_pull[0] && after_pull[1]));

  assign answer_valid[0] = answer_wanted[0] && legal[0];
  assign answer_valid[1] = answer_wanted[1] && legal[1] && !(answer_valid[0] && clash);

  // the marked request carries E and a set low data bit, every other one S and a clear bit
  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      answer_flit[intake] = '0;
      answer_flit[intake].hdr.cls = CLASS_RSP;
      answer_flit[intake].hdr.txn = cm_txn_t'(answer_slot[intake]);
      answer_flit[intake].hdr.beat = second_beat[intake];
      answer_flit[intake].hdr.state = marked_q[answer_slot[intake]] ? MESI_E : MESI_S;
      answer_flit[intake].hdr.poison = marked_q[answer_slot[intake]];
      answer_flit[intake].data[0] = marked_q[answer_slot[intake]];
      answer_flit[intake].data[1] = second_beat[intake];
      case (source[intake])
        SOURCE_YARD: answer_flit[intake].hdr.src = ep_yard(CORE, answer_bankset[intake]);
        SOURCE_HUB: answer_flit[intake].hdr.src = ep_hub(answer_bankset[intake]);
        default: answer_flit[intake].hdr.src = ep_locator(answer_bankset[intake]);
      endcase
      case (kind[intake])
        KIND_MISS: answer_flit[intake].hdr.op = OP_RSP_MISS;
        KIND_DATA: answer_flit[intake].hdr.op = OP_RSP_DATA;
        KIND_ACK:  answer_flit[intake].hdr.op = OP_RSP_ACK;
        KIND_PULL: answer_flit[intake].hdr.op = OP_RSP_PULL;
        default:   answer_flit[intake].hdr.op = OP_RSP_RETRY;
      endcase
    end
  end

  always_comb begin
    for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
      logic other_owed;
      logic other_now;
      other_owed = (source[intake] == SOURCE_YARD) ? hub_owed_q[answer_slot[intake]] :
          yard_owed_q[answer_slot[intake]];
      other_now = answer_valid[1-intake] && same_slot && near_first[1-intake];
      go_far[intake] = !hit_q[answer_slot[intake]] &&
          (other_now ? (kind[1-intake] == KIND_MISS) : !other_owed);
    end
  end

  // request numbers and the watched request, drawn in reset
  sequence_t in_count_q;
  sequence_t out_count_q;
  sequence_t watch_q;
  logic      armed_q;
  logic      second_q;
  slot_t     head;
  logic      pending;
  logic      watched;

  assign head = slot_t'(out_count_q);
  assign pending = (in_count_q != out_count_q);
  assign watched = armed_q && (out_count_q == watch_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
      armed_q     <= 1'b0;
      second_q    <= 1'b0;
    end else begin
      if (alloc) begin
        in_count_q <= in_count_q + sequence_t'(1);
      end
      if (pop_last) begin
        out_count_q <= out_count_q + sequence_t'(1);
      end
      if (alloc && !armed_q && in_count_q == watch_q) begin
        armed_q <= 1'b1;
      end else if (pop_last && watched) begin
        armed_q <= 1'b0;
      end
      if (pop) begin
        second_q <= !rsp.last;
      end
    end
  end

  // shadow update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      near_sent_q <= '0;
      yard_owed_q <= '0;
      hub_owed_q  <= '0;
      hit_q       <= '0;
      far_due_q   <= '0;
      far_owed_q  <= '0;
      beat_owed_q <= '0;
      ack_owed_q  <= '0;
      answered_q  <= '0;
      complete_q  <= '0;
      has_data_q  <= '0;
      delivered_q <= '0;
      marked_q    <= '0;
      line_q      <= '0;
      writeback_q <= '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        owed_source_q[slot] <= SOURCE_YARD;
        owed_intake_q[slot] <= '0;
      end
    end else begin
      if (alloc) begin
        allocated_q[alloc_slot] <= 1'b1;
        near_sent_q[alloc_slot] <= 1'b0;
        yard_owed_q[alloc_slot] <= 1'b0;
        hub_owed_q[alloc_slot]  <= 1'b0;
        hit_q[alloc_slot]       <= 1'b0;
        far_due_q[alloc_slot]   <= 1'b0;
        far_owed_q[alloc_slot]  <= 1'b0;
        beat_owed_q[alloc_slot] <= 1'b0;
        ack_owed_q[alloc_slot]  <= 1'b0;
        answered_q[alloc_slot]  <= 1'b0;
        complete_q[alloc_slot]  <= 1'b0;
        has_data_q[alloc_slot]  <= 1'b0;
        delivered_q[alloc_slot] <= 1'b0;
        marked_q[alloc_slot]    <= !armed_q && (in_count_q == watch_q);
        line_q[alloc_slot]      <= alloc_line;
        writeback_q[alloc_slot] <= (alloc_req.op == REQ_WRITEBACK);
      end

      if (issue_valid && issue_far) begin
        far_due_q[issue_slot]  <= 1'b0;
        far_owed_q[issue_slot] <= 1'b1;
      end else if (issue_valid) begin
        near_sent_q[issue_slot] <= 1'b1;
        yard_owed_q[issue_slot] <= 1'b1;
        hub_owed_q[issue_slot]  <= 1'b1;
      end

      for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
        if (answer_valid[intake]) begin
          if (second_beat[intake]) begin
            beat_owed_q[answer_slot[intake]] <= 1'b0;
            complete_q[answer_slot[intake]]  <= 1'b1;
          end else if (after_pull[intake]) begin
            ack_owed_q[answer_slot[intake]] <= 1'b0;
            answered_q[answer_slot[intake]] <= 1'b1;
            complete_q[answer_slot[intake]] <= 1'b1;
          end else begin
            if (source[intake] == SOURCE_YARD) begin
              yard_owed_q[answer_slot[intake]] <= 1'b0;
            end else if (source[intake] == SOURCE_HUB) begin
              hub_owed_q[answer_slot[intake]] <= 1'b0;
            end else begin
              far_owed_q[answer_slot[intake]] <= 1'b0;
            end
            if (source[intake] != SOURCE_FAR && kind[intake] != KIND_MISS) begin
              hit_q[answer_slot[intake]] <= 1'b1;
            end
            if (kind[intake] != KIND_MISS) begin
              owed_source_q[answer_slot[intake]] <= source[intake];
              owed_intake_q[answer_slot[intake]] <= intake_mask_t'(1 << intake);
            end
            case (kind[intake])
              KIND_MISS: begin
                if (go_far[intake]) begin
                  far_due_q[answer_slot[intake]] <= 1'b1;
                end
              end
              KIND_DATA: begin
                beat_owed_q[answer_slot[intake]] <= 1'b1;
                answered_q[answer_slot[intake]]  <= 1'b1;
                has_data_q[answer_slot[intake]]  <= 1'b1;
              end
              KIND_ACK: begin
                answered_q[answer_slot[intake]] <= 1'b1;
                complete_q[answer_slot[intake]] <= 1'b1;
              end
              KIND_PULL: ack_owed_q[answer_slot[intake]] <= 1'b1;
              default:   far_due_q[answer_slot[intake]] <= 1'b1;
            endcase
          end
        end
      end

      if (pop_last) begin
        delivered_q[head] <= 1'b1;
      end
    end
  end

  // an issue or an allocation in this cycle, seen against the shadow
  logic       issue_new;
  logic       issue_line;
  slot_t      alloc_pointer;
  slot_mask_t older_same_line;

  assign issue_new = alloc && issue_valid && !issue_far && (issue_slot == alloc_slot);
  assign issue_line = issue_new ? alloc_line : line_q[issue_slot];
  assign alloc_pointer = slot_t'(in_count_q);

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      older_same_line[slot] = busy[slot] && (line_q[slot] == issue_line) &&
          (issue_new || ((slot_t'(slot) - alloc_pointer) < (issue_slot - alloc_pointer)));
    end
  end

  // progress counters
  bound_t deliver_wait_q;
  bound_t retire_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_wait_q <= '0;
      retire_wait_q  <= '0;
    end else begin
      if (pop_last) begin
        deliver_wait_q <= '0;
      end else if (pending && complete_q[head] && rsp_ready && !snoop_out_valid &&
                   deliver_wait_q != '1) begin
        deliver_wait_q <= deliver_wait_q + bound_t'(1);
      end
      if (alloc_ready) begin
        retire_wait_q <= '0;
      end else if (!busy[alloc_pointer] && retire_wait_q != '1) begin
        retire_wait_q <= retire_wait_q + bound_t'(1);
      end
    end
  end

  // slots taken in turn, never while in use
  rob_slot_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc || alloc_slot == slot_t'(in_count_q));
  rob_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc || !busy[alloc_slot]);

  // every request goes near once, and far only after two Miss answers or a Retry
  rob_issue_near_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_valid && !issue_far) || issue_new || (busy[issue_slot] && !near_sent_q[issue_slot]));
  rob_issue_far_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_valid && issue_far) || (busy[issue_slot] && far_due_q[issue_slot]));
  rob_issue_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_valid && !issue_far) || older_same_line == '0);

  // responses leave in request order, each exactly once, with the answer of their own request
  rob_rsp_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop || pending);
  rob_rsp_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || (answered_q[head] && (!rsp.last || complete_q[head])));
  rob_rsp_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop || rsp.has_data == has_data_q[head]);
  rob_rsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || (rsp.has_data ? (rsp.data[1] == second_q && rsp.last == second_q) :
                              (!second_q && rsp.last)));
  rob_rsp_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || ((rsp.grant == (watched ? MESI_E : MESI_S)) &&
               (!rsp.has_data || (rsp.data[0] == watched && rsp.poison == watched))));

  // progress
  rob_deliver_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(deliver_wait_q) <= DELIVER_BOUND);
  rob_retire_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retire_wait_q) <= RETIRE_BOUND);

  `CM_FORMAL_START_IN_RESET

endmodule
