`include "cm_assert.svh"

module cm_locator_parity
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    parameter  int unsigned NUM_MSHRS    = 16,
    localparam int unsigned SET_W        = set_w(BANK_KB)
) (
    input logic clk_i,
    input logic rst_ni,

    // reports from banks
    input logic      report_i,
    input cm_laddr_t report_addr_i,
    input cm_bank_t  report_bank_i,
    input cm_way_t   report_way_i,

    // reports into the lookup pipeline
    output logic       op_valid_o,
    output cm_loc_op_t op_o,
    input  logic       op_take_i,

    // reports held until the transient state of their line ends
    output logic                           hold_free_o,
    input  logic                           hold_i,
    input  cm_loc_op_t                     hold_op_i,
    input  cm_loc_wait_t                   hold_wait_i,
    input  logic         [  NUM_MSHRS-1:0] mshr_valid_i,
    input  logic         [  NUM_MSHRS-1:0] mshr_victim_active_i,
    input  logic         [  NUM_MSHRS-1:0] mshr_free_event_i,
    input  logic         [  NUM_MSHRS-1:0] victim_end_event_i,
    input  cm_mig_mask_t                   migration_active_i,
    input  cm_mig_mask_t                   migration_end_event_i,
    input  logic         [MAINT_SLOTS-1:0] maint_valid_i,
    input  logic         [MAINT_SLOTS-1:0] maint_end_event_i,

    // eviction slots
    output logic                            slot_free_o,
    output cm_loc_slot_t                    slot_index_o,
    input  logic                            start_i,
    input  cm_laddr_t                       start_line_i,
    input  cm_bank_t                        start_bank_i,
    input  cm_way_t                         start_way_i,
    input  logic                            start_clear_i,
    output logic         [PARITY_SLOTS-1:0] slot_valid_o,
    output cm_laddr_t                       slot_line_o  [PARITY_SLOTS],

    // eviction done at the bank
    input  logic                         done_i,
    input  cm_laddr_t                    done_addr_i,
    input  cm_way_t                      done_way_i,
    output logic      [PARITY_SLOTS-1:0] end_event_o,
    output logic                         clear_o,
    output cm_bank_t                     clear_bank_o,
    output logic      [       SET_W-1:0] clear_set_o,
    output cm_way_t                      clear_way_o
);

  logic       report_ready;
  cm_loc_op_t report_op;

  // One entry for every bank and hub sub-bank, each of which has one report outstanding until
  // the eviction or repair of its way, so the queue never overflows.
  localparam int unsigned REPORT_DEPTH = loc_targets(NUM_CORES);

  // An empty way in error is repaired under an address made of its bank and way in place of the
  // tag, so that a second report of the way finds the repair transient. The low bits of the
  // address keep it in this bankset when three banksets select by the address modulo 3.
  function automatic cm_laddr_t repair_line(input cm_laddr_t report, input cm_bank_t bank,
                                            input cm_way_t way);
    cm_laddr_t                   line;
    cm_bankset_t                 bankset;
    logic        [MAX_TAG_W-1:0] tag;
    logic        [MAX_SET_W-1:0] set;
    logic        [          3:0] residue;
    bankset = addr_bankset(report, NUM_BANKSETS);
    tag = MAX_TAG_W'({bank, way, 2'b00});
    set = addr_set(report, NUM_BANKSETS, BANK_KB);
    line = addr_join(tag, set, bankset, NUM_BANKSETS, BANK_KB);
    if (NUM_BANKSETS == 3) begin
      residue = {bankset[1:0], mod3(line)};
      case (residue)
        4'b00_01, 4'b01_10, 4'b10_00: line[1:0] = 2'd2;
        4'b00_10, 4'b01_00, 4'b10_01: line[1:0] = 2'd1;
        default: line[1:0] = 2'd0;
      endcase
    end
    return line;
  endfunction

  always_comb begin
    report_op = '0;
    report_op.kind = LOC_OP_PARITY;
    report_op.addr = repair_line(report_addr_i, report_bank_i, report_way_i);
    report_op.bank = report_bank_i;
    report_op.way = report_way_i;
  end

  logic       queue_valid;
  cm_loc_op_t queue_op;
  logic       queue_take;

  cm_fifo #(
      .T    (cm_loc_op_t),
      .DEPTH(REPORT_DEPTH)
  ) u_report_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (report_i),
      .in_ready_o (report_ready),
      .in_data_i  (report_op),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_take),
      .out_data_o (queue_op),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // held reports
  localparam int unsigned MSHR_INDEX_W = $clog2(NUM_MSHRS);

  typedef logic [MSHR_INDEX_W-1:0] mshr_index_t;
  typedef logic [PARITY_HOLDS-1:0] hold_mask_t;

  hold_mask_t   held_q;
  hold_mask_t   held_d;
  hold_mask_t   waiting_q;
  hold_mask_t   waiting_d;
  hold_mask_t   wait_over;
  logic         hold_empty;
  cm_loc_op_t   held_op_q  [PARITY_HOLDS];
  cm_loc_wait_t held_wait_q[PARITY_HOLDS];
  logic         held_ready;
  cm_loc_slot_t held_index;
  cm_loc_slot_t hold_index;

  always_comb begin
    for (int unsigned hold = 0; hold < PARITY_HOLDS; hold++) begin
      case (held_wait_q[hold].kind)
        WAIT_MSHR_LINE: begin
          wait_over[hold] = !mshr_valid_i[mshr_index_t'(held_wait_q[hold].index)] ||
                            mshr_free_event_i[mshr_index_t'(held_wait_q[hold].index)];
        end
        WAIT_MSHR_VICTIM: begin
          wait_over[hold] = !mshr_victim_active_i[mshr_index_t'(held_wait_q[hold].index)] ||
                            victim_end_event_i[mshr_index_t'(held_wait_q[hold].index)];
        end
        WAIT_MIGRATION: begin
          wait_over[hold] = !migration_active_i[cm_mig_slot_t'(held_wait_q[hold].index)] ||
                            migration_end_event_i[cm_mig_slot_t'(held_wait_q[hold].index)];
        end
        WAIT_MAINT: begin
          wait_over[hold] = !maint_valid_i[cm_loc_maint_slot_t'(held_wait_q[hold].index)] ||
                            maint_end_event_i[cm_loc_maint_slot_t'(held_wait_q[hold].index)];
        end
        default: begin
          wait_over[hold] = 1'b1;
        end
      endcase
    end
  end

  always_comb begin
    held_ready = 1'b0;
    held_index = '0;
    hold_empty = 1'b0;
    hold_index = '0;
    for (int unsigned hold = PARITY_HOLDS; hold > 0; hold--) begin
      if (held_q[hold-1] && !waiting_q[hold-1]) begin
        held_ready = 1'b1;
        held_index = cm_loc_slot_t'(hold - 1);
      end
      if (!held_q[hold-1]) begin
        hold_empty = 1'b1;
        hold_index = cm_loc_slot_t'(hold - 1);
      end
    end
  end

  // A held report leaves its hold when it is taken, and only one report is in the lookup at a
  // time, so it finds that hold free if it must wait again. Requiring another free hold would
  // stop every report once all holds are taken.
  assign hold_free_o = hold_empty || held_ready;

  // a report whose wait is over goes ahead of new reports
  assign op_valid_o = held_ready || queue_valid;
  assign op_o = held_ready ? held_op_q[held_index] : queue_op;
  assign queue_take = op_take_i && !held_ready;

  always_comb begin
    held_d = held_q;
    waiting_d = waiting_q & ~wait_over;
    if (op_take_i && held_ready) begin
      held_d[held_index] = 1'b0;
    end
    if (hold_i) begin
      held_d[hold_index] = 1'b1;
      waiting_d[hold_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      waiting_q <= '0;
    end else begin
      held_q <= held_d;
      waiting_q <= waiting_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_i) begin
      held_op_q[hold_index]   <= hold_op_i;
      held_wait_q[hold_index] <= hold_wait_i;
    end
  end

  // slots
  cm_locator_slots #(
      .SLOTS       (PARITY_SLOTS),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_o       (slot_free_o),
      .free_index_o (slot_index_o),
      .start_i      (start_i),
      .start_line_i (start_line_i),
      .start_bank_i (start_bank_i),
      .start_way_i  (start_way_i),
      .start_clear_i(start_clear_i),
      .valid_o      (slot_valid_o),
      .line_o       (slot_line_o),
      .done_i       (done_i),
      .done_addr_i  (done_addr_i),
      .done_way_i   (done_way_i),
      .end_event_o  (end_event_o),
      .clear_o      (clear_o),
      .clear_bank_o (clear_bank_o),
      .clear_set_o  (clear_set_o),
      .clear_way_o  (clear_way_o)
  );

  `CM_ASSERT_KNOWN(parity_control_known, {report_i, op_take_i, start_i, done_i})
  `CM_ASSERT(parity_repair_in_bankset, report_i |-> addr_bankset(report_op.addr, NUM_BANKSETS
                                       ) == addr_bankset(report_addr_i, NUM_BANKSETS))
  `CM_ASSERT(parity_done_matches, done_i |-> (end_event_o != '0))
  `CM_ASSERT_NEVER(parity_report_dropped, report_i && !report_ready)
  `CM_ASSERT_NEVER(parity_hold_without_room, hold_i && !hold_empty)
  `CM_ASSERT(
      parity_hold_waits_for_miss,
      hold_i |-> hold_wait_i.kind inside {WAIT_MSHR_LINE, WAIT_MSHR_VICTIM, WAIT_MIGRATION, WAIT_MAINT})
  `CM_COVER(parity_held_report_evicts, op_take_i && held_ready)
  `CM_COVER(parity_taken_from_full_holds, op_take_i && held_ready && held_q == '1)

endmodule
