`include "cm_assert.svh"

module cm_bank_decide
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned SUBBANKS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,
    input cm_subbank_t subbank_i,

    input cm_bank_pass_t pass_i,
    input cm_set_t       set_i,

    input cm_ways_t    way_valid_i,
    input cm_tag_t     way_tag_i         [WAYS],
    input cm_ways_t    way_parity_error_i,
    input cm_dir_row_t dir_row_i,

    input logic                                   line_match_i,
    input cm_entry_t                              line_tail_i,
    input logic                                   line_departs_i,
    input cm_ways_t                               locked_i,
    input cm_ways_t                               busy_i,
    input logic           [$clog2(ENTRIES+1)-1:0] free_count_i,
    input cm_entry_t                              free_index_i,
    input cm_bank_entry_t                         self_i,

    input logic               migration_enable_i,
    input logic         [1:0] yard_threshold_i,
    input logic         [1:0] hub_threshold_i,
    input cm_line_dir_t       install_i,

    output cm_ways_t plru_candidates_o,
    input  cm_way_t  plru_victim_i,

    output cm_bank_action_t action_o,
    output logic            accept_o,
    output logic            reject_o,

    output logic           write_o,
    output cm_entry_t      write_index_o,
    output cm_bank_entry_t write_entry_o,
    output logic           release_o,
    output logic           attach_o,

    output logic      job_start_o,
    output cm_entry_t job_index_o,
    output cm_job_t   job_o,

    output logic    touch_o,
    output cm_way_t touch_way_o,
    output logic    parity_detect_o,
    output cm_way_t parity_way_o,
    output logic    parity_clear_o,
    output cm_way_t parity_clear_way_o,
    output logic    fill_release_o,

    output logic    lock_o,
    output logic    unlock_o,
    output cm_way_t lock_way_o,
    output logic    install_take_o
);

  localparam int unsigned SET_SHIFT = (SUBBANKS > 1) ? SUBBANK_W : 0;
  localparam int unsigned TAG_W = tag_w(NUM_BANKSETS, BANK_KB);
  localparam int unsigned FREE_W = $clog2(ENTRIES + 1);
  localparam cm_sharers_t ALL_CORES = cm_sharers_t'((1 << NUM_CORES) - 1);

  // fenced cores
  cm_sharers_t fence_targets;

  assign fence_targets = (bank_i == cm_bank_t'(NUM_CORES)) ? ALL_CORES : core_bit(
      cm_core_t'(bank_i)
  );

  function automatic cm_dir_t dir_value(input cm_mesi_e state, input cm_sharers_t sharers,
                                        input logic dirty, input logic sticky,
                                        input logic [1:0] migration);
    cm_dir_t value;
    value.state = state;
    value.sharers = sharers;
    value.dirty = dirty;
    value.sticky = sticky;
    value.migration = migration;
    return value;
  endfunction

  function automatic cm_loc_msg_t victim_report(input cm_loc_msg_t base, input cm_way_t victim,
                                                input cm_laddr_t victim_addr, input logic valid,
                                                input cm_line_dir_t fields);
    cm_loc_msg_t message;
    message = base;
    message.op = OP_VICTIM;
    message.way = victim;
    message.valid_line = valid;
    if (valid) begin
      message.addr = victim_addr;
      message.state = fields.state;
      message.dirty = fields.dirty;
      message.sharers = fields.sharers;
    end
    return message;
  endfunction

  function automatic cm_way_t first_way(input cm_ways_t ways);
    cm_way_t found;
    found = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (ways[index]) begin
        found = cm_way_t'(index);
      end
    end
    return found;
  endfunction

  cm_bank_req_t request;
  logic         from_queue;
  logic         room;
  cm_tag_t      tag;
  cm_set_t      full_set;
  cm_sharers_t  self;
  cm_ways_t     tag_match;
  cm_ways_t     hit;
  cm_way_t      hit_way;
  logic         near_hit;
  logic         forward_hit;

  assign request = pass_i.req;
  assign from_queue = (pass_i.source != SOURCE_TABLE);
  assign room = (pass_i.source == SOURCE_NEAR) ? (free_count_i != '0) :
      (free_count_i >= FREE_W'(2));
  assign tag = addr_tag(request.addr, NUM_BANKSETS, BANK_KB);
  assign full_set = (set_i << SET_SHIFT) | cm_set_t'(subbank_i);
  assign self = core_bit(request.core);

  always_comb begin
    for (int unsigned index = 0; index < WAYS; index++) begin
      // A locked way may still hold the tag of a victim whose line is being refilled elsewhere,
      // so it never matches.
      tag_match[index] = way_valid_i[index] && !locked_i[index] &&
          way_tag_i[index][TAG_W-1:0] == tag[TAG_W-1:0];
    end
  end

  assign hit = tag_match & ~way_parity_error_i;
  assign hit_way = first_way(hit);
  assign near_hit = (hit != '0) && !locked_i[hit_way];
  assign forward_hit = hit[request.way] && !locked_i[request.way];

  // victim choice: an invalid way first, then pseudo-LRU, never a locked or busy way
  cm_ways_t candidates;
  cm_ways_t invalid_candidates;
  cm_way_t  victim_way;

  assign candidates = ~locked_i & ~busy_i & ~way_parity_error_i;
  assign invalid_candidates = candidates & ~way_valid_i;
  assign plru_candidates_o = candidates;
  assign victim_way = (invalid_candidates != '0) ? first_way(invalid_candidates) : plru_victim_i;

  // the way this pass works on and its directory fields
  cm_way_t     way;
  cm_dir_t     current;
  cm_sharers_t others;
  cm_sharers_t survivors;
  logic        own;

  always_comb begin
    way = (pass_i.step == STEP_REQUEST) ? hit_way : self_i.req.way;
    if (pass_i.step == STEP_REQUEST && request.op != OP_REQ_NEAR) begin
      way = request.way;
    end
  end

  assign current = dir_row_i[way];

  // directory of a cleaned line, with a downgraded owner kept only as a sharer
  logic    maint_clean;
  cm_dir_t cleaned;

  assign maint_clean = request.op == OP_MAINT_WAY && request.maint == MAINT_CLEAN;

  always_comb begin
    cleaned = current;
    cleaned.dirty = 1'b0;
    if (mesi_owned(current.state)) begin
      cleaned.sharers = current.sharers & self_i.keep;
      cleaned.state   = (cleaned.sharers != '0) ? MESI_S : MESI_I;
    end
  end
  assign own = current.sharers[request.core];
  assign others = current.sharers & ~self;
  assign survivors = others & self_i.keep;

  // migration counter and sticky shared bit of a served access
  logic           serve;
  logic           hub_bank;
  logic           policy_sticky;
  logic     [1:0] policy_count;
  logic           policy_candidate;
  cm_bank_t       policy_destination;

  assign hub_bank = (bank_i == cm_bank_t'(NUM_CORES));

  cm_bank_policy #(
      .NUM_CORES(NUM_CORES)
  ) u_policy (
      .bank_i          (bank_i),
      .core_i          (request.core),
      .req_i           (request.req),
      .sticky_i        (current.sticky),
      .count_i         (current.migration),
      .others_i        (others),
      .enable_i        (migration_enable_i),
      .yard_threshold_i(yard_threshold_i),
      .hub_threshold_i (hub_threshold_i),
      .sticky_o        (policy_sticky),
      .count_o         (policy_count),
      .candidate_o     (policy_candidate),
      .destination_o   (policy_destination)
  );

  always_comb begin
    cm_dir_t        dir;
    cm_sharers_t    remaining;
    logic           open_entry;
    cm_bank_entry_t entry;
    cm_mesi_e       grant;
    cm_laddr_t      victim_addr;
    cm_line_dir_t   victim_fields;
    logic           lock_fence;

    action_o = '0;
    action_o.set = set_i;
    action_o.dir_row = dir_row_i;
    action_o.core_hdr.op = OP_RSP_ACK;
    action_o.core_hdr.req = request.req;
    action_o.core_hdr.addr = request.addr;
    action_o.core_hdr.core = request.core;
    action_o.core_hdr.txn = request.txn;
    action_o.loc_msg.addr = request.addr;
    action_o.loc_msg.mshr = request.mshr;
    action_o.loc_msg.fill = request.fill;
    action_o.mem_addr = request.addr;
    action_o.mig_hdr.addr = request.addr;
    action_o.mig_hdr.way = request.way;
    action_o.mig_hdr.mshr = request.mshr;
    action_o.mig_hdr.bank = bank_i;
    accept_o = pass_i.valid;
    reject_o = 1'b0;
    write_o = 1'b0;
    write_index_o = from_queue ? free_index_i : pass_i.entry;
    release_o = 1'b0;
    attach_o = 1'b0;
    job_start_o = 1'b0;
    job_index_o = write_index_o;
    job_o = '0;
    touch_o = 1'b0;
    touch_way_o = '0;
    parity_detect_o = 1'b0;
    parity_way_o = first_way(way_parity_error_i);
    parity_clear_o = 1'b0;
    fill_release_o = 1'b0;
    lock_o = 1'b0;
    unlock_o = 1'b0;
    lock_way_o = way;
    install_take_o = 1'b0;
    serve = 1'b0;
    lock_fence = 1'b0;

    // entry written when the pass opens or continues a transaction
    entry = from_queue ? '0 : self_i;
    entry.valid = 1'b1;
    entry.req = from_queue ? request : self_i.req;
    if (from_queue) begin
      entry.victim_addr = request.addr;
    end
    open_entry = 1'b0;

    dir = current;
    remaining = '0;
    grant = MESI_I;
    victim_fields = '0;
    victim_addr = addr_join(way_tag_i[victim_way], full_set, bankset_i, NUM_BANKSETS, BANK_KB);

    case (pass_i.step)
      STEP_REQUEST: begin
        case (request.op)
          OP_REQ_NEAR, OP_REQ_FWD: begin
            if (request.op == OP_REQ_NEAR && way_parity_error_i != '0) begin
              parity_detect_o = 1'b1;
            end
            if (request.op == OP_REQ_FWD && way_parity_error_i[request.way] && !forward_hit) begin
              parity_detect_o = 1'b1;
              parity_way_o = request.way;
            end

            // A near probe never queues behind a command that will fence the line, because the
            // fence waits for this probe's answer.
            if ((request.op == OP_REQ_NEAR && (!near_hit || (from_queue && line_departs_i))) ||
                (request.op == OP_REQ_FWD && !forward_hit && !(from_queue && line_match_i))) begin
              action_o.core_push = 1'b1;
              action_o.core_hdr.op = (request.op == OP_REQ_NEAR) ? OP_RSP_MISS : OP_RSP_RETRY;
              release_o = !from_queue;
            end else if (from_queue && line_match_i) begin
              // same line as an open transaction: queue behind the youngest one
              entry.state = ENTRY_WAIT;
              entry.wait_on = line_tail_i;
              entry.pinned = 1'b0;
              open_entry = 1'b1;
              attach_o = 1'b1;
            end else begin
              action_o.way = way;
              touch_o = (request.req != REQ_WRITEBACK && request.req != REQ_EVICT);
              touch_way_o = way;
              entry.pinned = 1'b1;
              entry.req.way = way;
              case (request.req)
                REQ_READ_SHARED: begin
                  if (others != '0 && mesi_owned(dir.state)) begin
                    entry.state = ENTRY_SNOOP;
                    entry.step = STEP_GRANT;
                    open_entry = 1'b1;
                    job_start_o = 1'b1;
                    job_o.snoop = others;
                    job_o.downgrade = 1'b1;
                    job_o.owner = 1'b1;
                  end else begin
                    grant = (others == '0) ? MESI_E : MESI_S;
                    action_o.dir_row[way] = dir_value(grant, others | self, dir.dirty,
                                                      dir.sticky || others != '0, dir.migration);
                    action_o.core_push = 1'b1;
                    action_o.core_hdr.op = OP_RSP_DATA;
                    action_o.core_hdr.state = grant;
                    action_o.data_op = DATA_READ;
                    action_o.payload = PAYLOAD_RAM;
                  end
                end
                REQ_READ_UNIQUE, REQ_UPGRADE: begin
                  if (others != '0) begin
                    entry.state = ENTRY_SNOOP;
                    entry.step  = STEP_GRANT;
                    open_entry  = 1'b1;
                    job_start_o = 1'b1;
                    job_o.snoop = others;
                    job_o.owner = mesi_owned(dir.state);
                  end else begin
                    action_o.dir_row[way] =
                        dir_value(MESI_M, self, dir.dirty, dir.sticky, dir.migration);
                    action_o.core_push = 1'b1;
                    action_o.core_hdr.state = MESI_M;
                    if (request.req == REQ_READ_UNIQUE || !own) begin
                      action_o.core_hdr.op = OP_RSP_DATA;
                      action_o.data_op = DATA_READ;
                      action_o.payload = PAYLOAD_RAM;
                    end
                  end
                end
                REQ_WRITEBACK: begin
                  action_o.core_push = 1'b1;
                  if (own) begin
                    action_o.core_hdr.op = OP_RSP_PULL;
                    entry.state = ENTRY_PULL;
                    entry.step = STEP_PULL_WRITE;
                    open_entry = 1'b1;
                  end
                end
                default: begin
                  // evict; a stale one changes nothing
                  remaining = dir.sharers & ~self;
                  action_o.core_push = 1'b1;
                  if (own) begin
                    action_o.dir_row[way] = dir_value(
                      (dir.state == MESI_S && remaining != '0) ? MESI_S : MESI_I,
                      remaining,
                      dir.dirty,
                      dir.sticky,
                      dir.migration
                    );
                  end
                end
              endcase
              action_o.dir_write = (action_o.dir_row != dir_row_i);
              release_o = !from_queue && !open_entry;
              serve = !open_entry;
            end
          end

          OP_ALLOCATE: begin
            parity_detect_o = (way_parity_error_i != '0);
            if (candidates == '0) begin
              // set aside, because the command that frees a way may be queued behind it
              entry.state  = ENTRY_PARK;
              entry.step   = STEP_REQUEST;
              entry.pinned = 1'b0;
              open_entry   = 1'b1;
            end else begin
              dir = dir_row_i[victim_way];
              entry.req.way = victim_way;
              entry.pinned = 1'b1;
              entry.victim_valid = way_valid_i[victim_way];
              entry.victim_addr = way_valid_i[victim_way] ? victim_addr : request.addr;
              open_entry = 1'b1;
              action_o.loc_push = 1'b1;
              action_o.loc_msg.op = OP_VICTIM;
              action_o.loc_msg.addr = entry.victim_addr;
              action_o.loc_msg.way = victim_way;
              action_o.loc_msg.valid_line = way_valid_i[victim_way];
              action_o.loc_msg.state = way_valid_i[victim_way] ? dir.state : MESI_I;
              action_o.loc_msg.dirty = way_valid_i[victim_way] && dir.dirty;
              action_o.loc_msg.sharers = way_valid_i[victim_way] ? dir.sharers : '0;
              // a parked Allocate gave its command credit back when it parked
              if (from_queue) begin
                action_o.loc_msg.credit = CREDIT_BANK_CMD;
              end
              if (way_valid_i[victim_way]) begin
                // fence the near probers, then take the line back from every L1
                entry.state = ENTRY_SNOOP;
                entry.step  = STEP_WRITEBACK;
                job_start_o = 1'b1;
                job_o.fence = fence_targets;
                job_o.snoop = (dir.state == MESI_I) ? '0 : dir.sharers;
                job_o.owner = mesi_owned(dir.state);
              end else begin
                entry.state = ENTRY_FILL;
                entry.step  = STEP_INSTALL;
              end
            end
          end

          OP_PARITY_EVICT: begin
            if (from_queue && line_match_i) begin
              entry.state = ENTRY_WAIT;
              entry.wait_on = line_tail_i;
              open_entry = 1'b1;
              attach_o = 1'b1;
            end else if (!request.valid_line) begin
              // repair of an empty way, rewritten only while its tag still fails parity
              action_o.way = request.way;
              if (way_parity_error_i[request.way]) begin
                action_o.tag_write = 1'b1;
                action_o.tag_repair = 1'b1;
                action_o.dir_row[request.way] = '0;
                action_o.dir_write = 1'b1;
              end
              action_o.loc_push = 1'b1;
              action_o.loc_msg.op = OP_CMD_DONE;
              action_o.loc_msg.way = request.way;
              parity_clear_o = 1'b1;
              release_o = !from_queue;
            end else begin
              // fence the near probers, then invalidate every core in order because the sharer
              // vector cannot be trusted
              entry.state = ENTRY_SNOOP;
              entry.step = STEP_WRITEBACK;
              entry.pinned = 1'b1;
              open_entry = 1'b1;
              job_start_o = 1'b1;
              job_o.fence = fence_targets;
              job_o.ordered = ALL_CORES;
              action_o.core_push = 1'b1;
              action_o.core_hdr.op = OP_INV_ORDERED;
              action_o.core_hdr.targets = ALL_CORES;
            end
          end

          OP_MAINT_WAY: begin
            if (from_queue && line_match_i) begin
              entry.state = ENTRY_WAIT;
              entry.wait_on = line_tail_i;
              open_entry = 1'b1;
              attach_o = 1'b1;
            end else begin
              entry.pinned = 1'b1;
              remaining = (dir.state == MESI_I) ? '0 : dir.sharers;
              if (!forward_hit || (request.maint == MAINT_CLEAN && !dir.dirty && !mesi_owned(
                      dir.state
                  ))) begin
                action_o.way = request.way;
                action_o.loc_push = 1'b1;
                action_o.loc_msg.op = OP_CMD_DONE;
                action_o.loc_msg.way = request.way;
                release_o = !from_queue;
              end else if (request.maint == MAINT_CLEAN && mesi_owned(dir.state)) begin
                // the owner drops to S and returns its dirty data
                entry.state = ENTRY_SNOOP;
                entry.step = STEP_WRITEBACK;
                open_entry = 1'b1;
                job_start_o = 1'b1;
                job_o.snoop = dir.sharers;
                job_o.downgrade = 1'b1;
                job_o.owner = 1'b1;
              end else if (request.maint == MAINT_CLEAN) begin
                entry.state = ENTRY_READY;
                entry.step  = STEP_WRITEBACK;
                open_entry  = 1'b1;
              end else begin
                // fence the near probers, then take the line back from every L1
                entry.state = ENTRY_SNOOP;
                entry.step  = STEP_WRITEBACK;
                open_entry  = 1'b1;
                job_start_o = 1'b1;
                job_o.fence = fence_targets;
                job_o.snoop = remaining;
                job_o.owner = mesi_owned(dir.state);
              end
            end
          end

          OP_LOCK: begin
            if (from_queue && line_match_i) begin
              entry.state = ENTRY_WAIT;
              entry.wait_on = line_tail_i;
              open_entry = 1'b1;
              attach_o = 1'b1;
            end else if (hit[request.way]) begin
              // the line stops being a copy here, and near probes already sent are flushed
              lock_o = 1'b1;
              lock_way_o = request.way;
              lock_fence = 1'b1;
            end else begin
              action_o.mig_push = 1'b1;
              action_o.mig_hdr.op = OP_NACK;
              release_o = !from_queue;
            end
          end

          OP_LOCK_VICTIM: begin
            parity_detect_o = (way_parity_error_i != '0);
            if (candidates == '0) begin
              // Never wait for a way, because the migration that holds it may wait for this one.
              action_o.mig_push = 1'b1;
              action_o.mig_hdr.op = OP_NACK;
              action_o.mig_hdr.way = '0;
              release_o = !from_queue;
            end else begin
              dir = dir_row_i[victim_way];
              victim_fields.state = dir.state;
              victim_fields.sharers = dir.sharers;
              victim_fields.dirty = dir.dirty;
              lock_o = 1'b1;
              lock_way_o = victim_way;
              action_o.loc_push = 1'b1;
              action_o.loc_msg = victim_report(action_o.loc_msg, victim_way, victim_addr,
                                               way_valid_i[victim_way], victim_fields);
              action_o.loc_msg.credit = CREDIT_BANK_CMD;
              if (way_valid_i[victim_way]) begin
                entry.victim_addr = victim_addr;
                lock_fence = 1'b1;
              end else begin
                action_o.mig_push = 1'b1;
                action_o.mig_hdr.op = OP_LOCK_DATA;
                action_o.mig_hdr.way = victim_way;
                release_o = !from_queue;
              end
            end
          end

          OP_INSTALL: begin
            unlock_o = 1'b1;
            install_take_o = 1'b1;
            action_o.way = way;
            action_o.tag_write = 1'b1;
            action_o.tag_valid = 1'b1;
            action_o.tag = tag;
            action_o.dir_row[way] =
                dir_value(install_i.state, install_i.sharers, install_i.dirty, hub_bank, 2'd0);
            action_o.dir_write = 1'b1;
            action_o.data_op = DATA_WRITE;
            action_o.payload = PAYLOAD_INSTALL;
            action_o.loc_push = 1'b1;
            action_o.loc_msg.op = OP_CMD_DONE;
            action_o.loc_msg.way = way;
            touch_o = 1'b1;
            touch_way_o = way;
          end

          OP_RELEASE, OP_UNLOCK: begin
            // an Unlock leaves tag, data and directory as they were when the way was locked
            unlock_o = 1'b1;
            action_o.way = way;
            if (request.op == OP_RELEASE) begin
              action_o.tag_write = 1'b1;
              action_o.dir_row[way] = '0;
              action_o.dir_write = 1'b1;
            end
            action_o.loc_push = 1'b1;
            action_o.loc_msg.op = OP_CMD_DONE;
            action_o.loc_msg.way = way;
          end

          default: begin
          end
        endcase
      end

      STEP_GRANT: begin
        // the snoop answers decided which other copies survive
        serve = 1'b1;
        action_o.way = way;
        action_o.core_push = 1'b1;
        release_o = 1'b1;
        if (request.req == REQ_READ_SHARED) begin
          grant = MESI_S;
          action_o.dir_row[way] = dir_value(MESI_S, survivors | self,
                                            dir.dirty || self_i.data_returned, 1'b1, dir.migration);
        end else begin
          grant = MESI_M;
          action_o.dir_row[way] =
              dir_value(MESI_M, self, dir.dirty || self_i.data_returned, 1'b1, dir.migration);
        end
        action_o.dir_write = 1'b1;
        action_o.core_hdr.state = grant;
        if (request.req == REQ_UPGRADE && own) begin
          action_o.core_hdr.op = OP_RSP_ACK;
        end else begin
          action_o.core_hdr.op = OP_RSP_DATA;
        end
        if (self_i.data_returned) begin
          action_o.data_op = DATA_WRITE;
          action_o.payload = PAYLOAD_LINE;
        end else if (action_o.core_hdr.op == OP_RSP_DATA) begin
          action_o.data_op = DATA_READ;
          action_o.payload = PAYLOAD_RAM;
        end
      end

      STEP_PULL_WRITE: begin
        serve = 1'b1;
        remaining = dir.sharers & ~self;
        action_o.way = way;
        action_o.dir_row[way] = dir_value(
          (dir.state == MESI_S && remaining != '0) ? MESI_S : MESI_I,
          remaining,
          1'b1,
          dir.sticky,
          dir.migration
        );
        action_o.dir_write = 1'b1;
        action_o.data_op = DATA_WRITE;
        action_o.payload = PAYLOAD_LINE;
        action_o.core_push = 1'b1;
        release_o = 1'b1;
      end

      STEP_WRITEBACK: begin
        action_o.way = way;
        action_o.mem_addr = self_i.victim_addr;
        if (self_i.data_returned) begin
          action_o.mem_push = 1'b1;
          action_o.payload  = PAYLOAD_LINE;
          // a cleaned line stays, so it takes the returned data too
          if (maint_clean) begin
            action_o.data_op = DATA_WRITE;
          end
        end else if (dir.dirty) begin
          action_o.mem_push = 1'b1;
          action_o.data_op  = DATA_READ;
          action_o.payload  = PAYLOAD_RAM;
        end

        if (action_o.mem_push) begin
          entry.state = ENTRY_WBACK;
          entry.step  = (request.op == OP_ALLOCATE) ? STEP_VICTIM_DONE : STEP_CMD_DONE;
          open_entry  = 1'b1;
        end else if (request.op == OP_ALLOCATE) begin
          action_o.loc_push = 1'b1;
          action_o.loc_msg.op = OP_VICTIM_DONE;
          action_o.loc_msg.addr = self_i.victim_addr;
          action_o.loc_msg.way = way;
          entry.state = ENTRY_FILL;
          entry.step = STEP_INSTALL;
          open_entry = 1'b1;
        end else begin
          // maintenance or parity eviction with nothing to write
          action_o.tag_write = !maint_clean;
          action_o.dir_row[way] = cleaned;
          action_o.dir_write = maint_clean;
          action_o.loc_push = 1'b1;
          action_o.loc_msg.op = OP_CMD_DONE;
          action_o.loc_msg.way = way;
          parity_clear_o = (request.op == OP_PARITY_EVICT);
          release_o = 1'b1;
        end
      end

      STEP_VICTIM_DONE: begin
        action_o.loc_push = 1'b1;
        action_o.loc_msg.op = OP_VICTIM_DONE;
        action_o.loc_msg.addr = self_i.victim_addr;
        action_o.loc_msg.way = way;
        action_o.loc_msg.dirty = 1'b1;
        entry.state = ENTRY_FILL;
        entry.step = STEP_INSTALL;
        open_entry = 1'b1;
      end

      STEP_INSTALL: begin
        // the requester already has the line from the forwarded fill beats
        action_o.way = way;
        action_o.tag_write = 1'b1;
        action_o.tag_valid = 1'b1;
        action_o.tag = tag;
        action_o.dir_row[way] = dir_value(request.grant, self, 1'b0, 1'b0, 2'd0);
        action_o.dir_write = 1'b1;
        action_o.data_op = DATA_WRITE;
        action_o.payload = PAYLOAD_FILL;
        action_o.loc_push = 1'b1;
        action_o.loc_msg.op = OP_CREDIT;
        action_o.loc_msg.credit = CREDIT_FILL;
        touch_o = 1'b1;
        touch_way_o = way;
        fill_release_o = 1'b1;
        release_o = 1'b1;
      end

      STEP_LOCK_DATA: begin
        // fence answered, so the locked line leaves with its directory fields
        action_o.way = way;
        action_o.data_op = DATA_READ;
        action_o.payload = PAYLOAD_RAM;
        action_o.mig_push = 1'b1;
        action_o.mig_hdr.op = OP_LOCK_DATA;
        action_o.mig_hdr.addr = self_i.victim_addr;
        action_o.mig_hdr.valid_line = 1'b1;
        action_o.mig_hdr.state = current.state;
        action_o.mig_hdr.sharers = current.sharers;
        action_o.mig_hdr.dirty = current.dirty;
        release_o = 1'b1;
      end

      default: begin
        // parity eviction or maintenance after its write-back
        action_o.way = way;
        action_o.loc_push = 1'b1;
        action_o.loc_msg.op = OP_CMD_DONE;
        action_o.loc_msg.way = way;
        action_o.loc_msg.dirty = 1'b1;
        if (maint_clean) begin
          action_o.dir_row[way] = cleaned;
          action_o.dir_write = 1'b1;
        end else begin
          action_o.tag_write = 1'b1;
        end
        parity_clear_o = (request.op == OP_PARITY_EVICT);
        release_o = 1'b1;
      end
    endcase

    // a locked valid line is fenced before its data leaves
    if (lock_fence) begin
      entry.req.way = lock_way_o;
      entry.pinned = 1'b1;
      entry.victim_valid = 1'b1;
      entry.state = ENTRY_SNOOP;
      entry.step = STEP_LOCK_DATA;
      open_entry = 1'b1;
      job_start_o = 1'b1;
      job_o.fence = fence_targets;
    end

    if (serve) begin
      action_o.dir_row[way].sticky = policy_sticky;
      action_o.dir_row[way].migration = policy_count;
      action_o.dir_write = action_o.dir_write || (action_o.dir_row != dir_row_i);
      if (policy_candidate) begin
        action_o.mig_push = 1'b1;
        action_o.mig_hdr.op = OP_CANDIDATE;
        action_o.mig_hdr.way = way;
        action_o.mig_hdr.mshr = '0;
        action_o.mig_hdr.bank = policy_destination;
      end
    end

    // a new transaction needs a free entry, and the last one is kept for near probes
    if (open_entry && from_queue && !room) begin
      reject_o = 1'b1;
    end

    if (reject_o) begin
      accept_o = 1'b0;
      attach_o = 1'b0;
      job_start_o = 1'b0;
      touch_o = 1'b0;
      open_entry = 1'b0;
      action_o.core_push = 1'b0;
      action_o.loc_push = 1'b0;
      action_o.mig_push = 1'b0;
      action_o.dir_write = 1'b0;
      action_o.data_op = DATA_NONE;
      lock_o = 1'b0;
      unlock_o = 1'b0;
      install_take_o = 1'b0;
    end

    job_o.addr = entry.victim_addr;
    if (job_start_o) begin
      entry.keep = '0;
      entry.data_returned = 1'b0;
    end

    write_o = pass_i.valid && open_entry;
    write_entry_o = entry;
    release_o = pass_i.valid && release_o;
    action_o.valid = pass_i.valid && accept_o;
    accept_o = pass_i.valid && accept_o;
    job_start_o = pass_i.valid && job_start_o;
    touch_o = pass_i.valid && touch_o;
    attach_o = pass_i.valid && attach_o;
    parity_detect_o = pass_i.valid && parity_detect_o;
    parity_clear_o = pass_i.valid && parity_clear_o;
    fill_release_o = pass_i.valid && fill_release_o;
    lock_o = pass_i.valid && lock_o;
    unlock_o = pass_i.valid && unlock_o;
    install_take_o = pass_i.valid && install_take_o;
    reject_o = pass_i.valid && reject_o;
  end

  // invariants
  cm_mesi_e    written_state;
  cm_sharers_t written_sharers;
  logic        owner_written;
  logic        m_granted;
  logic        allocating;
  logic        granting_unique;
  logic        choosing_victim;
  logic        migration_release;
  logic        refusing_victim;
  logic        departure;
  logic        installing;
  logic        parity_writeback;

  assign parity_clear_way_o = way;

  assign departure = job_start_o && pass_i.step == STEP_REQUEST &&
      (request.op == OP_ALLOCATE || request.op == OP_PARITY_EVICT);
  assign written_state = action_o.dir_row[action_o.way].state;
  assign written_sharers = action_o.dir_row[action_o.way].sharers;
  assign owner_written = action_o.valid && action_o.dir_write && mesi_owned(written_state);
  assign m_granted = action_o.valid && action_o.core_push && action_o.core_hdr.state == MESI_M;
  assign allocating = pass_i.valid && pass_i.step == STEP_REQUEST && request.op == OP_ALLOCATE;
  assign granting_unique = pass_i.valid && pass_i.step == STEP_GRANT &&
      request.req != REQ_READ_SHARED;
  assign choosing_victim = pass_i.valid && pass_i.step == STEP_REQUEST &&
      (request.op == OP_ALLOCATE || request.op == OP_LOCK_VICTIM) && candidates != '0;
  assign refusing_victim = pass_i.valid && pass_i.step == STEP_REQUEST &&
      request.op == OP_LOCK_VICTIM && candidates == '0;
  assign installing = pass_i.valid && pass_i.step == STEP_INSTALL;
  assign migration_release = pass_i.valid && pass_i.step == STEP_REQUEST &&
      (request.op == OP_INSTALL || request.op == OP_RELEASE || request.op == OP_UNLOCK);
  assign parity_writeback = action_o.valid && pass_i.step == STEP_WRITEBACK &&
      request.op == OP_PARITY_EVICT;

  `CM_ASSERT(decide_fence_targets, fence_targets != '0)
  `CM_ASSERT(decide_departure_fenced, departure |-> job_o.fence == fence_targets)
  `CM_ASSERT(decide_one_copy_per_set, pass_i.valid |-> $onehot0(tag_match))
  `CM_ASSERT(decide_single_owner, owner_written |-> $onehot(written_sharers))
  `CM_ASSERT(decide_no_m_with_sharers, m_granted |-> written_sharers == self)
  `CM_ASSERT(decide_victim_unlocked,
             choosing_victim && accept_o |-> !locked_i[victim_way] && !busy_i[victim_way])
  `CM_ASSERT_NEVER(decide_locked_hit, pass_i.valid && serve && locked_i[way])
  `CM_ASSERT(decide_release_locked,
             migration_release |-> locked_i[request.way] && !busy_i[request.way])
  `CM_ASSERT(decide_release_from_queue, migration_release |-> from_queue && accept_o)
  `CM_ASSERT_NEVER(decide_lock_unlocked_line,
                   lock_o && (locked_i[lock_way_o] || busy_i[lock_way_o]))
  `CM_COVER(decide_allocate_parked, allocating && accept_o && candidates == '0)
  `CM_COVER(decide_lock_victim_nack, refusing_victim && accept_o)
  `CM_ASSERT(decide_allocate_absent, allocating |-> hit == '0)
  `CM_ASSERT(
      decide_install_grant,
      installing |-> (request.req == REQ_READ_SHARED ? request.grant == MESI_E : request.grant == MESI_M))
  `CM_ASSERT_NEVER(
      decide_report_credit_from_table,
      action_o.valid && action_o.loc_push && action_o.loc_msg.op == OP_VICTIM && action_o.loc_msg.credit == CREDIT_BANK_CMD && !from_queue)
  `CM_ASSERT(decide_grant_no_survivor, granting_unique |-> survivors == '0)
  `CM_ASSERT(decide_parity_writes_owed_data,
             parity_writeback |-> action_o.mem_push == (self_i.data_returned || current.dirty))
  `CM_ASSERT(
      decide_parity_writes_line_data,
      parity_writeback && action_o.mem_push |-> (self_i.data_returned ? action_o.payload == PAYLOAD_LINE : action_o.payload == PAYLOAD_RAM))
  `CM_COVER(decide_parity_evicts_clean, parity_writeback && !action_o.mem_push)
  `CM_COVER(decide_parity_evicts_dirty_row,
            parity_writeback && action_o.mem_push && !self_i.data_returned)
  `CM_ASSERT_NEVER(decide_reject_from_table, reject_o && !from_queue)

endmodule
