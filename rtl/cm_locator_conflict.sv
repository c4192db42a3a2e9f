`include "cm_assert.svh"

module cm_locator_conflict
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS    = 16,
    localparam int unsigned MSHR_COUNT_W = $clog2(NUM_MSHRS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // transient state and its ends
    input logic         [   NUM_MSHRS-1:0] mshr_valid_i,
    input logic         [   NUM_MSHRS-1:0] mshr_victim_active_i,
    input logic         [MSHR_COUNT_W-1:0] mshr_free_count_i,
    input logic         [PARITY_SLOTS-1:0] parity_valid_i,
    input logic         [   NUM_MSHRS-1:0] mshr_free_event_i,
    input logic         [   NUM_MSHRS-1:0] victim_end_event_i,
    input logic         [PARITY_SLOTS-1:0] parity_end_event_i,
    input logic         [ MAINT_SLOTS-1:0] maint_valid_i,
    input logic         [ MAINT_SLOTS-1:0] maint_end_event_i,
    input cm_mig_mask_t                    migration_active_i,
    input cm_mig_mask_t                    migration_end_event_i,

    // membership of the line in the action stage
    input  cm_laddr_t                lookup_line_i,
    output logic                     has_line_o,
    output logic      [CONFLICT_W:0] free_count_o,
    output logic                     pool_waiting_o,

    // a new operation joins the queue of its line
    input logic         enqueue_i,
    input cm_loc_op_t   enqueue_op_i,
    input cm_loc_wait_t enqueue_wait_i,

    // replay of the oldest operation of a line
    output logic          replay_valid_o,
    output cm_loc_entry_t replay_index_o,
    output cm_loc_op_t    replay_op_o,
    input  logic          replay_take_i,

    // outcome of a replay
    input logic          stay_i,
    input logic          complete_i,
    input cm_loc_entry_t result_index_i,
    input cm_loc_wait_t  stay_wait_i,
    input logic          successor_waits_i,
    input cm_loc_wait_t  successor_wait_i
);

  localparam int unsigned DEPTH = CONFLICT_DEPTH;

  localparam int unsigned MSHR_INDEX_W = $clog2(NUM_MSHRS);

  typedef logic [DEPTH-1:0] mask_t;
  typedef logic [MSHR_INDEX_W-1:0] mshr_index_t;
  typedef logic [CONFLICT_W:0] count_t;
  typedef logic [MSHR_COUNT_W-1:0] mshr_count_t;

  mask_t         valid_q;
  mask_t         valid_d;
  mask_t         head_q;
  mask_t         head_d;
  mask_t         tail_q;
  mask_t         tail_d;
  mask_t         ready_q;
  mask_t         ready_d;
  mask_t         flight_q;
  mask_t         flight_d;
  cm_loc_entry_t next_q      [DEPTH];
  cm_loc_entry_t next_d      [DEPTH];
  cm_loc_wait_t  wait_q      [DEPTH];
  cm_loc_wait_t  wait_d      [DEPTH];
  cm_loc_op_t    op_q        [DEPTH];
  count_t        used_q;
  count_t        used_d;

  mask_t         match;
  mask_t         eligible;
  mask_t         grant;
  mask_t         wait_over;
  logic          free_any;
  cm_loc_entry_t free_index;
  cm_loc_entry_t tail_index;
  cm_loc_entry_t successor;
  mask_t         pool;
  mask_t         pool_idle;
  mask_t         pool_grant;
  mshr_count_t   pool_active;
  logic          pool_wake;

  // end of a wait
  function automatic logic wait_ended(input cm_loc_wait_t wait_tag);
    logic result;
    case (wait_tag.kind)
      WAIT_MSHR_LINE: begin
        result = !mshr_valid_i[mshr_index_t'(wait_tag.index)] || mshr_free_event_i[mshr_index_t'(wait_tag.index)];
      end
      WAIT_MSHR_VICTIM: begin
        result = !mshr_victim_active_i[mshr_index_t'(wait_tag.index)] || victim_end_event_i[mshr_index_t'(wait_tag.index)];
      end
      WAIT_PARITY: begin
        result = !parity_valid_i[cm_loc_slot_t'(wait_tag.index)] ||
                 parity_end_event_i[cm_loc_slot_t'(wait_tag.index)];
      end
      WAIT_MAINT: begin
        result = !maint_valid_i[cm_loc_maint_slot_t'(wait_tag.index)] ||
                 maint_end_event_i[cm_loc_maint_slot_t'(wait_tag.index)];
      end
      WAIT_MIGRATION: begin
        result = !migration_active_i[cm_mig_slot_t'(wait_tag.index)] ||
                 migration_end_event_i[cm_mig_slot_t'(wait_tag.index)];
      end
      // woken one at a time below
      WAIT_MSHR_FREE: begin
        result = 1'b0;
      end
      default: begin
        result = 1'b1;
      end
    endcase
    return result;
  endfunction

  // membership and tail of the line
  always_comb begin
    tail_index = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      match[entry] = valid_q[entry] && (op_q[entry].addr == lookup_line_i);
      if (match[entry] && tail_q[entry]) begin
        tail_index = cm_loc_entry_t'(entry);
      end
    end
  end

  assign has_line_o = |match;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int unsigned entry = DEPTH; entry > 0; entry--) begin
      if (!valid_q[entry-1]) begin
        free_any   = 1'b1;
        free_index = cm_loc_entry_t'(entry - 1);
      end
    end
  end

  assign free_count_o = count_t'(DEPTH) - used_q;

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      wait_over[entry] = wait_ended(wait_q[entry]);
      pool[entry] = valid_q[entry] && head_q[entry] && wait_q[entry].kind == WAIT_MSHR_FREE;
    end
  end

  assign pool_waiting_o = pool != '0;

  // Misses that wait for a register are woken one per cycle, and only while more registers are
  // free than woken misses are on their way to them. Waking them all at each release would fill
  // the lookup with replays that find no register.
  assign pool_idle = pool & ~ready_q & ~flight_q;
  assign pool_active = mshr_count_t'($countones(pool & (ready_q | flight_q)));
  assign pool_wake = (pool_idle != '0) && (mshr_free_count_i > pool_active);

  cm_rr_arbiter #(
      .N(DEPTH)
  ) u_pool_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pool_idle),
      .grant_o  (pool_grant),
      .advance_i(pool_wake)
  );

  // replay selection
  assign eligible = valid_q & head_q & ready_q & ~flight_q;

  cm_rr_arbiter #(
      .N(DEPTH)
  ) u_replay_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(eligible),
      .grant_o  (grant),
      .advance_i(replay_take_i)
  );

  always_comb begin
    replay_index_o = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (grant[entry]) begin
        replay_index_o = cm_loc_entry_t'(entry);
      end
    end
  end

  assign replay_valid_o = |eligible;
  assign replay_op_o = op_q[replay_index_o];
  assign successor = next_q[result_index_i];

  // list updates
  always_comb begin
    valid_d  = valid_q;
    head_d   = head_q;
    tail_d   = tail_q;
    ready_d  = ready_q | (valid_q & head_q & wait_over) | (pool_wake ? pool_grant : '0);
    flight_d = flight_q;
    next_d   = next_q;
    wait_d   = wait_q;
    used_d   = used_q;

    if (replay_take_i) begin
      flight_d[replay_index_o] = 1'b1;
    end

    if (stay_i) begin
      flight_d[result_index_i] = 1'b0;
      wait_d[result_index_i]   = stay_wait_i;
      ready_d[result_index_i]  = wait_ended(stay_wait_i);
    end

    // successor becomes head
    if (complete_i) begin
      valid_d[result_index_i] = 1'b0;
      head_d[result_index_i] = 1'b0;
      flight_d[result_index_i] = 1'b0;
      used_d = used_d - count_t'(1);
      if (!tail_q[result_index_i]) begin
        head_d[successor]  = 1'b1;
        wait_d[successor]  = successor_waits_i ? successor_wait_i : '{kind: WAIT_NONE, index: '0};
        // the miss register it waits on is allocated in this same cycle
        ready_d[successor] = !successor_waits_i;
      end
    end

    if (enqueue_i) begin
      valid_d[free_index] = 1'b1;
      tail_d[free_index] = 1'b1;
      flight_d[free_index] = 1'b0;
      wait_d[free_index] = enqueue_wait_i;
      used_d = used_d + count_t'(1);
      if (has_line_o) begin
        next_d[tail_index]  = free_index;
        tail_d[tail_index]  = 1'b0;
        head_d[free_index]  = 1'b0;
        ready_d[free_index] = 1'b0;
      end else begin
        head_d[free_index]  = 1'b1;
        ready_d[free_index] = wait_ended(enqueue_wait_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      ready_q  <= '0;
      flight_q <= '0;
      used_q   <= '0;
    end else begin
      valid_q  <= valid_d;
      head_q   <= head_d;
      tail_q   <= tail_d;
      ready_q  <= ready_d;
      flight_q <= flight_d;
      used_q   <= used_d;
    end
  end

  always_ff @(posedge clk_i) begin
    next_q <= next_d;
    wait_q <= wait_d;
    if (enqueue_i) begin
      op_q[free_index] <= enqueue_op_i;
    end
  end

  `CM_ASSERT_KNOWN(conflict_control_known, {enqueue_i, replay_take_i, stay_i, complete_i})
  `CM_ASSERT_NEVER(conflict_overflow, enqueue_i && !free_any)
  `CM_ASSERT_NEVER(conflict_one_action, enqueue_i && (stay_i || complete_i))
  `CM_ASSERT_NEVER(conflict_stay_and_complete, stay_i && complete_i)
  `CM_ASSERT(conflict_take_eligible, replay_take_i |-> replay_valid_o)
  `CM_ASSERT(conflict_result_in_flight,
             (stay_i || complete_i) |-> (valid_q[result_index_i] && flight_q[result_index_i]))
  `CM_ASSERT(conflict_count_matches, 32'(used_q) == $countones(valid_q))
  `CM_ASSERT(conflict_pool_wake_one, $onehot0(pool_wake ? pool_grant : '0))
  `CM_ASSERT(conflict_pool_wake_idle, pool_wake |-> ((pool_grant & pool_idle) != '0))
  `CM_ASSERT(conflict_pool_woken_bound, 32'(pool_active) <= NUM_MSHRS)

  // one list per line
  function automatic logic two_ends(input mask_t ends);
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      for (int unsigned other = entry + 1; other < DEPTH; other++) begin
        if (valid_q[entry] && valid_q[other] && ends[entry] && ends[other] &&
            op_q[entry].addr == op_q[other].addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

`ifdef CM_ASSERTIONS_ON
  // A miss register is free for at least one cycle before it is taken again, and so is its victim
  // choice. The note of a wait on either is therefore taken from the register's state alone, so
  // that an end event raised while the register stays busy does not count as its end.
  function automatic logic wait_state_ended(input cm_loc_wait_t wait_tag);
    logic result;
    case (wait_tag.kind)
      WAIT_MSHR_LINE: begin
        result = !mshr_valid_i[mshr_index_t'(wait_tag.index)];
      end
      WAIT_MSHR_VICTIM: begin
        result = !mshr_victim_active_i[mshr_index_t'(wait_tag.index)];
      end
      default: begin
        result = wait_ended(wait_tag);
      end
    endcase
    return result;
  endfunction

  // wait ended since it was stored, by its end condition and by the state of what it waits on
  mask_t wait_stored;
  mask_t wait_over_seen_q;
  mask_t wait_over_seen_d;
  mask_t wait_seen_end_q;
  mask_t wait_seen_end_d;

  always_comb begin
    wait_stored = '0;
    if (stay_i) begin
      wait_stored[result_index_i] = 1'b1;
    end
    if (complete_i && !tail_q[result_index_i]) begin
      wait_stored[successor] = 1'b1;
    end
    if (enqueue_i) begin
      wait_stored[free_index] = 1'b1;
    end
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      wait_over_seen_d[entry] = wait_stored[entry] ? wait_ended(wait_d[entry]) :
          (wait_over_seen_q[entry] || (valid_q[entry] && wait_over[entry]));
      wait_seen_end_d[entry] = wait_stored[entry] ? wait_state_ended(wait_d[entry]) :
          (wait_seen_end_q[entry] || (valid_q[entry] && wait_state_ended(wait_q[entry])));
    end
    // the successor's register is allocated in this cycle and is not yet valid
    if (complete_i && !tail_q[result_index_i]) begin
      wait_over_seen_d[successor] = !successor_waits_i;
      wait_seen_end_d[successor]  = !successor_waits_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_over_seen_q <= '0;
      wait_seen_end_q  <= '0;
    end else begin
      wait_over_seen_q <= wait_over_seen_d;
      wait_seen_end_q  <= wait_seen_end_d;
    end
  end

  // No entry replays before its wait ended. A register or slot may be freed and taken again by a
  // new transient of the same bank and set before the replay, so a stay on the tag the entry
  // waited on is legal once that wait has ended. A woken entry can be taken in the cycle after
  // the end event of a miss register, before its state has shown the end, so the take is checked
  // against the event and the stay, two stages later, against the state.
  `CM_ASSERT(
      conflict_replay_after_end,
      (stay_i && stay_wait_i.kind != WAIT_MSHR_FREE && stay_wait_i == wait_q[result_index_i]) |-> wait_seen_end_q[result_index_i])
  `CM_ASSERT(
      conflict_take_after_end,
      (replay_take_i && wait_q[replay_index_o].kind != WAIT_MSHR_FREE) |-> wait_over_seen_q[replay_index_o])
  for (genvar register = 0; register < NUM_MSHRS; register++) begin : g_end_checks
    `CM_ASSERT(conflict_free_event_frees, mshr_free_event_i[register] |=> !mshr_valid_i[register])
    `CM_ASSERT(conflict_victim_end_idles,
               victim_end_event_i[register] |=> !mshr_victim_active_i[register])
  end
  `CM_COVER(conflict_stay_on_retaken_tag,
            stay_i && stay_wait_i.kind != WAIT_MSHR_FREE && stay_wait_i == wait_q[result_index_i])
`endif

  `CM_ASSERT_NEVER(conflict_one_head_per_line, two_ends(head_q))
  `CM_ASSERT_NEVER(conflict_one_tail_per_line, two_ends(tail_q))

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_list_checks
    `CM_ASSERT(conflict_flight_is_head, flight_q[entry] |-> (valid_q[entry] && head_q[entry]))
    `CM_ASSERT(conflict_link_on_line,
               (valid_q[entry] && !tail_q[entry]) |->
               (valid_q[next_q[entry]] && !head_q[next_q[entry]] &&
                op_q[next_q[entry]].addr == op_q[entry].addr))
  end

endmodule
