`include "cm_assert.svh"

module cm_locator_lookup
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    parameter  int unsigned NUM_MSHRS    = 16,
    localparam int unsigned BANKS        = NUM_CORES + 1,
    localparam int unsigned SET_W        = set_w(BANK_KB),
    localparam int unsigned TAG_W        = tag_w(NUM_BANKSETS, BANK_KB)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,
    input logic        init_done_i,

    // operation sources, in priority order
    input  logic          parity_valid_i,
    input  cm_loc_op_t    parity_op_i,
    output logic          parity_take_o,
    input  logic          parity_hold_free_i,
    output logic          parity_hold_o,
    input  logic          replay_valid_i,
    input  cm_loc_entry_t replay_index_i,
    input  cm_loc_op_t    replay_op_i,
    output logic          replay_take_o,
    input  logic          migrate_valid_i,
    input  cm_loc_op_t    migrate_op_i,
    output logic          migrate_take_o,
    input  logic          migrate_refuse_i,
    input  logic          migrate_held_i,
    output logic          migrate_busy_o,
    input  logic          request_valid_i,
    input  cm_loc_op_t    request_op_i,
    output logic          request_take_o,
    input  logic          maint_valid_i,
    input  cm_loc_op_t    maint_op_i,
    output logic          maint_take_o,

    // tag copy
    input  logic                                  table_write_i,
    output logic                                  table_read_o,
    output logic [SET_W-1:0]                      table_read_set_o,
    input  logic [BANKS-1:0][WAYS-1:0]            table_valid_i,
    input  logic [BANKS-1:0][WAYS-1:0][TAG_W-1:0] table_tag_i,
    input  logic [BANKS-1:0][WAYS-1:0]            table_parity_error_i,

    // transient lines
    input logic         [   NUM_MSHRS-1:0] mshr_valid_i,
    input cm_laddr_t                       mshr_line_i          [      NUM_MSHRS],
    input logic         [   NUM_MSHRS-1:0] mshr_victim_active_i,
    input cm_laddr_t                       mshr_victim_i        [      NUM_MSHRS],
    input logic         [PARITY_SLOTS-1:0] slot_valid_i,
    input cm_laddr_t                       slot_line_i          [   PARITY_SLOTS],
    input logic         [ MAINT_SLOTS-1:0] maint_slot_valid_i,
    input cm_laddr_t                       maint_slot_line_i    [    MAINT_SLOTS],
    input cm_bank_t                        mshr_bank_i          [      NUM_MSHRS],
    input logic         [   NUM_MSHRS-1:0] mshr_choice_pending_i,
    input logic                            victim_event_i,
    input cm_laddr_t                       victim_event_addr_i,
    input cm_mshr_t                        victim_event_mshr_i,
    input logic                            victim_report_i,
    input cm_laddr_t                       victim_report_addr_i,
    input cm_mig_mask_t                    moving_active_i,
    input cm_laddr_t                       moving_line_i        [MIGRATION_SLOTS],
    input cm_mig_mask_t                    mig_victim_active_i,
    input cm_laddr_t                       mig_victim_line_i    [MIGRATION_SLOTS],

    // migration starts decided, and migrations cancelled by an access
    output logic         decide_valid_o,
    output cm_mig_slot_t decide_slot_o,
    output logic         decide_taken_o,
    output cm_laddr_t    decide_line_o,
    output cm_bank_t     decide_bank_o,
    output cm_way_t      decide_way_o,
    output logic         access_cancel_o,
    output cm_mig_slot_t access_cancel_slot_o,
    output logic         parity_busy_o,

    // miss registers
    input  logic       mshr_free_any_i,
    input  cm_mshr_t   mshr_free_index_i,
    output logic       mshr_alloc_o,
    output cm_loc_op_t mshr_alloc_op_o,

    // conflict queue
    input  logic          [CONFLICT_W:0] conflict_free_i,
    output cm_laddr_t                    conflict_line_o,
    input  logic                         conflict_has_line_i,
    input  logic                         conflict_pool_waiting_i,
    output logic                         conflict_enqueue_o,
    output cm_loc_op_t                   conflict_op_o,
    output cm_loc_wait_t                 conflict_wait_o,
    output logic                         conflict_stay_o,
    output logic                         conflict_complete_o,
    output cm_loc_entry_t                conflict_index_o,
    output logic                         conflict_successor_waits_o,
    output cm_loc_wait_t                 conflict_successor_wait_o,

    // parity eviction slots
    input  logic         slot_free_i,
    input  cm_loc_slot_t slot_index_i,
    output logic         slot_start_o,
    output cm_laddr_t    slot_start_line_o,
    output cm_bank_t     slot_start_bank_o,
    output cm_way_t      slot_start_way_o,
    output logic         slot_start_clear_o,

    // maintenance slots
    input  logic               maint_slot_free_i,
    input  cm_loc_maint_slot_t maint_slot_index_i,
    output logic               maint_start_o,
    output logic               maint_none_o,

    // messages
    output logic           cmd_valid_o,
    output cm_hdr_t        cmd_hdr_o,
    output cm_loc_target_t cmd_target_o,
    input  logic           cmd_ready_i,
    output logic           ack_valid_o,
    output cm_hdr_t        ack_hdr_o,
    input  logic           ack_ready_i,

    // error in the copy itself
    output logic      parity_fatal_valid_o,
    output cm_laddr_t parity_fatal_addr_o
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CONFLICT_W:0] space_t;

  // issue stage
  logic                                 s0_open;
  logic                                 s0_issue;
  cm_loc_op_t                           s0_op;
  logic                                 s0_replay;
  space_t                               space_needed;
  logic                                 parity_busy;

  // compare stage
  logic                                 s1_valid_q;
  logic                                 s1_data_q;
  logic                                 s1_replay_q;
  cm_loc_entry_t                        s1_index_q;
  cm_loc_op_t                           s1_op_q;
  logic                                 s1_advance;
  set_t                                 s1_set;
  tag_t                                 s1_tag;
  logic           [BANKS-1:0][WAYS-1:0] s1_hit;
  logic                                 s1_hit_any;
  cm_bank_t                             s1_hit_bank;
  cm_way_t                              s1_hit_way;
  logic                                 s1_entry_valid;
  logic                                 s1_entry_error;
  cm_laddr_t                            s1_entry_line;
  cm_laddr_t                            s1_line;
  cm_loc_op_t                           s1_resolved;
  logic                                 s1_transient;
  cm_loc_wait_t                         s1_wait;
  cm_loc_result_e                       s1_result;
  logic                                 s1_migrating;
  cm_mig_slot_t                         s1_migrating_slot;
  logic                                 s1_copy_error;

  // action stage
  logic                                 s2_valid_q;
  logic                                 s2_replay_q;
  cm_loc_entry_t                        s2_index_q;
  cm_loc_op_t                           s2_op_q;
  cm_loc_result_e                       s2_result_q;
  cm_bank_t                             s2_bank_q;
  cm_way_t                              s2_way_q;
  cm_loc_wait_t                         s2_wait_q;
  logic                                 s2_migrating_q;
  cm_mig_slot_t                         s2_migrating_slot_q;
  logic                                 s2_migrate_taken;
  logic                                 s2_done;
  logic                                 s2_new_request;
  logic                                 s2_join;
  logic                                 s2_maint;
  logic                                 s2_alloc;

  logic                                 fatal_valid_q;
  cm_laddr_t                            fatal_addr_q;

  // issue priority
  assign s1_advance = s1_valid_q && s1_data_q && (!s2_valid_q || s2_done);
  assign s0_open = init_done_i && !table_write_i && (!s1_valid_q || s1_advance);

  // requests and maintenance operations wait in the conflict queue
  function automatic logic queued_kind(input cm_loc_kind_e kind);
    return kind == LOC_OP_REQUEST || kind == LOC_OP_MAINT;
  endfunction

  // A new request may end in the conflict queue, so it is only accepted while the queue has an
  // entry for it and for every new request ahead of it in the pipeline.
  assign space_needed = space_t'(1) + space_t'(s1_valid_q && !s1_replay_q && queued_kind(
      s1_op_q.kind
  )) + space_t'(s2_valid_q && !s2_replay_q && queued_kind(
      s2_op_q.kind
  ));
  assign parity_busy = (s1_valid_q && s1_op_q.kind == LOC_OP_PARITY) ||
                       (s2_valid_q && s2_op_q.kind == LOC_OP_PARITY);
  assign migrate_busy_o = (s1_valid_q && s1_op_q.kind == LOC_OP_MIGRATE) ||
                          (s2_valid_q && s2_op_q.kind == LOC_OP_MIGRATE);

  // maintenance operations and new requests take turns
  logic maint_turn_q;
  logic room;

  assign room = conflict_free_i >= space_needed;

  always_comb begin
    parity_take_o = 1'b0;
    replay_take_o = 1'b0;
    request_take_o = 1'b0;
    maint_take_o = 1'b0;
    migrate_take_o = 1'b0;
    s0_op = request_op_i;
    s0_replay = 1'b0;
    if (s0_open) begin
      if (parity_valid_i && slot_free_i && parity_hold_free_i && !parity_busy) begin
        parity_take_o = 1'b1;
        s0_op = parity_op_i;
      end else if (replay_valid_i) begin
        replay_take_o = 1'b1;
        s0_op = replay_op_i;
        s0_replay = 1'b1;
      end else if (migrate_valid_i) begin
        migrate_take_o = 1'b1;
        s0_op = migrate_op_i;
      end else if (maint_valid_i && room && (maint_turn_q || !request_valid_i)) begin
        maint_take_o = 1'b1;
        s0_op = maint_op_i;
      end else if (request_valid_i && room) begin
        request_take_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_turn_q <= 1'b0;
    end else if (request_take_o || maint_take_o) begin
      maint_turn_q <= request_take_o;
    end
  end

  assign s0_issue = parity_take_o || replay_take_o || migrate_take_o || request_take_o ||
                    maint_take_o;

  // A held compare stage reads its set again because the array output lasts one cycle.
  assign table_read_o = s0_issue || (s1_valid_q && !s1_advance && !table_write_i);
  assign table_read_set_o = s0_issue ? set_t'(addr_set(s0_op.addr, NUM_BANKSETS, BANK_KB)) : s1_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_data_q  <= 1'b0;
    end else begin
      if (!s1_valid_q || s1_advance) begin
        s1_valid_q <= s0_issue;
      end
      s1_data_q <= table_read_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_issue) begin
      s1_op_q <= s0_op;
      s1_replay_q <= s0_replay;
      s1_index_q <= replay_index_i;
    end
  end

  // tag compare
  assign s1_set = set_t'(addr_set(s1_op_q.addr, NUM_BANKSETS, BANK_KB));
  assign s1_tag = tag_t'(addr_tag(s1_op_q.addr, NUM_BANKSETS, BANK_KB));

  // The table holds a line in one way at most, so the hit is encoded by OR reductions, as a
  // priority chain over every copy is far too long for the cycle.
  logic [BANKS-1:0]            s1_bank_hit;
  logic [ WAYS-1:0][BANKS-1:0] s1_hit_by_way;
  logic [ WAYS-1:0]            s1_way_hit;
  logic [BANKS-1:0]            s1_bank_code  [$bits(cm_bank_t)];
  logic [ WAYS-1:0]            s1_way_code   [ $bits(cm_way_t)];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        s1_hit[bank][way] = table_valid_i[bank][way] && (table_tag_i[bank][way] == s1_tag);
        s1_hit_by_way[way][bank] = s1_hit[bank][way];
      end
      s1_bank_hit[bank] = |s1_hit[bank];
    end
    for (int unsigned way = 0; way < WAYS; way++) begin
      s1_way_hit[way] = |s1_hit_by_way[way];
    end
    s1_hit_any = |s1_bank_hit;

    for (int unsigned index_bit = 0; index_bit < $bits(cm_bank_t); index_bit++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        s1_bank_code[index_bit][bank] = s1_bank_hit[bank] && 1'(bank >> index_bit);
      end
      s1_hit_bank[index_bit] = |s1_bank_code[index_bit];
    end
    for (int unsigned index_bit = 0; index_bit < $bits(cm_way_t); index_bit++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        s1_way_code[index_bit][way] = s1_way_hit[way] && 1'(way >> index_bit);
      end
      s1_hit_way[index_bit] = |s1_way_code[index_bit];
    end
  end

  // line named by a parity report
  assign s1_entry_valid = table_valid_i[s1_op_q.bank][s1_op_q.way];
  assign s1_entry_error = table_parity_error_i[s1_op_q.bank][s1_op_q.way];
  assign s1_entry_line = addr_join(
      MAX_TAG_W'(table_tag_i[s1_op_q.bank][s1_op_q.way]),
      MAX_SET_W'(s1_set),
      bankset_i,
      NUM_BANKSETS,
      BANK_KB
  );
  // parity reports and maintenance by way name a way, which names the line
  logic s1_by_way;

  assign s1_by_way = (s1_op_q.kind == LOC_OP_PARITY) ||
                     (s1_op_q.kind == LOC_OP_MAINT && s1_op_q.by_way);
  assign s1_line = (s1_by_way && s1_entry_valid) ? s1_entry_line : s1_op_q.addr;

  // A maintenance operation by way that waits follows its line from then on, and a parity report
  // keeps by_way set for a repair.
  always_comb begin
    s1_resolved = s1_op_q;
    s1_resolved.addr = s1_line;
    s1_resolved.by_way = s1_by_way && !s1_entry_valid;
  end

  // Transient check. Each source is matched in parallel, and the wait names the last match in
  // the order below, found per source by a highest-match encoder. A match loop that overrides
  // its wait in place builds a priority chain over every entry, which is too long for the cycle.
  localparam int unsigned MATCH_W = 1 << $bits(cm_mshr_t);

  typedef logic [MATCH_W-1:0] match_t;

  function automatic cm_mshr_t last_match(input match_t match);
    match_t   last;
    match_t   code  [$bits(cm_mshr_t)];
    cm_mshr_t index;
    for (int unsigned entry = 0; entry < MATCH_W; entry++) begin
      last[entry] = match[entry] && !(|(match >> (entry + 1)));
    end
    for (int unsigned index_bit = 0; index_bit < $bits(cm_mshr_t); index_bit++) begin
      for (int unsigned entry = 0; entry < MATCH_W; entry++) begin
        code[index_bit][entry] = last[entry] && 1'(entry >> index_bit);
      end
      index[index_bit] = |code[index_bit];
    end
    return index;
  endfunction

  match_t parity_match;
  match_t victim_match;
  match_t line_match;
  match_t maint_match;
  logic   victim_event_match;
  logic   slot_start_match;
  logic   maint_start_match;
  logic   alloc_match;

  always_comb begin
    parity_match = '0;
    victim_match = '0;
    line_match   = '0;
    maint_match  = '0;
    for (int unsigned slot = 0; slot < PARITY_SLOTS; slot++) begin
      parity_match[slot] = slot_valid_i[slot] && slot_line_i[slot] == s1_line;
    end
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      victim_match[entry] = mshr_victim_active_i[entry] && mshr_victim_i[entry] == s1_line;
      line_match[entry]   = mshr_valid_i[entry] && mshr_line_i[entry] == s1_line;
    end
    for (int unsigned slot = 0; slot < MAINT_SLOTS; slot++) begin
      maint_match[slot] = maint_slot_valid_i[slot] && maint_slot_line_i[slot] == s1_line;
    end
    victim_event_match = victim_event_i && victim_event_addr_i == s1_line;
    slot_start_match = slot_start_o && slot_start_line_o == s1_line;
    maint_start_match = maint_start_o && s2_op_q.addr == s1_line;
    alloc_match = s2_alloc && s2_op_q.addr == s1_line;
  end

  // last match wins
  always_comb begin
    s1_transient = (parity_match != '0) || (victim_match != '0) || (line_match != '0) ||
                   victim_event_match || slot_start_match || (maint_match != '0) ||
                   maint_start_match || alloc_match;
    if (alloc_match) begin
      s1_wait = '{kind: WAIT_MSHR_LINE, index: mshr_free_index_i};
    end else if (maint_start_match) begin
      s1_wait = '{kind: WAIT_MAINT, index: cm_mshr_t'(maint_slot_index_i)};
    end else if (maint_match != '0) begin
      s1_wait = '{kind: WAIT_MAINT, index: last_match(maint_match)};
    end else if (slot_start_match) begin
      s1_wait = '{kind: WAIT_PARITY, index: cm_mshr_t'(slot_index_i)};
    end else if (victim_event_match) begin
      s1_wait = '{kind: WAIT_MSHR_VICTIM, index: victim_event_mshr_i};
    end else if (line_match != '0) begin
      s1_wait = '{kind: WAIT_MSHR_LINE, index: last_match(line_match)};
    end else if (victim_match != '0) begin
      s1_wait = '{kind: WAIT_MSHR_VICTIM, index: last_match(victim_match)};
    end else if (parity_match != '0) begin
      s1_wait = '{kind: WAIT_PARITY, index: last_match(parity_match)};
    end else begin
      s1_wait = '{kind: WAIT_MSHR_LINE, index: '0};
    end
  end

  // migrating lines, with the start decided in the action stage
  always_comb begin
    s1_migrating = 1'b0;
    s1_migrating_slot = '0;
    for (int unsigned slot = 0; slot < MIGRATION_SLOTS; slot++) begin
      if ((moving_active_i[slot] && moving_line_i[slot] == s1_line) ||
          (mig_victim_active_i[slot] && mig_victim_line_i[slot] == s1_line)) begin
        s1_migrating = 1'b1;
        s1_migrating_slot = cm_mig_slot_t'(slot);
      end
    end
    if (s2_migrate_taken && s2_op_q.addr == s1_line) begin
      s1_migrating = 1'b1;
      s1_migrating_slot = cm_mig_slot_t'(s2_op_q.txn);
    end
  end

  // A victim report of this cycle, for a fill or a LockVictim, is not yet in the transient or
  // migrating state of its line, so a start of that line is refused by name in both stages.
  logic s1_victim_named;
  logic s2_victim_named;

  assign s1_victim_named = victim_report_i && victim_report_addr_i == s1_line;
  assign s2_victim_named = victim_report_i && victim_report_addr_i == s2_op_q.addr;

  always_comb begin
    if (s1_op_q.kind == LOC_OP_MIGRATE) begin
      if (s1_hit[s1_op_q.bank][s1_op_q.way] && !s1_transient && !s1_migrating &&
          !s1_victim_named && !migrate_refuse_i) begin
        s1_result = RESULT_MIGRATE;
      end else begin
        s1_result = RESULT_REFUSE;
      end
    end else if (s1_migrating) begin
      // a parity report cancels the migration and is held until the line is back in place
      s1_result = RESULT_WAIT;
    end else if (s1_op_q.kind == LOC_OP_PARITY) begin
      // A report for a line that is being filled waits for the end of that transient state,
      // then evicts the way. A line already under parity eviction or repair needs nothing more.
      if (s1_entry_error || (s1_transient && s1_wait.kind == WAIT_PARITY)) begin
        s1_result = RESULT_DROP;
      end else if (s1_transient) begin
        s1_result = RESULT_WAIT;
      end else begin
        s1_result = RESULT_EVICT;
      end
    end else if (s1_op_q.kind == LOC_OP_MAINT) begin
      // A fill victim is no longer in the table once its way holds the new tag, but it stays
      // transient until VictimDone, so an operation by address waits for its write-back.
      if (s1_op_q.by_way && (!s1_entry_valid || s1_entry_error)) begin
        s1_result = RESULT_DROP;
      end else if (s1_transient) begin
        s1_result = RESULT_WAIT;
      end else if (!s1_op_q.by_way && !s1_hit_any) begin
        s1_result = RESULT_DROP;
      end else begin
        s1_result = RESULT_EVICT;
      end
    end else if (s1_transient) begin
      s1_result = RESULT_WAIT;
    end else if (s1_hit_any) begin
      s1_result = RESULT_FORWARD;
    end else if (s1_op_q.req == REQ_WRITEBACK || s1_op_q.req == REQ_EVICT) begin
      s1_result = RESULT_STALE;
    end else begin
      s1_result = RESULT_MISS;
    end
  end

  // An error in the table copy itself is only logged, so its address is found in two stages
  // after the compare. The first takes the lowest erring way of each bank and its tag, the second
  // the lowest erring bank. Each stage isolates a one-hot mask and takes the tag by AND-OR,
  // because a priority chain over every copy of the set is far too long for the cycle.
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [BANKS-1:0] bank_mask_t;

  bank_mask_t bank_error;
  way_mask_t  first_way     [BANKS];
  way_mask_t  way_tag_bit   [BANKS] [TAG_W];
  tag_t       bank_error_tag[BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      first_way[bank] = table_parity_error_i[bank] & (~table_parity_error_i[bank] + way_mask_t'(1));
      bank_error[bank] = |table_parity_error_i[bank];
      for (int unsigned bit_index = 0; bit_index < TAG_W; bit_index++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          way_tag_bit[bank][bit_index][way] = first_way[bank][way] &&
                                              table_tag_i[bank][way][bit_index];
        end
        bank_error_tag[bank][bit_index] = |way_tag_bit[bank][bit_index];
      end
    end
  end

  assign s1_copy_error = (bank_error != '0);

  // copy error stage
  logic       error_valid_q;
  bank_mask_t error_bank_q;
  tag_t       error_tag_q   [BANKS];
  set_t       error_set_q;
  bank_mask_t first_bank;
  tag_t       error_tag;
  cm_laddr_t  error_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= s1_advance && s1_copy_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_data_q) begin
      error_bank_q <= bank_error;
      error_tag_q  <= bank_error_tag;
      error_set_q  <= s1_set;
    end
  end

  bank_mask_t bank_tag_bit[TAG_W];

  always_comb begin
    first_bank = error_bank_q & (~error_bank_q + bank_mask_t'(1));
    for (int unsigned bit_index = 0; bit_index < TAG_W; bit_index++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        bank_tag_bit[bit_index][bank] = first_bank[bank] && error_tag_q[bank][bit_index];
      end
      error_tag[bit_index] = |bank_tag_bit[bit_index];
    end
    error_line =
        addr_join(MAX_TAG_W'(error_tag), MAX_SET_W'(error_set_q), bankset_i, NUM_BANKSETS, BANK_KB);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_valid_q <= 1'b0;
      fatal_addr_q  <= '0;
    end else begin
      fatal_valid_q <= error_valid_q;
      if (error_valid_q) begin
        fatal_addr_q <= error_line;
      end
    end
  end

  assign parity_fatal_valid_o = fatal_valid_q;
  assign parity_fatal_addr_o  = fatal_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (!s2_valid_q || s2_done) begin
      s2_valid_q <= s1_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_op_q <= s1_resolved;
      s2_replay_q <= s1_replay_q;
      s2_index_q <= s1_index_q;
      s2_result_q <= s1_result;
      s2_bank_q <= s1_by_way ? s1_op_q.bank : s1_hit_bank;
      s2_way_q <= s1_by_way ? s1_op_q.way : s1_hit_way;
      s2_wait_q <= s1_migrating ?
      '{kind: WAIT_MIGRATION, index: cm_mshr_t'(s1_migrating_slot)}
      : s1_wait;
      s2_migrating_q <= s1_migrating && s1_op_q.kind != LOC_OP_MIGRATE;
      s2_migrating_slot_q <= s1_migrating_slot;
    end
  end

  // A start is refused when requests for its line are queued, so that none is overtaken.
  assign s2_migrate_taken = s2_valid_q && s2_result_q == RESULT_MIGRATE && !conflict_has_line_i &&
      !s2_victim_named && !migrate_held_i;
  assign decide_valid_o = s2_valid_q && s2_op_q.kind == LOC_OP_MIGRATE;
  assign decide_slot_o = cm_mig_slot_t'(s2_op_q.txn);
  assign decide_taken_o = s2_migrate_taken;
  assign decide_line_o = s2_op_q.addr;
  assign decide_bank_o = s2_op_q.bank;
  assign decide_way_o = s2_op_q.way;
  assign access_cancel_o = s2_valid_q && s2_done && s2_migrating_q;
  assign access_cancel_slot_o = s2_migrating_slot_q;
  assign parity_busy_o = parity_busy;

  // A new request for a line with queued operations always goes behind them.
  assign conflict_line_o = s2_op_q.addr;
  assign s2_new_request = s2_valid_q && !s2_replay_q && queued_kind(s2_op_q.kind);
  assign s2_join = s2_new_request && conflict_has_line_i;
  assign s2_maint = s2_op_q.kind == LOC_OP_MAINT;

  always_comb begin
    cmd_hdr_o = '0;
    cmd_hdr_o.cls = CLASS_REQ;
    cmd_hdr_o.dst = ep_bank(s2_bank_q, bankset_i, NUM_CORES);
    cmd_hdr_o.src = ep_locator(bankset_i);
    if (s2_result_q == RESULT_EVICT) begin
      cmd_hdr_o.op = s2_maint ? OP_MAINT_WAY : OP_PARITY_EVICT;
      cmd_hdr_o.valid_line = !s2_op_q.by_way;
    end else begin
      cmd_hdr_o.op = OP_REQ_FWD;
    end
    cmd_hdr_o.maint = s2_op_q.maint;
    cmd_hdr_o.addr  = s2_op_q.addr;
    cmd_hdr_o.way   = s2_way_q;
    cmd_hdr_o.bank  = s2_bank_q;
    cmd_hdr_o.last  = 1'b1;
    if (s2_result_q == RESULT_FORWARD) begin
      cmd_hdr_o.req  = s2_op_q.req;
      cmd_hdr_o.core = s2_op_q.core;
      cmd_hdr_o.txn  = s2_op_q.txn;
    end
  end

  assign cmd_target_o = loc_target(s2_bank_q, s2_op_q.addr, NUM_CORES, NUM_BANKSETS, BANK_KB);

  always_comb begin
    ack_hdr_o = '0;
    ack_hdr_o.cls = CLASS_RSP;
    ack_hdr_o.dst = ep_core(s2_op_q.core);
    ack_hdr_o.src = ep_locator(bankset_i);
    ack_hdr_o.op = OP_RSP_ACK;
    ack_hdr_o.addr = s2_op_q.addr;
    ack_hdr_o.req = s2_op_q.req;
    ack_hdr_o.core = s2_op_q.core;
    ack_hdr_o.txn = s2_op_q.txn;
    ack_hdr_o.state = MESI_I;
    ack_hdr_o.last = 1'b1;
  end

  logic         parity_hold;

  // A maintenance command waits while a victim choice is pending in its bank and set, because
  // the victim may be its own line, which the bank would then find locked. The LockVictim of a
  // migration is not tracked per bank here, so the command waits for every migration in its set
  // from the start to the commit or cancellation, which covers that choice.
  logic         maint_choice_wait;
  cm_loc_wait_t maint_choice_tag;

  function automatic logic same_set(input cm_laddr_t line, input cm_laddr_t other);
    return addr_set(line, NUM_BANKSETS, BANK_KB) == addr_set(other, NUM_BANKSETS, BANK_KB);
  endfunction

  always_comb begin
    maint_choice_wait = 1'b0;
    maint_choice_tag  = '{kind: WAIT_MSHR_LINE, index: '0};
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (mshr_choice_pending_i[entry] && mshr_bank_i[entry] == s2_bank_q && same_set(
              mshr_line_i[entry], s2_op_q.addr
          )) begin
        maint_choice_wait = 1'b1;
        maint_choice_tag  = '{kind: WAIT_MSHR_LINE, index: cm_mshr_t'(entry)};
      end
    end
    for (int unsigned slot = 0; slot < MIGRATION_SLOTS; slot++) begin
      if (moving_active_i[slot] && same_set(moving_line_i[slot], s2_op_q.addr)) begin
        maint_choice_wait = 1'b1;
        maint_choice_tag  = '{kind: WAIT_MIGRATION, index: cm_mshr_t'(slot)};
      end
    end
  end

  always_comb begin
    parity_hold = 1'b0;
    cmd_valid_o = 1'b0;
    ack_valid_o = 1'b0;
    s2_alloc = 1'b0;
    slot_start_o = 1'b0;
    maint_start_o = 1'b0;
    maint_none_o = 1'b0;
    conflict_enqueue_o = 1'b0;
    conflict_stay_o = 1'b0;
    conflict_complete_o = 1'b0;
    conflict_wait_o = s2_wait_q;
    conflict_successor_waits_o = 1'b0;
    conflict_successor_wait_o = '{kind: WAIT_MSHR_LINE, index: mshr_free_index_i};
    s2_done = 1'b0;

    if (s2_valid_q) begin
      if (s2_join) begin
        conflict_enqueue_o = 1'b1;
        s2_done = 1'b1;
      end else if (s2_maint && s2_result_q == RESULT_EVICT && maint_choice_wait) begin
        s2_done = 1'b1;
        conflict_wait_o = maint_choice_tag;
        conflict_enqueue_o = !s2_replay_q;
        conflict_stay_o = s2_replay_q;
      end else if (s2_maint && s2_result_q == RESULT_EVICT) begin
        cmd_valid_o = maint_slot_free_i;
        s2_done = cmd_ready_i;
        maint_start_o = cmd_ready_i;
        conflict_complete_o = cmd_ready_i && s2_replay_q;
      end else if (s2_maint && s2_result_q == RESULT_DROP) begin
        s2_done = 1'b1;
        maint_none_o = 1'b1;
        conflict_complete_o = s2_replay_q;
      end else begin
        case (s2_result_q)
          RESULT_FORWARD, RESULT_EVICT: begin
            cmd_valid_o = 1'b1;
            s2_done = cmd_ready_i;
            slot_start_o = cmd_ready_i && s2_result_q == RESULT_EVICT;
            conflict_complete_o = cmd_ready_i && s2_replay_q;
          end
          RESULT_STALE: begin
            ack_valid_o = 1'b1;
            s2_done = ack_ready_i;
            conflict_complete_o = ack_ready_i && s2_replay_q;
          end
          RESULT_MISS: begin
            s2_done = 1'b1;
            // Waiting misses take a freed register before new requests do.
            if (mshr_free_any_i && (s2_replay_q || !conflict_pool_waiting_i)) begin
              s2_alloc = 1'b1;
              conflict_complete_o = s2_replay_q;
              conflict_successor_waits_o = 1'b1;
            end else begin
              conflict_wait_o = '{kind: WAIT_MSHR_FREE, index: '0};
              conflict_enqueue_o = !s2_replay_q;
              conflict_stay_o = s2_replay_q;
            end
          end
          RESULT_WAIT: begin
            s2_done = 1'b1;
            if (s2_op_q.kind == LOC_OP_PARITY) begin
              parity_hold = 1'b1;
            end else begin
              conflict_enqueue_o = !s2_replay_q;
              conflict_stay_o = s2_replay_q;
            end
          end
          default: begin
            s2_done = 1'b1;
          end
        endcase
      end
    end
  end

  assign parity_hold_o = parity_hold;
  assign mshr_alloc_o = s2_alloc;
  assign mshr_alloc_op_o = s2_op_q;
  assign conflict_op_o = s2_op_q;
  assign conflict_index_o = s2_index_q;
  assign slot_start_line_o = s2_op_q.addr;
  assign slot_start_bank_o = s2_bank_q;
  assign slot_start_way_o = s2_way_q;
  assign slot_start_clear_o = !s2_op_q.by_way;

  `CM_ASSERT_INIT(lookup_match_width,
                  NUM_MSHRS <= MATCH_W && MAINT_SLOTS <= MATCH_W && PARITY_SLOTS <= MATCH_W)
  `CM_ASSERT_KNOWN(lookup_control_known, {s1_valid_q, s2_valid_q, s0_issue, table_read_o})
  `CM_ASSERT(lookup_single_location, (s1_advance && !s1_copy_error) |-> $onehot0(s1_hit))
  `CM_ASSERT_NEVER(lookup_read_while_write, table_read_o && table_write_i)
  `CM_ASSERT(lookup_copy_error_logged, (s1_advance && s1_copy_error) |-> ##2 parity_fatal_valid_o)
  `CM_ASSERT(lookup_replay_is_request, (s2_valid_q && s2_replay_q) |-> queued_kind(s2_op_q.kind))
  `CM_ASSERT(lookup_maint_start_has_slot, maint_start_o |-> maint_slot_free_i)
  `CM_ASSERT_NEVER(lookup_maint_behind_choice,
                   cmd_valid_o && cmd_hdr_o.op == OP_MAINT_WAY && maint_choice_wait)
  `CM_ASSERT(lookup_maint_counted,
             (maint_start_o || maint_none_o) |-> (s2_op_q.kind == LOC_OP_MAINT))
  `CM_ASSERT(lookup_slot_free_at_start, slot_start_o |-> slot_free_i)
  `CM_ASSERT_HANDSHAKE(lookup_cmd, cmd_valid_o, cmd_ready_i, cmd_hdr_o)
  `CM_ASSERT_HANDSHAKE(lookup_ack, ack_valid_o, ack_ready_i, ack_hdr_o)
  `CM_ASSERT(lookup_parity_not_queued, (conflict_enqueue_o || conflict_stay_o) |-> queued_kind(
                                       s2_op_q.kind))
  `CM_ASSERT(lookup_no_refused_start, decide_taken_o |-> !$past(migrate_refuse_i))
  `CM_COVER(lookup_start_refused_compare,
            s1_advance && s1_op_q.kind == LOC_OP_MIGRATE && s1_victim_named)
  `CM_COVER(lookup_start_refused_act,
            s2_valid_q && s2_result_q == RESULT_MIGRATE && s2_victim_named)
  `CM_COVER(
      lookup_start_refused_held,
      s2_valid_q && s2_result_q == RESULT_MIGRATE && !conflict_has_line_i && !s2_victim_named && migrate_held_i)
  `CM_COVER(lookup_maint_queued, conflict_enqueue_o && s2_maint)
  `CM_COVER(
      lookup_maint_behind_migration,
      s2_valid_q && s2_maint && s2_result_q == RESULT_EVICT && maint_choice_wait && maint_choice_tag.kind == WAIT_MIGRATION)
  `CM_COVER(lookup_parity_held, parity_hold_o)
  `CM_COVER(lookup_copy_parity_error, parity_fatal_valid_o)
  `CM_COVER(lookup_forward, s2_done && s2_result_q == RESULT_FORWARD && !s2_join)
  `CM_COVER(lookup_miss_queued, s2_done && s2_result_q == RESULT_MISS && !s2_alloc)
  `CM_COVER(lookup_replay_forward, conflict_complete_o && s2_result_q == RESULT_FORWARD)

endmodule
