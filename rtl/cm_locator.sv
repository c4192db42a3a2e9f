`include "cm_assert.svh"

module cm_locator
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB      = 256,
    parameter int unsigned NUM_MSHRS    = 16
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cm_bankset_t                     bankset_i,
    output logic          [NUM_CLASSES-1:0] ep_tx_valid_o,
    output cm_flit_t                        ep_tx_flit_o        [NUM_CLASSES],
    input  logic          [NUM_CLASSES-1:0] ep_tx_ready_i,
    input  logic                            ep_rx_valid_i,
    // no message to the locator carries data
    /* verilator lint_off UNUSEDSIGNAL */
    input  cm_flit_t                        ep_rx_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [NUM_CLASSES-1:0] ep_rx_ready_o,
    // migration engine of the bankset
    input  logic                            migration_enable_i,
    input  logic                            placement_static_i,
    input  logic                            mig_start_valid_i,
    input  cm_mig_start_t                   mig_start_i,
    output logic                            mig_start_ready_o,
    output logic                            mig_answer_valid_o,
    output cm_mig_slot_t                    mig_answer_slot_o,
    output logic                            mig_answer_taken_o,
    input  logic                            mig_locked_valid_i,
    input  cm_mig_slot_t                    mig_locked_slot_i,
    input  logic                            mig_locked_source_i,
    input  logic                            mig_locked_victim_i,
    output cm_mig_mask_t                    mig_cancel_o,
    output logic                            mig_done_valid_o,
    output cm_mig_slot_t                    mig_done_slot_o,
    output logic                            mig_done_committed_o,
    output cm_mig_slot_t                    mig_read_slot_o,
    output cm_mig_line_e                    mig_read_line_o,
    output logic                            mig_read_beat_o,
    input  cm_mig_beat_t                    mig_read_i,
    output cm_miss_read_t                   miss_read_o,
    input  cm_fill_sent_t                   fill_sent_i,
    input  logic          [            1:0] wb_credit_i,
    output logic                            init_done_o,
    output logic                            parity_fatal_valid_o,
    output cm_laddr_t                       parity_fatal_addr_o
);

  localparam int unsigned BANKS = NUM_CORES + 1;
  localparam int unsigned SET_W = set_w(BANK_KB);
  localparam int unsigned TAG_W = tag_w(NUM_BANKSETS, BANK_KB);
  localparam int unsigned TARGETS = loc_targets(NUM_CORES);
  localparam int unsigned INPUT_DEPTH = NUM_CORES * LOC_REQ_CREDITS + 1;
  localparam int unsigned WB_RETURN_W = $clog2(WB_RETURN_MAX + 1);
  localparam int unsigned MSHR_INDEX_W = $clog2(NUM_MSHRS);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;

  // fields of a response the locator acts on
  typedef struct packed {
    cm_op_e     op;
    cm_ep_t     src;
    cm_laddr_t  addr;
    cm_mshr_t   mshr;
    cm_fill_t   fill;
    cm_way_t    way;
    cm_bank_t   bank;
    cm_credit_e credit;
    logic       valid_line;
    logic       dirty;
    logic       owned;
  } response_t;

  logic rx_enable_q;
  logic init_done;
  cm_hdr_t rx_hdr;
  logic rx_request;
  cm_loc_op_t rx_op;
  logic input_in_valid;
  logic input_in_ready;
  logic input_out_valid;
  cm_loc_op_t input_out_op;
  logic request_valid;
  cm_loc_op_t request_op;
  logic request_take;

  logic response_valid_q;
  response_t response_q;
  logic credit_bank_cmd;
  logic credit_fill;
  cm_loc_target_t credit_target;
  logic victim;
  logic victim_alloc;
  cm_bank_t response_bank;
  logic victim_done;
  logic parity_report;
  logic cmd_done;
  logic victim_clean;
  logic victim_done_clean;
  logic wb_return_own;
  logic wb_return_report;
  logic wb_return_victim_done;
  logic wb_return_maint;
  logic wb_return_parity;
  logic parity_repair_done;
  logic [WB_RETURN_W-1:0] wb_return;
  logic fill_sent;

  logic table_read;
  logic [SET_W-1:0] table_read_set;
  logic [BANKS-1:0][WAYS-1:0] table_valid;
  logic [BANKS-1:0][WAYS-1:0][TAG_W-1:0] table_tag;
  logic [BANKS-1:0][WAYS-1:0] table_parity_error;
  cm_laddr_t victim_line;
  logic table_write;
  logic [SET_W-1:0] table_write_set;
  cm_bank_t table_write_bank;
  cm_way_t table_write_way;
  logic table_write_valid;
  logic [TAG_W-1:0] table_write_tag;

  logic mshr_free_any;
  cm_mshr_t mshr_free_index;
  logic [$clog2(NUM_MSHRS+1)-1:0] mshr_free_count;
  logic mshr_alloc;
  cm_loc_op_t mshr_alloc_op;
  logic [NUM_MSHRS-1:0] mshr_valid;
  cm_laddr_t mshr_line[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] mshr_victim_active;
  cm_laddr_t mshr_victim[NUM_MSHRS];
  cm_bank_t mshr_bank[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] mshr_free_event;
  logic [NUM_MSHRS-1:0] victim_end_event;
  logic issue_valid;
  cm_mshr_t issue_index;
  cm_laddr_t issue_addr;
  cm_req_e issue_req;
  cm_core_t issue_core;
  cm_txn_t issue_txn;
  cm_bank_t issue_bank;
  cm_loc_target_t issue_target;
  cm_fill_t issue_fill;
  logic issue_ready;
  logic read_open;
  logic read_take;
  cm_mshr_t read_index;
  cm_laddr_t read_addr;
  cm_bank_t read_bank;
  cm_loc_target_t read_target;

  logic [CONFLICT_W:0] conflict_free;
  cm_laddr_t conflict_line;
  logic conflict_has_line;
  logic conflict_pool_waiting;
  logic conflict_enqueue;
  cm_loc_op_t conflict_op;
  cm_loc_wait_t conflict_wait;
  logic conflict_stay;
  logic conflict_complete;
  cm_loc_entry_t conflict_index;
  logic conflict_successor_waits;
  cm_loc_wait_t conflict_successor_wait;
  logic replay_valid;
  cm_loc_entry_t replay_index;
  cm_loc_op_t replay_op;
  logic replay_take;

  logic parity_valid;
  cm_loc_op_t parity_op;
  logic parity_take;
  logic parity_hold_free;
  logic parity_hold;
  logic slot_free;
  cm_loc_slot_t slot_index;
  logic slot_start;
  cm_laddr_t slot_start_line;
  cm_bank_t slot_start_bank;
  cm_way_t slot_start_way;
  logic slot_start_clear;
  logic [PARITY_SLOTS-1:0] slot_valid;
  cm_laddr_t slot_line[PARITY_SLOTS];
  logic [PARITY_SLOTS-1:0] parity_end_event;
  logic parity_clear;
  cm_bank_t parity_clear_bank;
  logic [SET_W-1:0] parity_clear_set;
  cm_way_t parity_clear_way;

  logic cmd_valid;
  cm_hdr_t cmd_hdr;
  cm_loc_target_t cmd_target;
  logic cmd_ready;
  logic ack_valid;
  cm_hdr_t ack_hdr;
  logic ack_ready;
  logic [TARGETS-1:0] cmd_available;
  logic [TARGETS-1:0] fill_available;
  logic wb_available;
  logic wb_miss_available;
  logic cmd_take;
  cm_loc_target_t cmd_take_target;
  logic fill_take;
  cm_fill_t fill_take_id;
  logic wb_take;
  logic owed_valid;
  cm_core_t owed_core;
  logic owed_sent;

  logic migrate_valid;
  cm_loc_op_t migrate_op;
  logic migrate_take;
  logic decide_valid;
  cm_mig_slot_t decide_slot;
  logic decide_taken;
  cm_laddr_t decide_line;
  cm_bank_t decide_bank;
  cm_way_t decide_way;
  logic decide_held;
  logic access_cancel;
  cm_mig_slot_t access_cancel_slot;
  logic parity_busy;
  cm_mig_mask_t mig_migrating;
  cm_mig_mask_t mig_moving_active;
  cm_laddr_t mig_moving_line[MIGRATION_SLOTS];
  cm_mig_mask_t mig_victim_active;
  cm_laddr_t mig_victim_line[MIGRATION_SLOTS];
  cm_mig_mask_t mig_end_event;
  logic [NUM_MSHRS-1:0] mshr_choice_pending;
  logic [NUM_MSHRS-1:0] mshr_blocked;
  logic mig_victim_own;
  logic mig_cmd_done_own;
  logic mig_commit;
  logic [SET_W-1:0] mig_commit_set;
  cm_bank_t mig_commit_moving_bank;
  cm_way_t mig_commit_moving_way;
  logic [TAG_W-1:0] mig_commit_moving_tag;
  cm_bank_t mig_commit_victim_bank;
  cm_way_t mig_commit_victim_way;
  logic mig_commit_victim_valid;
  logic [TAG_W-1:0] mig_commit_victim_tag;
  logic mig_cmd_valid;
  cm_flit_t mig_cmd_flit;
  cm_loc_target_t mig_cmd_target;
  logic mig_cmd_credit;
  logic mig_cmd_ready;

  // receive side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_enable_q <= 1'b0;
    end else begin
      rx_enable_q <= 1'b1;
    end
  end

  // maintenance operations
  logic rx_maint;
  logic maint_op_valid;
  cm_loc_op_t maint_op;
  logic maint_op_take;
  logic maint_none;
  logic maint_slot_free;
  cm_loc_maint_slot_t maint_slot_index;
  logic maint_start;
  logic [MAINT_SLOTS-1:0] maint_slot_valid;
  cm_laddr_t maint_slot_line[MAINT_SLOTS];
  logic maint_done_match;
  logic [MAINT_SLOTS-1:0] maint_end_event;
  logic maint_clear;
  cm_bank_t maint_clear_bank;
  logic [SET_W-1:0] maint_clear_set;
  cm_way_t maint_clear_way;
  logic maint_msg_valid;
  cm_hdr_t maint_msg_hdr;
  logic maint_msg_ready;
  logic maint_walk_active;
  logic migrate_busy;

  // Far requests are credited by the adapters, so the input queue always has room. Snoops are
  // never addressed to the locator and are taken only to be flagged.
  always_comb begin
    ep_rx_ready_o = '0;
    ep_rx_ready_o[CLASS_REQ] = init_done;
    ep_rx_ready_o[CLASS_SNP] = rx_enable_q;
    ep_rx_ready_o[CLASS_RSP] = rx_enable_q;
  end

  assign rx_hdr = ep_rx_flit_i.hdr;
  assign rx_request = ep_rx_valid_i && rx_hdr.cls == CLASS_REQ && rx_hdr.op == OP_REQ_FAR;
  assign rx_maint = ep_rx_valid_i && rx_hdr.cls == CLASS_REQ && rx_hdr.op == OP_MAINT_REQ;

  always_comb begin
    rx_op = '0;
    rx_op.kind = LOC_OP_REQUEST;
    rx_op.req = rx_hdr.req;
    rx_op.addr = rx_hdr.addr;
    rx_op.core = rx_hdr.core;
    rx_op.txn = rx_hdr.txn;
  end

  // input queue with bypass
  cm_fifo #(
      .T    (cm_loc_op_t),
      .DEPTH(INPUT_DEPTH)
  ) u_input_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (input_in_valid),
      .in_ready_o (input_in_ready),
      .in_data_i  (rx_op),
      .out_valid_o(input_out_valid),
      .out_ready_i(request_take),
      .out_data_o (input_out_op),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign request_valid = input_out_valid || rx_request;
  assign request_op = input_out_valid ? input_out_op : rx_op;
  assign input_in_valid = rx_request && (input_out_valid || !request_take);

  // registered responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= ep_rx_valid_i && rx_hdr.cls == CLASS_RSP;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ep_rx_valid_i && rx_hdr.cls == CLASS_RSP) begin
      response_q.op <= rx_hdr.op;
      response_q.src <= rx_hdr.src;
      response_q.addr <= rx_hdr.addr;
      response_q.mshr <= rx_hdr.mshr;
      response_q.fill <= rx_hdr.fill;
      response_q.way <= rx_hdr.way;
      response_q.bank <= rx_hdr.bank;
      response_q.credit <= rx_hdr.credit;
      response_q.valid_line <= rx_hdr.valid_line;
      response_q.dirty <= rx_hdr.dirty;
      response_q.owned <= rx_hdr.state == MESI_E || rx_hdr.state == MESI_M;
    end
  end

  // the command credit of an Allocate or LockVictim that chose a way comes in its victim report
  assign credit_bank_cmd = response_valid_q && (response_q.op == OP_CREDIT ||
                                                response_q.op == OP_VICTIM) &&
                           response_q.credit == CREDIT_BANK_CMD;
  assign credit_fill = response_valid_q && response_q.op == OP_CREDIT &&
                       response_q.credit == CREDIT_FILL;
  assign credit_target = ep_is_yard(
      response_q.src
  ) ? cm_loc_target_t'(ep_owner_core(
      response_q.src
  )) : loc_target(
      cm_bank_t'(NUM_CORES), response_q.addr, NUM_CORES, NUM_BANKSETS, BANK_KB
  );
  assign victim = response_valid_q && response_q.op == OP_VICTIM;
  assign victim_alloc = victim && !mig_victim_own;
  assign response_bank = (response_q.src == ep_hub(
      bankset_i
  )) ? cm_bank_t'(NUM_CORES) : cm_bank_t'(ep_owner_core(
      response_q.src
  ));
  assign victim_done = response_valid_q && response_q.op == OP_VICTIM_DONE;
  assign parity_report = response_valid_q && response_q.op == OP_PARITY_ERR;
  assign cmd_done = response_valid_q && response_q.op == OP_CMD_DONE;

  // A victim that is clean in the bank and has no E or M owner can produce no write-back, so
  // its credit returns with the report and not again with its VictimDone. The end of a parity
  // eviction clears its table entry, which tells it from a repair, and a repair takes no credit.
  assign victim_clean = response_q.valid_line && !response_q.dirty && !response_q.owned;
  assign wb_return_report = victim_alloc && (!response_q.valid_line || victim_clean);
  assign wb_return_victim_done = victim_done && !response_q.dirty && !victim_done_clean;
  assign wb_return_maint = maint_done_match && !response_q.dirty;
  assign wb_return_parity = parity_clear && !response_q.dirty;
  assign wb_return_own = wb_return_report || wb_return_victim_done || wb_return_maint ||
      wb_return_parity;
  assign wb_return = WB_RETURN_W'(wb_credit_i) + WB_RETURN_W'(wb_return_own);

  assign fill_sent = fill_sent_i.valid && fill_sent_i.bankset == bankset_i;

  // The new line takes its way in the copy at the victim report, so the victim no longer
  // matches there. The line stays hidden behind its miss register until the register is freed.
  assign victim_line = mshr_line[MSHR_INDEX_W'(response_q.mshr)];

  always_comb begin
    table_write = victim_alloc || parity_clear || mig_commit || maint_clear;
    table_write_set = parity_clear_set;
    table_write_bank = parity_clear_bank;
    table_write_way = parity_clear_way;
    table_write_valid = 1'b0;
    table_write_tag = '0;
    if (maint_clear) begin
      table_write_set  = maint_clear_set;
      table_write_bank = maint_clear_bank;
      table_write_way  = maint_clear_way;
    end
    if (mig_commit) begin
      table_write_set   = mig_commit_set;
      table_write_bank  = mig_commit_moving_bank;
      table_write_way   = mig_commit_moving_way;
      table_write_valid = 1'b1;
      table_write_tag   = mig_commit_moving_tag;
    end
    if (victim_alloc) begin
      table_write_set   = set_t'(addr_set(victim_line, NUM_BANKSETS, BANK_KB));
      table_write_bank  = mshr_bank[MSHR_INDEX_W'(response_q.mshr)];
      table_write_way   = response_q.way;
      table_write_valid = 1'b1;
      table_write_tag   = tag_t'(addr_tag(victim_line, NUM_BANKSETS, BANK_KB));
    end
  end

  cm_locator_table #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_o   (init_done),
      .read_i        (table_read),
      .read_set_i    (table_read_set),
      .valid_o       (table_valid),
      .tag_o         (table_tag),
      .parity_error_o(table_parity_error),
      .write_i       (table_write),
      .write_set_i   (table_write_set),
      .write_bank_i  (table_write_bank),
      .write_way_i   (table_write_way),
      .write_valid_i (table_write_valid),
      .write_tag_i   (table_write_tag),
      .pair_i        (mig_commit),
      .pair_bank_i   (mig_commit_victim_bank),
      .pair_way_i    (mig_commit_victim_way),
      .pair_valid_i  (mig_commit_victim_valid),
      .pair_tag_i    (mig_commit_victim_tag)
  );

  assign init_done_o = init_done;

  cm_locator_lookup #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_lookup (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .bankset_i                 (bankset_i),
      .init_done_i               (init_done),
      .parity_valid_i            (parity_valid),
      .parity_op_i               (parity_op),
      .parity_take_o             (parity_take),
      .parity_hold_free_i        (parity_hold_free),
      .parity_hold_o             (parity_hold),
      .replay_valid_i            (replay_valid),
      .replay_index_i            (replay_index),
      .replay_op_i               (replay_op),
      .replay_take_o             (replay_take),
      .migrate_valid_i           (migrate_valid),
      .migrate_op_i              (migrate_op),
      .migrate_take_o            (migrate_take),
      .migrate_refuse_i          (maint_walk_active || !migration_enable_i),
      .migrate_held_i            (decide_held),
      .migrate_busy_o            (migrate_busy),
      .request_valid_i           (request_valid),
      .request_op_i              (request_op),
      .request_take_o            (request_take),
      .maint_valid_i             (maint_op_valid),
      .maint_op_i                (maint_op),
      .maint_take_o              (maint_op_take),
      .table_write_i             (table_write),
      .table_read_o              (table_read),
      .table_read_set_o          (table_read_set),
      .table_valid_i             (table_valid),
      .table_tag_i               (table_tag),
      .table_parity_error_i      (table_parity_error),
      .mshr_valid_i              (mshr_valid),
      .mshr_line_i               (mshr_line),
      .mshr_victim_active_i      (mshr_victim_active),
      .mshr_victim_i             (mshr_victim),
      .slot_valid_i              (slot_valid),
      .slot_line_i               (slot_line),
      .maint_slot_valid_i        (maint_slot_valid),
      .maint_slot_line_i         (maint_slot_line),
      .mshr_bank_i               (mshr_bank),
      .mshr_choice_pending_i     (mshr_choice_pending),
      .victim_event_i            (victim_alloc && response_q.valid_line),
      .victim_event_addr_i       (response_q.addr),
      .victim_event_mshr_i       (response_q.mshr),
      .victim_report_i           (victim && response_q.valid_line),
      .victim_report_addr_i      (response_q.addr),
      .moving_active_i           (mig_moving_active),
      .moving_line_i             (mig_moving_line),
      .mig_victim_active_i       (mig_victim_active),
      .mig_victim_line_i         (mig_victim_line),
      .decide_valid_o            (decide_valid),
      .decide_slot_o             (decide_slot),
      .decide_taken_o            (decide_taken),
      .decide_line_o             (decide_line),
      .decide_bank_o             (decide_bank),
      .decide_way_o              (decide_way),
      .access_cancel_o           (access_cancel),
      .access_cancel_slot_o      (access_cancel_slot),
      .parity_busy_o             (parity_busy),
      .mshr_free_any_i           (mshr_free_any),
      .mshr_free_index_i         (mshr_free_index),
      .mshr_alloc_o              (mshr_alloc),
      .mshr_alloc_op_o           (mshr_alloc_op),
      .conflict_free_i           (conflict_free),
      .conflict_line_o           (conflict_line),
      .conflict_has_line_i       (conflict_has_line),
      .conflict_pool_waiting_i   (conflict_pool_waiting),
      .conflict_enqueue_o        (conflict_enqueue),
      .conflict_op_o             (conflict_op),
      .conflict_wait_o           (conflict_wait),
      .conflict_stay_o           (conflict_stay),
      .conflict_complete_o       (conflict_complete),
      .conflict_index_o          (conflict_index),
      .conflict_successor_waits_o(conflict_successor_waits),
      .conflict_successor_wait_o (conflict_successor_wait),
      .slot_free_i               (slot_free),
      .slot_index_i              (slot_index),
      .slot_start_o              (slot_start),
      .slot_start_line_o         (slot_start_line),
      .slot_start_bank_o         (slot_start_bank),
      .slot_start_way_o          (slot_start_way),
      .slot_start_clear_o        (slot_start_clear),
      .maint_slot_free_i         (maint_slot_free),
      .maint_slot_index_i        (maint_slot_index),
      .maint_start_o             (maint_start),
      .maint_none_o              (maint_none),
      .cmd_valid_o               (cmd_valid),
      .cmd_hdr_o                 (cmd_hdr),
      .cmd_target_o              (cmd_target),
      .cmd_ready_i               (cmd_ready),
      .ack_valid_o               (ack_valid),
      .ack_hdr_o                 (ack_hdr),
      .ack_ready_i               (ack_ready),
      .parity_fatal_valid_o      (parity_fatal_valid_o),
      .parity_fatal_addr_o       (parity_fatal_addr_o)
  );

  cm_locator_mshr #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .placement_static_i (placement_static_i),
      .free_any_o         (mshr_free_any),
      .free_index_o       (mshr_free_index),
      .free_count_o       (mshr_free_count),
      .alloc_i            (mshr_alloc),
      .alloc_op_i         (mshr_alloc_op),
      .valid_o            (mshr_valid),
      .line_o             (mshr_line),
      .victim_active_o    (mshr_victim_active),
      .victim_o           (mshr_victim),
      .bank_o             (mshr_bank),
      .choice_pending_o   (mshr_choice_pending),
      .blocked_i          (mshr_blocked),
      .fill_available_i   (fill_available),
      .fill_take_id_i     (fill_take_id),
      .read_open_i        (read_open),
      .read_valid_o       (read_take),
      .read_index_o       (read_index),
      .read_addr_o        (read_addr),
      .read_bank_o        (read_bank),
      .read_target_o      (read_target),
      .cmd_available_i    (cmd_available),
      .wb_available_i     (wb_miss_available),
      .issue_valid_o      (issue_valid),
      .issue_index_o      (issue_index),
      .issue_addr_o       (issue_addr),
      .issue_req_o        (issue_req),
      .issue_core_o       (issue_core),
      .issue_txn_o        (issue_txn),
      .issue_bank_o       (issue_bank),
      .issue_target_o     (issue_target),
      .issue_fill_o       (issue_fill),
      .issue_ready_i      (issue_ready),
      .victim_i           (victim_alloc),
      .victim_mshr_i      (response_q.mshr),
      .victim_valid_line_i(response_q.valid_line),
      .victim_clean_i     (victim_clean),
      .victim_addr_i      (response_q.addr),
      .victim_bank_i      (response_q.bank),
      .victim_done_i      (victim_done),
      .victim_done_mshr_i (response_q.mshr),
      .victim_done_dirty_i(response_q.dirty),
      .victim_done_clean_o(victim_done_clean),
      .fill_sent_i        (fill_sent),
      .fill_sent_mshr_i   (fill_sent_i.mshr),
      .free_event_o       (mshr_free_event),
      .victim_end_event_o (victim_end_event)
  );

  cm_locator_conflict #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_conflict (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .mshr_valid_i         (mshr_valid),
      .mshr_victim_active_i (mshr_victim_active),
      .mshr_free_count_i    (mshr_free_count),
      .parity_valid_i       (slot_valid),
      .mshr_free_event_i    (mshr_free_event),
      .victim_end_event_i   (victim_end_event),
      .parity_end_event_i   (parity_end_event),
      .maint_valid_i        (maint_slot_valid),
      .maint_end_event_i    (maint_end_event),
      .migration_active_i   (mig_migrating),
      .migration_end_event_i(mig_end_event),
      .lookup_line_i        (conflict_line),
      .has_line_o           (conflict_has_line),
      .free_count_o         (conflict_free),
      .pool_waiting_o       (conflict_pool_waiting),
      .enqueue_i            (conflict_enqueue),
      .enqueue_op_i         (conflict_op),
      .enqueue_wait_i       (conflict_wait),
      .replay_valid_o       (replay_valid),
      .replay_index_o       (replay_index),
      .replay_op_o          (replay_op),
      .replay_take_i        (replay_take),
      .stay_i               (conflict_stay),
      .complete_i           (conflict_complete),
      .result_index_i       (conflict_index),
      .stay_wait_i          (conflict_wait),
      .successor_waits_i    (conflict_successor_waits),
      .successor_wait_i     (conflict_successor_wait)
  );

  cm_locator_parity #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_parity (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .report_i             (parity_report),
      .report_addr_i        (response_q.addr),
      .report_bank_i        (response_q.bank),
      .report_way_i         (response_q.way),
      .op_valid_o           (parity_valid),
      .op_o                 (parity_op),
      .op_take_i            (parity_take),
      .hold_free_o          (parity_hold_free),
      .hold_i               (parity_hold),
      .hold_op_i            (conflict_op),
      .hold_wait_i          (conflict_wait),
      .mshr_valid_i         (mshr_valid),
      .mshr_victim_active_i (mshr_victim_active),
      .mshr_free_event_i    (mshr_free_event),
      .victim_end_event_i   (victim_end_event),
      .migration_active_i   (mig_migrating),
      .migration_end_event_i(mig_end_event),
      .maint_valid_i        (maint_slot_valid),
      .maint_end_event_i    (maint_end_event),
      .slot_free_o          (slot_free),
      .slot_index_o         (slot_index),
      .start_i              (slot_start),
      .start_line_i         (slot_start_line),
      .start_bank_i         (slot_start_bank),
      .start_way_i          (slot_start_way),
      .start_clear_i        (slot_start_clear),
      .slot_valid_o         (slot_valid),
      .slot_line_o          (slot_line),
      .done_i               (cmd_done && !mig_cmd_done_own && !maint_done_match),
      .done_addr_i          (response_q.addr),
      .done_way_i           (response_q.way),
      .end_event_o          (parity_end_event),
      .clear_o              (parity_clear),
      .clear_bank_o         (parity_clear_bank),
      .clear_set_o          (parity_clear_set),
      .clear_way_o          (parity_clear_way)
  );

  cm_locator_credits #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) u_credits (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .bankset_i           (bankset_i),
      .cmd_take_i          (cmd_take),
      .cmd_take_target_i   (cmd_take_target),
      .cmd_return_i        (credit_bank_cmd),
      .cmd_return_target_i (credit_target),
      .cmd_available_o     (cmd_available),
      .fill_take_i         (fill_take),
      .fill_take_target_i  (read_target),
      .fill_take_id_o      (fill_take_id),
      .fill_return_i       (credit_fill),
      .fill_return_target_i(credit_target),
      .fill_return_id_i    (response_q.fill),
      .fill_available_o    (fill_available),
      .wb_take_i           (wb_take),
      .wb_return_i         (wb_return),
      .wb_available_o      (wb_available),
      .wb_miss_available_o (wb_miss_available),
      .owed_add_i          (request_take),
      .owed_add_core_i     (request_op.core),
      .owed_valid_o        (owed_valid),
      .owed_core_o         (owed_core),
      .owed_sent_i         (owed_sent)
  );

  cm_locator_migration #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_migration (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bankset_i            (bankset_i),
      .start_valid_i        (mig_start_valid_i),
      .start_i              (mig_start_i),
      .start_ready_o        (mig_start_ready_o),
      .answer_valid_o       (mig_answer_valid_o),
      .answer_slot_o        (mig_answer_slot_o),
      .answer_taken_o       (mig_answer_taken_o),
      .locked_valid_i       (mig_locked_valid_i),
      .locked_slot_i        (mig_locked_slot_i),
      .locked_source_i      (mig_locked_source_i),
      .locked_victim_i      (mig_locked_victim_i),
      .cancel_o             (mig_cancel_o),
      .done_valid_o         (mig_done_valid_o),
      .done_slot_o          (mig_done_slot_o),
      .done_committed_o     (mig_done_committed_o),
      .read_slot_o          (mig_read_slot_o),
      .read_line_o          (mig_read_line_o),
      .read_beat_o          (mig_read_beat_o),
      .read_i               (mig_read_i),
      .op_valid_o           (migrate_valid),
      .op_o                 (migrate_op),
      .op_take_i            (migrate_take),
      .decide_valid_i       (decide_valid),
      .decide_slot_i        (decide_slot),
      .decide_taken_i       (decide_taken),
      .decide_line_i        (decide_line),
      .decide_bank_i        (decide_bank),
      .decide_way_i         (decide_way),
      .decide_held_o        (decide_held),
      .migrating_o          (mig_migrating),
      .moving_active_o      (mig_moving_active),
      .moving_line_o        (mig_moving_line),
      .victim_active_o      (mig_victim_active),
      .victim_line_o        (mig_victim_line),
      .end_event_o          (mig_end_event),
      .access_cancel_i      (access_cancel),
      .access_cancel_slot_i (access_cancel_slot),
      .parity_busy_i        (parity_busy),
      .mshr_valid_i         (mshr_valid),
      .mshr_line_i          (mshr_line),
      .mshr_victim_active_i (mshr_victim_active),
      .mshr_victim_i        (mshr_victim),
      .mshr_bank_i          (mshr_bank),
      .mshr_choice_pending_i(mshr_choice_pending),
      .mshr_blocked_o       (mshr_blocked),
      .parity_valid_i       (slot_valid),
      .parity_line_i        (slot_line),
      .victim_i             (victim),
      .answer_bank_i        (response_bank),
      .answer_addr_i        (response_q.addr),
      .answer_way_i         (response_q.way),
      .answer_valid_line_i  (response_q.valid_line),
      .answer_mshr_i        (response_q.mshr),
      .victim_own_o         (mig_victim_own),
      .cmd_done_i           (cmd_done),
      .cmd_done_own_o       (mig_cmd_done_own),
      .table_busy_i         (victim_alloc || parity_clear || maint_clear),
      .commit_o             (mig_commit),
      .commit_set_o         (mig_commit_set),
      .commit_moving_bank_o (mig_commit_moving_bank),
      .commit_moving_way_o  (mig_commit_moving_way),
      .commit_moving_tag_o  (mig_commit_moving_tag),
      .commit_victim_bank_o (mig_commit_victim_bank),
      .commit_victim_way_o  (mig_commit_victim_way),
      .commit_victim_valid_o(mig_commit_victim_valid),
      .commit_victim_tag_o  (mig_commit_victim_tag),
      .cmd_available_i      (cmd_available),
      .cmd_valid_o          (mig_cmd_valid),
      .cmd_flit_o           (mig_cmd_flit),
      .cmd_target_o         (mig_cmd_target),
      .cmd_credit_o         (mig_cmd_credit),
      .cmd_ready_i          (mig_cmd_ready)
  );

  cm_locator_cmd #(
      .NUM_CORES(NUM_CORES)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bankset_i        (bankset_i),
      .lookup_valid_i   (cmd_valid),
      .lookup_hdr_i     (cmd_hdr),
      .lookup_target_i  (cmd_target),
      .lookup_ready_o   (cmd_ready),
      .mig_valid_i      (mig_cmd_valid),
      .mig_flit_i       (mig_cmd_flit),
      .mig_target_i     (mig_cmd_target),
      .mig_credit_i     (mig_cmd_credit),
      .mig_ready_o      (mig_cmd_ready),
      .issue_valid_i    (issue_valid),
      .issue_index_i    (issue_index),
      .issue_addr_i     (issue_addr),
      .issue_req_i      (issue_req),
      .issue_core_i     (issue_core),
      .issue_txn_i      (issue_txn),
      .issue_bank_i     (issue_bank),
      .issue_target_i   (issue_target),
      .issue_fill_i     (issue_fill),
      .issue_ready_o    (issue_ready),
      .read_take_i      (read_take),
      .read_mshr_i      (read_index),
      .read_addr_i      (read_addr),
      .read_fill_i      (fill_take_id),
      .read_bank_i      (read_bank),
      .read_open_o      (read_open),
      .read_o           (miss_read_o),
      .ack_valid_i      (ack_valid),
      .ack_hdr_i        (ack_hdr),
      .ack_ready_o      (ack_ready),
      .owed_valid_i     (owed_valid),
      .owed_core_i      (owed_core),
      .owed_sent_o      (owed_sent),
      .maint_valid_i    (maint_msg_valid),
      .maint_hdr_i      (maint_msg_hdr),
      .maint_ready_o    (maint_msg_ready),
      .cmd_available_i  (cmd_available),
      .wb_available_i   (wb_available),
      .cmd_take_o       (cmd_take),
      .cmd_take_target_o(cmd_take_target),
      .fill_take_o      (fill_take),
      .wb_take_o        (wb_take),
      .ep_tx_valid_o    (ep_tx_valid_o),
      .ep_tx_flit_o     (ep_tx_flit_o),
      .ep_tx_ready_i    (ep_tx_ready_i)
  );

  cm_locator_maint #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_maint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bankset_i       (bankset_i),
      .request_i       (rx_maint),
      .request_addr_i  (rx_hdr.addr),
      .request_bank_i  (rx_hdr.bank),
      .request_way_i   (rx_hdr.way),
      .request_maint_i (rx_hdr.maint),
      .request_by_way_i(rx_hdr.valid_line),
      .request_walk_i  (rx_hdr.keep),
      .walk_hold_i     (migrate_busy || mig_migrating != '0),
      .walk_active_o   (maint_walk_active),
      .op_valid_o      (maint_op_valid),
      .op_o            (maint_op),
      .op_take_i       (maint_op_take),
      .none_i          (maint_none),
      .slot_free_o     (maint_slot_free),
      .slot_index_o    (maint_slot_index),
      .start_i         (maint_start),
      .start_line_i    (cmd_hdr.addr),
      .start_bank_i    (cmd_hdr.bank),
      .start_way_i     (cmd_hdr.way),
      .start_maint_i   (cmd_hdr.maint),
      .slot_valid_o    (maint_slot_valid),
      .slot_line_o     (maint_slot_line),
      .done_i          (cmd_done && !mig_cmd_done_own),
      .done_addr_i     (response_q.addr),
      .done_way_i      (response_q.way),
      .done_match_o    (maint_done_match),
      .end_event_o     (maint_end_event),
      .clear_o         (maint_clear),
      .clear_bank_o    (maint_clear_bank),
      .clear_set_o     (maint_clear_set),
      .clear_way_o     (maint_clear_way),
      .msg_valid_o     (maint_msg_valid),
      .msg_hdr_o       (maint_msg_hdr),
      .msg_ready_i     (maint_msg_ready)
  );

  `CM_ASSERT_INIT(
      locator_build_valid,
      (NUM_CORES == 4 || NUM_CORES == 8) && NUM_BANKSETS >= 2 && NUM_BANKSETS <= MAX_BANKSETS && BANK_KB >= 32)
  `CM_ASSERT(locator_bankset_valid, 32'(bankset_i) < NUM_BANKSETS)
  `CM_ASSERT_KNOWN(locator_rx_valid_known, ep_rx_valid_i)
  `CM_ASSERT_KNOWN(locator_tx_valid_known, ep_tx_valid_o)
  `CM_ASSERT(locator_rx_header_known, ep_rx_valid_i |-> !$isunknown(rx_hdr))
  `CM_ASSERT(locator_rx_class_ready, ep_rx_valid_i |-> ep_rx_ready_o[rx_hdr.cls])
  `CM_ASSERT(locator_response_always_ready, rx_enable_q |-> ep_rx_ready_o[CLASS_RSP])
  `CM_ASSERT(locator_input_credited, (rx_request && input_in_valid) |-> input_in_ready)
  `CM_ASSERT(locator_maint_bankset, (rx_maint && !rx_hdr.keep) |-> (addr_bankset(
                                    rx_hdr.addr, NUM_BANKSETS) == bankset_i))
  `CM_ASSERT_NEVER(locator_snoop_received, ep_rx_valid_i && rx_hdr.cls == CLASS_SNP)
  `CM_ASSERT(locator_request_op,
             (ep_rx_valid_i && rx_hdr.cls == CLASS_REQ) |-> (rx_request || rx_maint))
  `CM_ASSERT(locator_request_bankset, rx_request |-> (addr_bankset(rx_hdr.addr, NUM_BANKSETS
                                      ) == bankset_i))
  `CM_ASSERT(
      locator_response_op,
      response_valid_q |-> (response_q.op inside {OP_CREDIT, OP_VICTIM, OP_VICTIM_DONE, OP_PARITY_ERR, OP_CMD_DONE}))
  `CM_ASSERT(locator_credit_kind,
             (response_valid_q && response_q.op == OP_CREDIT) |-> (credit_bank_cmd || credit_fill))
  `CM_ASSERT(locator_credit_source,
             (credit_bank_cmd || credit_fill) |-> ((ep_is_yard(response_q.src
             ) && 32'(ep_owner_core(response_q.src)) < NUM_CORES && response_q.src == ep_yard(
             ep_owner_core(response_q.src), bankset_i)) || response_q.src == ep_hub(bankset_i)))
  `CM_ASSERT(locator_parity_report_bank, parity_report |-> (32'(response_q.bank) < BANKS))
  `CM_ASSERT_NEVER(
      locator_table_write_collision,
      (victim_alloc && parity_clear) || (victim_alloc && maint_clear) || (parity_clear && maint_clear))
  `CM_ASSERT_NEVER(locator_commit_collision,
                   mig_commit && (victim_alloc || parity_clear || maint_clear))

  // a repair holds no write-back credit, so its bank must not write back
  assign parity_repair_done = (parity_end_event != '0) && !parity_clear;

  `CM_ASSERT_NEVER(locator_repair_write_back, parity_repair_done && response_q.dirty)
  `CM_ASSERT_ONEHOT0(locator_wb_return_once, {wb_return_report, wb_return_victim_done,
                                              wb_return_maint, wb_return_parity})

endmodule
