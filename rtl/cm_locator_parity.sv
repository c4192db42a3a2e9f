`include "cm_assert.svh"

module cm_locator_parity
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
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

    // eviction slots
    output logic                            slot_free_o,
    output cm_loc_slot_t                    slot_index_o,
    input  logic                            start_i,
    input  cm_laddr_t                       start_line_i,
    input  cm_bank_t                        start_bank_i,
    input  cm_way_t                         start_way_i,
    output logic         [PARITY_SLOTS-1:0] slot_valid_o,
    output cm_laddr_t                       slot_line_o [PARITY_SLOTS],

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

  // A report that finds the queue full is dropped. The bank reports the way again on its next
  // access, because the flipped tag stays until the way is evicted.
  always_comb begin
    report_op = '0;
    report_op.kind = LOC_OP_PARITY;
    report_op.addr = report_addr_i;
    report_op.bank = report_bank_i;
    report_op.way = report_way_i;
  end

  cm_fifo #(
      .T    (cm_loc_op_t),
      .DEPTH(PARITY_QUEUE_DEPTH)
  ) u_report_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (report_i),
      .in_ready_o (report_ready),
      .in_data_i  (report_op),
      .out_valid_o(op_valid_o),
      .out_ready_i(op_take_i),
      .out_data_o (op_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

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
      .start_clear_i(1'b1),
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
  `CM_ASSERT(parity_done_matches, done_i |-> (end_event_o != '0))
  `CM_COVER(parity_report_dropped, report_i && !report_ready)

endmodule
