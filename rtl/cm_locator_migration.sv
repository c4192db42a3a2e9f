`include "cm_assert.svh"

module cm_locator_migration
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    parameter  int unsigned NUM_MSHRS    = 16,
    localparam int unsigned TARGETS      = loc_targets(NUM_CORES),
    localparam int unsigned SET_W        = set_w(BANK_KB),
    localparam int unsigned TAG_W        = tag_w(NUM_BANKSETS, BANK_KB)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,

    // engine
    input  logic          start_valid_i,
    input  cm_mig_start_t start_i,
    output logic          start_ready_o,
    output logic          answer_valid_o,
    output cm_mig_slot_t  answer_slot_o,
    output logic          answer_taken_o,
    input  logic          locked_valid_i,
    input  cm_mig_slot_t  locked_slot_i,
    input  logic          locked_source_i,
    input  logic          locked_victim_i,
    output cm_mig_mask_t  cancel_o,
    output logic          done_valid_o,
    output cm_mig_slot_t  done_slot_o,
    output logic          done_committed_o,
    output cm_mig_slot_t  read_slot_o,
    output cm_mig_line_e  read_line_o,
    output logic          read_beat_o,
    input  cm_mig_beat_t  read_i,

    // starts through the lookup pipeline
    output logic         op_valid_o,
    output cm_loc_op_t   op_o,
    input  logic         op_take_i,
    input  logic         decide_valid_i,
    input  cm_mig_slot_t decide_slot_i,
    input  logic         decide_taken_i,
    input  cm_laddr_t    decide_line_i,
    input  cm_bank_t     decide_bank_i,
    input  cm_way_t      decide_way_i,
    output logic         decide_held_o,

    // migrating lines seen by the lookup, and cancellation by an access
    output cm_mig_mask_t migrating_o,
    output cm_mig_mask_t moving_active_o,
    output cm_laddr_t    moving_line_o       [MIGRATION_SLOTS],
    output cm_mig_mask_t victim_active_o,
    output cm_laddr_t    victim_line_o       [MIGRATION_SLOTS],
    output cm_mig_mask_t end_event_o,
    input  logic         access_cancel_i,
    input  cm_mig_slot_t access_cancel_slot_i,
    input  logic         parity_busy_i,

    // other transient lines
    input  logic      [   NUM_MSHRS-1:0] mshr_valid_i,
    input  cm_laddr_t                    mshr_line_i          [   NUM_MSHRS],
    input  logic      [   NUM_MSHRS-1:0] mshr_victim_active_i,
    input  cm_laddr_t                    mshr_victim_i        [   NUM_MSHRS],
    input  cm_bank_t                     mshr_bank_i          [   NUM_MSHRS],
    input  logic      [   NUM_MSHRS-1:0] mshr_choice_pending_i,
    output logic      [   NUM_MSHRS-1:0] mshr_blocked_o,
    input  logic      [PARITY_SLOTS-1:0] parity_valid_i,
    input  cm_laddr_t                    parity_line_i        [PARITY_SLOTS],

    // answers from banks
    input  logic      victim_i,
    input  cm_bank_t  answer_bank_i,
    input  cm_laddr_t answer_addr_i,
    input  cm_way_t   answer_way_i,
    input  logic      answer_valid_line_i,
    input  cm_mshr_t  answer_mshr_i,
    output logic      victim_own_o,
    input  logic      cmd_done_i,
    output logic      cmd_done_own_o,

    // table rewrite at the commit
    input  logic                 table_busy_i,
    output logic                 commit_o,
    output logic     [SET_W-1:0] commit_set_o,
    output cm_bank_t             commit_moving_bank_o,
    output cm_way_t              commit_moving_way_o,
    output logic     [TAG_W-1:0] commit_moving_tag_o,
    output cm_bank_t             commit_victim_bank_o,
    output cm_way_t              commit_victim_way_o,
    output logic                 commit_victim_valid_o,
    output logic     [TAG_W-1:0] commit_victim_tag_o,

    // command port
    input  logic           [TARGETS-1:0] cmd_available_i,
    output logic                         cmd_valid_o,
    output cm_flit_t                     cmd_flit_o,
    output cm_loc_target_t               cmd_target_o,
    output logic                         cmd_credit_o,
    input  logic                         cmd_ready_i
);

  localparam int unsigned TARGET_INDEX_W = $clog2(TARGETS);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TARGET_INDEX_W-1:0] target_index_t;

  typedef enum logic [2:0] {
    PHASE_IDLE = 3'd0,
    PHASE_TAKEN = 3'd1,
    PHASE_LOCKING = 3'd2,
    PHASE_ENDING = 3'd3
  } phase_e;

  typedef enum logic [1:0] {
    SEQUENCE_LOCK   = 2'd0,
    SEQUENCE_COMMIT = 2'd1,
    SEQUENCE_UNLOCK = 2'd2
  } sequence_e;

  typedef logic [1:0] step_t;

  phase_e       phase_q                [MIGRATION_SLOTS];
  phase_e       phase_d                [MIGRATION_SLOTS];
  cm_mig_mask_t cancelled_q;
  cm_mig_mask_t cancelled_d;
  cm_mig_mask_t choice_q;
  cm_mig_mask_t choice_d;
  cm_mig_mask_t reported_q;
  cm_mig_mask_t reported_d;
  cm_mig_mask_t locked_q;
  cm_mig_mask_t locked_d;
  cm_mig_mask_t source_locked_q;
  cm_mig_mask_t source_locked_d;
  cm_mig_mask_t destination_locked_q;
  cm_mig_mask_t destination_locked_d;
  cm_mig_mask_t moving_active_q;
  cm_mig_mask_t moving_active_d;
  cm_mig_mask_t victim_active_q;
  cm_mig_mask_t victim_active_d;
  cm_mig_mask_t victim_valid_q;
  cm_mig_mask_t committed_q;
  cm_mig_mask_t committed_d;
  cm_mig_mask_t source_wait_q;
  cm_mig_mask_t source_wait_d;
  cm_mig_mask_t destination_wait_q;
  cm_mig_mask_t destination_wait_d;
  cm_laddr_t    moving_q               [MIGRATION_SLOTS];
  cm_laddr_t    victim_q               [MIGRATION_SLOTS];
  cm_bank_t     source_q               [MIGRATION_SLOTS];
  cm_way_t      source_way_q           [MIGRATION_SLOTS];
  cm_bank_t     destination_q          [MIGRATION_SLOTS];
  cm_way_t      destination_way_q      [MIGRATION_SLOTS];

  logic          start_take;
  logic          head_free;
  logic          head_valid_q;
  cm_mig_start_t head_q;
  logic          spare_valid_q;
  cm_mig_start_t spare_q;

  cm_mig_mask_t victim_match;
  cm_mig_slot_t victim_slot;
  cm_mig_mask_t victim_cancel;
  cm_mig_mask_t done_source_match;
  cm_mig_mask_t done_destination_match;
  cm_mig_mask_t lock_ready;
  cm_mig_mask_t end_ready;
  cm_mig_mask_t commit_wait;
  cm_mig_mask_t quiet_end;
  logic         victim_transient;
  logic         pick_any;
  cm_mig_slot_t pick_slot;
  sequence_e    pick_kind;
  logic         sequence_q;
  cm_mig_slot_t sequence_slot_q;
  sequence_e    sequence_kind_q;
  step_t        sequence_step_q;
  logic         sequence_start;
  logic         busy;
  cm_mig_slot_t slot;
  sequence_e    kind;
  step_t        step;
  logic         last_step;
  logic         to_source;
  cm_mig_mask_t done_ready;
  cm_mig_mask_t done_event;
  logic         done_any;
  cm_mig_slot_t done_slot;
  logic         done_valid_q;
  cm_mig_slot_t done_slot_q;
  logic         done_committed_q;
  logic         commit_go;
  cm_mig_slot_t commit_next;
  logic         running_last;
  step_t        running_step;
  cm_mig_slot_t read_slot;
  cm_mig_line_e read_line;
  logic         read_beat;
  cm_mig_slot_t read_slot_q;
  cm_mig_line_e read_line_q;
  logic         read_beat_q;
  logic         holding_q;
  cm_mig_beat_t hold_q;
  cm_mig_beat_t word;

  function automatic set_t line_set(input cm_laddr_t line);
    return set_t'(addr_set(line, NUM_BANKSETS, BANK_KB));
  endfunction

  function automatic cm_loc_target_t bank_target(input cm_bank_t bank, input cm_laddr_t line);
    return loc_target(bank, line, NUM_CORES, NUM_BANKSETS, BANK_KB);
  endfunction

  // A start waits in a two-entry buffer before the lookup takes it. The ready to the engine then
  // comes from a flop and not from the lookup's grant, which settles too late for the sideband.
  assign start_ready_o = !spare_valid_q;
  assign start_take = start_valid_i && !spare_valid_q;
  assign head_free = !head_valid_q || op_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= spare_valid_q || start_take;
      end
      spare_valid_q <= !head_free && (spare_valid_q || start_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free && spare_valid_q) begin
      head_q <= spare_q;
    end else if (head_free && start_take) begin
      head_q <= start_i;
    end
    if (!head_free && start_take) begin
      spare_q <= start_i;
    end
  end

  // starts enter the lookup as operations of their own
  always_comb begin
    op_o = '0;
    op_o.kind = LOC_OP_MIGRATE;
    op_o.addr = head_q.line;
    op_o.bank = head_q.source;
    op_o.way = head_q.way;
    op_o.txn = cm_txn_t'(head_q.slot);
  end

  assign op_valid_o = head_valid_q;

  assign answer_valid_o = decide_valid_i;
  assign answer_slot_o = decide_slot_i;
  assign answer_taken_o = decide_taken_i;

  // answers of a LockVictim, found by the one victim choice pending in each bank and set
  always_comb begin
    victim_slot = '0;
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      victim_match[index] = victim_i && choice_q[index] && destination_q[index] == answer_bank_i &&
          line_set(moving_q[index]) == line_set(answer_addr_i);
      if (victim_match[index]) begin
        victim_slot = cm_mig_slot_t'(index);
      end
    end
  end

  assign victim_own_o = |victim_match;

  // a victim that is itself transient ends the migration
  always_comb begin
    victim_transient = 1'b0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if ((mshr_valid_i[entry] && mshr_line_i[entry] == answer_addr_i) ||
          (mshr_victim_active_i[entry] && mshr_victim_i[entry] == answer_addr_i)) begin
        victim_transient = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < PARITY_SLOTS; entry++) begin
      if (parity_valid_i[entry] && parity_line_i[entry] == answer_addr_i) begin
        victim_transient = 1'b1;
      end
    end
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      if ((moving_active_q[index] && moving_q[index] == answer_addr_i) ||
          (victim_active_q[index] && victim_q[index] == answer_addr_i)) begin
        victim_transient = 1'b1;
      end
    end
    victim_transient = victim_transient && answer_valid_line_i;
  end

  // a victim report that names a migrating line cancels that migration
  always_comb begin
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      victim_cancel[index] = victim_i && answer_valid_line_i &&
          ((moving_active_q[index] && moving_q[index] == answer_addr_i) ||
           (victim_active_q[index] && victim_q[index] == answer_addr_i));
    end
  end

  // answers to Install, Release and Unlock
  always_comb begin
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      done_source_match[index] = cmd_done_i && source_wait_q[index] &&
          source_q[index] == answer_bank_i && source_way_q[index] == answer_way_i &&
          line_set(moving_q[index]) == line_set(answer_addr_i);
      done_destination_match[index] = cmd_done_i && destination_wait_q[index] &&
          destination_q[index] == answer_bank_i && destination_way_q[index] == answer_way_i &&
          line_set(moving_q[index]) == line_set(answer_addr_i);
    end
  end

  assign cmd_done_own_o = |{done_source_match, done_destination_match};

  // A start on a way that still waits for the answer of an ending slot is refused. Its Lock is
  // answered to the engine, outside the locator's answer order, so the new slot could send its own
  // Unlock before that answer arrives, and both slots would then claim it.
  always_comb begin
    decide_held_o = 1'b0;
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      if (line_set(moving_q[index]) == line_set(decide_line_i) &&
          ((source_wait_q[index] && source_q[index] == decide_bank_i &&
            source_way_q[index] == decide_way_i) ||
           (destination_wait_q[index] && destination_q[index] == decide_bank_i &&
            destination_way_q[index] == decide_way_i))) begin
        decide_held_o = 1'b1;
      end
    end
  end

  // one victim choice per bank and set, for misses and locks alike
  function automatic logic choice_pending(input cm_bank_t bank, input cm_laddr_t line,
                                          input cm_mig_slot_t self);
    logic pending;
    pending = 1'b0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (mshr_choice_pending_i[entry] && mshr_bank_i[entry] == bank && line_set(
              mshr_line_i[entry]
          ) == line_set(
              line
          )) begin
        pending = 1'b1;
      end
    end
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      if (choice_q[index] && cm_mig_slot_t'(index) != self && destination_q[index] == bank &&
          line_set(
              moving_q[index]
          ) == line_set(
              line
          )) begin
        pending = 1'b1;
      end
    end
    return pending;
  endfunction

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      mshr_blocked_o[entry] = 1'b0;
      for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
        if (choice_q[index] && destination_q[index] == mshr_bank_i[entry] && line_set(
                moving_q[index]
            ) == line_set(
                mshr_line_i[entry]
            )) begin
          mshr_blocked_o[entry] = 1'b1;
        end
      end
    end
  end

  // work ready per slot
  always_comb begin
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      lock_ready[index] = phase_q[index] == PHASE_TAKEN && !cancelled_q[index] &&
          !choice_pending(source_q[index], moving_q[index], cm_mig_slot_t'(index)) &&
          !choice_pending(destination_q[index], moving_q[index], cm_mig_slot_t'(index)) &&
          cmd_available_i[target_index_t'(bank_target(source_q[index], moving_q[index]))] &&
          cmd_available_i[target_index_t'(bank_target(destination_q[index], moving_q[index]))];
      // A parity report in the lookup may still cancel the slot, so no commit starts under it.
      end_ready[index] = phase_q[index] == PHASE_LOCKING && locked_q[index] &&
          reported_q[index] && !table_busy_i &&
          (source_locked_q[index] || destination_locked_q[index]) &&
          !(parity_busy_i && !cancelled_q[index] && source_locked_q[index]) &&
          cmd_available_i[target_index_t'(bank_target(source_q[index], moving_q[index]))] &&
          cmd_available_i[target_index_t'(bank_target(destination_q[index], moving_q[index]))];
      quiet_end[index] = (phase_q[index] == PHASE_TAKEN && cancelled_q[index]) ||
          (phase_q[index] == PHASE_LOCKING && locked_q[index] && reported_q[index] &&
           !source_locked_q[index] && !destination_locked_q[index]);
      // an ending slot that will commit, before credits and the table are free
      commit_wait[index] = phase_q[index] == PHASE_LOCKING && locked_q[index] &&
          reported_q[index] && source_locked_q[index] && !cancelled_q[index];
    end
  end

  // A commit starts only when the engine's read register already holds beat 0 of the moving
  // line, and it then goes ahead of the other slots. This keeps the read address free of the
  // pick among slots.
  assign commit_go = !sequence_q && read_line_q == LINE_MOVING && !read_beat_q &&
      commit_wait[read_slot_q] && end_ready[read_slot_q];

  // command sequencer, one slot at a time
  always_comb begin
    pick_any  = commit_go;
    pick_slot = read_slot_q;
    pick_kind = SEQUENCE_COMMIT;
    if (!commit_go) begin
      pick_slot = '0;
      pick_kind = SEQUENCE_LOCK;
      for (int unsigned index = MIGRATION_SLOTS; index > 0; index--) begin
        if (lock_ready[index-1] || (end_ready[index-1] && !commit_wait[index-1])) begin
          pick_any  = 1'b1;
          pick_slot = cm_mig_slot_t'(index - 1);
          pick_kind = end_ready[index-1] ? SEQUENCE_UNLOCK : SEQUENCE_LOCK;
        end
      end
    end
  end

  assign sequence_start = !sequence_q && pick_any;
  assign busy = sequence_q || pick_any;
  assign slot = sequence_q ? sequence_slot_q : pick_slot;
  assign kind = sequence_q ? sequence_kind_q : pick_kind;
  assign step = sequence_q ? sequence_step_q : '0;

  // steps: Lock, LockVictim; Install to Z in two beats, then Install or Release to X; Unlocks
  always_comb begin
    to_source = 1'b0;
    last_step = 1'b0;
    case (kind)
      SEQUENCE_LOCK: begin
        to_source = step == 2'd0;
        last_step = step == 2'd1;
      end
      SEQUENCE_COMMIT: begin
        to_source = step >= 2'd2;
        last_step = (step == 2'd3) || (step == 2'd2 && !victim_valid_q[slot]);
      end
      default: begin
        // each way is unlocked only when it answered with lock data
        to_source = step == 2'd1 || !destination_locked_q[slot];
        last_step = to_source || !source_locked_q[slot];
      end
    endcase
  end

  // next commit to prefetch, the one already in the read register while it waits
  always_comb begin
    commit_next = '0;
    for (int unsigned index = MIGRATION_SLOTS; index > 0; index--) begin
      if (commit_wait[index-1]) begin
        commit_next = cm_mig_slot_t'(index - 1);
      end
    end
    if (commit_wait[read_slot_q]) begin
      commit_next = read_slot_q;
    end
  end

  // The engine registers the word, so the address names the beat that the next flit needs if
  // this one is taken. It comes from the registered sequence and the commit start, and the
  // command ready stays out of it.
  assign running_step = sequence_step_q + 1'b1;
  assign running_last = sequence_step_q == 2'd3 ||
      (sequence_step_q == 2'd2 && !victim_valid_q[sequence_slot_q]);

  always_comb begin
    read_slot = commit_next;
    read_line = LINE_MOVING;
    read_beat = commit_go;
    if (sequence_q && sequence_kind_q == SEQUENCE_COMMIT && !running_last) begin
      read_slot = sequence_slot_q;
      read_line = running_step[1] ? LINE_VICTIM : LINE_MOVING;
      read_beat = running_step[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_line_q <= LINE_MOVING;
      read_beat_q <= 1'b0;
    end else begin
      read_slot_q <= read_slot;
      read_line_q <= read_line;
      read_beat_q <= read_beat;
    end
  end

  assign read_slot_o = read_slot;
  assign read_line_o = read_line;
  assign read_beat_o = read_beat;

  // a flit that waits keeps its word, because the engine has moved on to the next beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= 1'b0;
    end else begin
      holding_q <= cmd_valid_o && !cmd_ready_i;
    end
  end

  assign word = holding_q ? hold_q : read_i;

  always_ff @(posedge clk_i) begin
    hold_q <= word;
  end

  always_comb begin
    cm_hdr_t hdr;
    hdr = '0;
    hdr.cls = CLASS_REQ;
    hdr.src = ep_locator(bankset_i);
    hdr.mshr = cm_mshr_t'(slot);
    hdr.bank = to_source ? source_q[slot] : destination_q[slot];
    hdr.dst = ep_bank(hdr.bank, bankset_i, NUM_CORES);
    hdr.last = 1'b1;
    hdr.addr = moving_q[slot];
    hdr.way = to_source ? source_way_q[slot] : destination_way_q[slot];
    cmd_flit_o = '0;
    case (kind)
      SEQUENCE_LOCK: begin
        hdr.op  = to_source ? OP_LOCK : OP_LOCK_VICTIM;
        hdr.way = to_source ? source_way_q[slot] : '0;
      end
      SEQUENCE_COMMIT: begin
        if (to_source && !victim_valid_q[slot]) begin
          hdr.op = OP_RELEASE;
        end else begin
          hdr.op = OP_INSTALL;
          hdr.addr = word.lock.addr;
          hdr.state = word.lock.state;
          hdr.sharers = word.lock.sharers;
          hdr.dirty = word.lock.dirty;
          hdr.valid_line = 1'b1;
          hdr.beat = step[0];
          hdr.last = step[0];
          hdr.poison = word.poison;
          cmd_flit_o.data = word.data;
        end
      end
      default: begin
        hdr.op   = OP_UNLOCK;
        hdr.addr = to_source ? moving_q[slot] : victim_q[slot];
      end
    endcase
    cmd_flit_o.hdr = hdr;
  end

  assign cmd_valid_o  = busy;
  assign cmd_target_o = bank_target(cmd_flit_o.hdr.bank, moving_q[slot]);
  assign cmd_credit_o = !cmd_flit_o.hdr.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= 1'b0;
      sequence_slot_q <= '0;
      sequence_kind_q <= SEQUENCE_LOCK;
      sequence_step_q <= '0;
    end else begin
      if (cmd_ready_i && last_step) begin
        sequence_q <= 1'b0;
      end else if (busy) begin
        sequence_q <= 1'b1;
      end
      if (sequence_start) begin
        sequence_slot_q <= pick_slot;
        sequence_kind_q <= pick_kind;
      end
      if (busy) begin
        sequence_step_q <= cmd_ready_i ? step + 1'b1 : step;
      end
    end
  end

  // the table takes both lines in the cycle the commit starts
  assign commit_o = sequence_start && pick_kind == SEQUENCE_COMMIT;
  assign commit_set_o = line_set(moving_q[pick_slot]);
  assign commit_moving_bank_o = destination_q[pick_slot];
  assign commit_moving_way_o = destination_way_q[pick_slot];
  assign commit_moving_tag_o = TAG_W'(addr_tag(moving_q[pick_slot], NUM_BANKSETS, BANK_KB));
  assign commit_victim_bank_o = source_q[pick_slot];
  assign commit_victim_way_o = source_way_q[pick_slot];
  assign commit_victim_valid_o = victim_valid_q[pick_slot];
  assign commit_victim_tag_o = TAG_W'(addr_tag(victim_q[pick_slot], NUM_BANKSETS, BANK_KB));

  // A slot ends when every Install, Release or Unlock is answered. The done port names one slot
  // a cycle, so slots that are ready together end one after the other, lowest first.
  always_comb begin
    done_slot = '0;
    done_any  = 1'b0;
    for (int unsigned index = MIGRATION_SLOTS; index > 0; index--) begin
      done_ready[index-1] = (phase_q[index-1] == PHASE_ENDING &&
                             !(sequence_q && sequence_slot_q == cm_mig_slot_t'(index - 1)) &&
                             !source_wait_q[index-1] && !destination_wait_q[index-1]) ||
          quiet_end[index-1];
      if (done_ready[index-1]) begin
        done_any  = 1'b1;
        done_slot = cm_mig_slot_t'(index - 1);
      end
    end
    done_event = '0;
    done_event[done_slot] = done_any;
  end

  // slot state
  always_comb begin
    phase_d = phase_q;
    cancelled_d = cancelled_q | victim_cancel;
    choice_d = choice_q;
    reported_d = reported_q;
    locked_d = locked_q;
    source_locked_d = source_locked_q;
    destination_locked_d = destination_locked_q;
    moving_active_d = moving_active_q;
    victim_active_d = victim_active_q;
    committed_d = committed_q;
    source_wait_d = source_wait_q & ~done_source_match;
    destination_wait_d = destination_wait_q & ~done_destination_match;
    end_event_o = '0;

    if (access_cancel_i) begin
      cancelled_d[access_cancel_slot_i] = 1'b1;
    end

    if (decide_valid_i && decide_taken_i) begin
      phase_d[decide_slot_i] = PHASE_TAKEN;
      cancelled_d[decide_slot_i] = 1'b0;
      choice_d[decide_slot_i] = 1'b0;
      reported_d[decide_slot_i] = 1'b0;
      locked_d[decide_slot_i] = 1'b0;
      source_locked_d[decide_slot_i] = 1'b0;
      destination_locked_d[decide_slot_i] = 1'b0;
      moving_active_d[decide_slot_i] = 1'b1;
      victim_active_d[decide_slot_i] = 1'b0;
      committed_d[decide_slot_i] = 1'b0;
    end

    if (victim_own_o) begin
      choice_d[victim_slot] = 1'b0;
      reported_d[victim_slot] = 1'b1;
      victim_active_d[victim_slot] = answer_valid_line_i;
      if (victim_transient) begin
        cancelled_d[victim_slot] = 1'b1;
      end
    end

    // A Nack from either bank cancels the migration, and a Nack from Z ends its victim choice
    // without a victim report.
    if (locked_valid_i) begin
      locked_d[locked_slot_i] = 1'b1;
      source_locked_d[locked_slot_i] = locked_source_i;
      destination_locked_d[locked_slot_i] = locked_victim_i;
      if (!locked_source_i || !locked_victim_i) begin
        cancelled_d[locked_slot_i] = 1'b1;
      end
      if (!locked_victim_i) begin
        choice_d[locked_slot_i]   = 1'b0;
        reported_d[locked_slot_i] = 1'b1;
      end
    end

    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      if (done_event[index]) begin
        phase_d[index] = PHASE_IDLE;
      end
      if (quiet_end[index] && done_event[index]) begin
        moving_active_d[index] = 1'b0;
        victim_active_d[index] = 1'b0;
        end_event_o[index] = 1'b1;
      end
    end

    if (sequence_start) begin
      case (pick_kind)
        SEQUENCE_LOCK: begin
          phase_d[pick_slot]  = PHASE_LOCKING;
          choice_d[pick_slot] = 1'b1;
        end
        default: begin
          phase_d[pick_slot] = PHASE_ENDING;
          moving_active_d[pick_slot] = 1'b0;
          victim_active_d[pick_slot] = 1'b0;
          committed_d[pick_slot] = pick_kind == SEQUENCE_COMMIT;
          destination_wait_d[pick_slot] = pick_kind == SEQUENCE_COMMIT ||
              destination_locked_q[pick_slot];
          source_wait_d[pick_slot] = pick_kind == SEQUENCE_COMMIT || source_locked_q[pick_slot];
          end_event_o[pick_slot] = 1'b1;
        end
      endcase
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
        phase_q[index] <= PHASE_IDLE;
      end
      cancelled_q <= '0;
      choice_q <= '0;
      reported_q <= '0;
      locked_q <= '0;
      source_locked_q <= '0;
      destination_locked_q <= '0;
      moving_active_q <= '0;
      victim_active_q <= '0;
      committed_q <= '0;
      source_wait_q <= '0;
      destination_wait_q <= '0;
      done_valid_q <= 1'b0;
      done_slot_q <= '0;
      done_committed_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      cancelled_q <= cancelled_d;
      choice_q <= choice_d;
      reported_q <= reported_d;
      locked_q <= locked_d;
      source_locked_q <= source_locked_d;
      destination_locked_q <= destination_locked_d;
      moving_active_q <= moving_active_d;
      victim_active_q <= victim_active_d;
      committed_q <= committed_d;
      source_wait_q <= source_wait_d;
      destination_wait_q <= destination_wait_d;
      done_valid_q <= done_any;
      done_slot_q <= done_slot;
      done_committed_q <= committed_q[done_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_valid_i && decide_taken_i) begin
      moving_q[decide_slot_i] <= decide_line_i;
      source_q[decide_slot_i] <= decide_bank_i;
      source_way_q[decide_slot_i] <= decide_way_i;
    end
    if (op_take_i) begin
      destination_q[head_q.slot] <= head_q.destination;
    end
    if (victim_own_o) begin
      victim_q[victim_slot] <= answer_addr_i;
      destination_way_q[victim_slot] <= answer_way_i;
      victim_valid_q[victim_slot] <= answer_valid_line_i;
    end
  end

  // Newly cancelled slots that have not begun to end. A cancellation that meets the start of its
  // slot's commit comes too late, so it is not reported.
  always_comb begin
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      cancel_o[index] = cancelled_d[index] && !cancelled_q[index] &&
          (phase_q[index] == PHASE_TAKEN || phase_q[index] == PHASE_LOCKING) &&
          !(decide_valid_i && decide_taken_i && decide_slot_i == cm_mig_slot_t'(index)) &&
          !(commit_o && pick_slot == cm_mig_slot_t'(index));
    end
  end
  assign done_valid_o = done_valid_q;
  assign done_slot_o = done_slot_q;
  assign done_committed_o = done_committed_q;

  assign migrating_o = moving_active_q | victim_active_q;
  assign moving_active_o = moving_active_q;
  assign victim_active_o = victim_active_q;
  assign moving_line_o = moving_q;
  assign victim_line_o = victim_q;

  logic unused_migration;
  assign unused_migration = ^{answer_mshr_i};

  `CM_ASSERT_KNOWN(migration_control_known, {start_valid_i, locked_valid_i, victim_i, cmd_done_i,
                                             decide_valid_i, access_cancel_i, cmd_valid_o})
  `CM_ASSERT(migration_decide_free,
             (decide_valid_i && decide_taken_i) |-> (phase_q[decide_slot_i] == PHASE_IDLE))
  `CM_ASSERT(migration_locked_after_lock,
             locked_valid_i |-> (phase_q[locked_slot_i] == PHASE_LOCKING))
  `CM_ASSERT(migration_victim_slot_echo,
             victim_own_o |-> (cm_mig_slot_t'(answer_mshr_i) == victim_slot))
  `CM_ASSERT(migration_done_slot_echo,
             cmd_done_own_o |-> (answer_mshr_i < cm_mshr_t'(MIGRATION_SLOTS)))
  `CM_ASSERT_ONEHOT0(migration_one_victim_match, victim_match)
  `CM_ASSERT_ONEHOT0(migration_one_done_match, done_source_match | done_destination_match)
  `CM_ASSERT_ONEHOT0(migration_one_done_event, done_event)
  `CM_ASSERT(migration_decide_not_held, (decide_valid_i && decide_taken_i) |-> !decide_held_o)
  `CM_ASSERT(migration_source_differs,
             (decide_valid_i && decide_taken_i) |-> (decide_bank_i != destination_q[decide_slot_i]))
  `CM_ASSERT_NEVER(
      migration_victim_meets_take,
      victim_i && answer_valid_line_i && decide_valid_i && decide_taken_i && decide_line_i == answer_addr_i)
  `CM_ASSERT_HANDSHAKE(migration_cmd, cmd_valid_o, cmd_ready_i, cmd_flit_o)
  `CM_ASSERT_HANDSHAKE(migration_op, op_valid_o, op_take_i, op_o)
  `CM_ASSERT(migration_take_valid, op_take_i |-> op_valid_o)
  `CM_ASSERT(migration_spare_behind_head, spare_valid_q |-> head_valid_q)
  `CM_ASSERT(migration_start_free, start_take |-> (phase_q[start_i.slot] == PHASE_IDLE))
  `CM_ASSERT_NEVER(migration_start_slot_twice,
                   (start_take && head_valid_q && start_i.slot == head_q.slot) ||
                   (spare_valid_q && spare_q.slot == head_q.slot))
  `CM_ASSERT(
      migration_read_ahead,
      (cmd_valid_o && cmd_flit_o.hdr.op == OP_INSTALL && !holding_q) |-> (read_slot_q == slot && read_line_q == (to_source ? LINE_VICTIM : LINE_MOVING) && read_beat_q == step[0]))
  `CM_COVER(migration_commit, commit_o)
  `CM_COVER(migration_commit_waits_read,
            !sequence_q && (end_ready & commit_wait) != '0 && !commit_go)
  `CM_COVER(migration_commit_move, commit_o && !commit_victim_valid_o)
  `CM_COVER(migration_unlock, sequence_start && pick_kind == SEQUENCE_UNLOCK)
  `CM_COVER(migration_access_cancel, access_cancel_i)
  `CM_COVER(migration_quiet_end, quiet_end != '0)
  `CM_COVER(migration_done_waits, done_ready != done_event)
  `CM_COVER(migration_cancel_meets_commit, commit_o && cancelled_d[pick_slot])
  `CM_COVER(migration_decide_held, decide_valid_i && decide_held_o)
  `CM_COVER(migration_start_spare, spare_valid_q)
  `CM_COVER(migration_start_behind_take, start_take && head_valid_q && op_take_i)

  for (genvar index = 0; index < MIGRATION_SLOTS; index++) begin : g_slot_checks
    `CM_ASSERT(
        migration_active_open,
        (moving_active_q[index] || victim_active_q[index]) |-> (phase_q[index] != PHASE_IDLE))
    for (genvar other = index + 1; other < MIGRATION_SLOTS; other++) begin : g_pair
      `CM_ASSERT_NEVER(
          migration_line_unique,
          moving_active_q[index] && moving_active_q[other] && moving_q[index] == moving_q[other])
    end
    // no two slots wait for an answer from one bank, set and way
    for (genvar other = index + 1; other < MIGRATION_SLOTS; other++) begin : g_wait_pair
      `CM_ASSERT_NEVER(migration_wait_unique,
                       line_set(moving_q[index]) == line_set(moving_q[other]) &&
                       ((source_wait_q[index] && source_wait_q[other] &&
                         source_q[index] == source_q[other] &&
                         source_way_q[index] == source_way_q[other]) ||
                        (source_wait_q[index] && destination_wait_q[other] &&
                         source_q[index] == destination_q[other] &&
                         source_way_q[index] == destination_way_q[other]) ||
                        (destination_wait_q[index] && source_wait_q[other] &&
                         destination_q[index] == source_q[other] &&
                         destination_way_q[index] == source_way_q[other]) ||
                        (destination_wait_q[index] && destination_wait_q[other] &&
                         destination_q[index] == destination_q[other] &&
                         destination_way_q[index] == destination_way_q[other])))
    end
    // a line live in two slots cancels both before either can commit
    for (genvar other = 0; other < MIGRATION_SLOTS; other++) begin : g_victim_pair
      if (other != index) begin : g_other
        `CM_ASSERT(migration_victim_cancels,
                   ((moving_active_q[index] && victim_active_q[other] &&
                     moving_q[index] == victim_q[other]) ||
                    (victim_active_q[index] && victim_active_q[other] &&
                     victim_q[index] == victim_q[other])) |->
                   (cancelled_q[index] && cancelled_q[other]))
      end
    end
  end

endmodule
