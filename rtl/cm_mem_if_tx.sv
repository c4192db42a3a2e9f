`include "cm_assert.svh"

module cm_mem_if_tx
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // two-flit fill message
    input logic                 line_valid_i,
    input cm_flit_t [BEATS-1:0] line_flit_i,

    // one-flit acknowledgment
    input  logic     ack_valid_i,
    input  cm_flit_t ack_flit_i,
    output logic     ack_taken_o,

    // fill start
    input  logic sent_free_i,
    output logic start_ok_o,

    // fabric
    output logic     tx_valid_o,
    output cm_flit_t tx_flit_o,
    input  logic     tx_ready_i
);

  logic     tx_valid_q;
  logic     tx_valid_d;
  cm_flit_t tx_flit_q;
  cm_flit_t tx_flit_d;
  logic     second_valid_q;
  logic     second_valid_d;
  cm_flit_t second_flit_q;
  cm_flit_t second_flit_d;
  logic     free;

  assign free = !second_valid_q && (!tx_valid_q || tx_ready_i);

  // acknowledgments go ahead of fills
  assign ack_taken_o = free && ack_valid_i;
  assign start_ok_o = free && !ack_valid_i && sent_free_i;

  always_comb begin
    tx_valid_d = tx_valid_q && !tx_ready_i;
    tx_flit_d = tx_flit_q;
    second_valid_d = second_valid_q;
    second_flit_d = second_flit_q;
    if (second_valid_q && (!tx_valid_q || tx_ready_i)) begin
      tx_valid_d = 1'b1;
      tx_flit_d = second_flit_q;
      second_valid_d = 1'b0;
    end else if (line_valid_i) begin
      tx_valid_d = 1'b1;
      tx_flit_d = line_flit_i[0];
      second_valid_d = 1'b1;
      second_flit_d = line_flit_i[1];
    end else if (ack_taken_o) begin
      tx_valid_d = 1'b1;
      tx_flit_d  = ack_flit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      tx_flit_q <= '0;
      second_valid_q <= 1'b0;
      second_flit_q <= '0;
    end else begin
      tx_valid_q <= tx_valid_d;
      tx_flit_q <= tx_flit_d;
      second_valid_q <= second_valid_d;
      second_flit_q <= second_flit_d;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_flit_o  = tx_flit_q;

  `CM_ASSERT(tx_line_slot, line_valid_i |-> start_ok_o)
  `CM_ASSERT(
      tx_line_beats,
      line_valid_i |-> !line_flit_i[0].hdr.beat && line_flit_i[1].hdr.beat && line_flit_i[1].hdr.last && !line_flit_i[0].hdr.last)
  `CM_ASSERT_HANDSHAKE(tx_out, tx_valid_o, tx_ready_i, tx_flit_o)
  `CM_ASSERT_KNOWN(tx_control_known, {line_valid_i, ack_valid_i, tx_valid_q})

endmodule
