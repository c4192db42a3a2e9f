`include "cm_assert.svh"

module cm_secded_decode
  import cm_secded_pkg::*;
(
    input  logic [ SECDED_DATA_W-1:0] data_i,
    input  logic [SECDED_CHECK_W-1:0] check_i,
    output logic [ SECDED_DATA_W-1:0] data_o,
    output logic                      correctable_o,
    output logic                      uncorrectable_o,
    output logic                      poison_o
);

  logic         [SECDED_CHECK_W-1:0] expected;
  cm_syndrome_t                      syndrome;
  logic         [ SECDED_DATA_W-1:0] flip;
  logic         [SECDED_CHECK_W-1:0] check_flip;
  logic                              check_bit_error;
  logic                              data_bit_error;

  cm_secded_encode u_encode (
      .data_i  (data_i),
      .poison_i(1'b0),
      .check_o (expected)
  );

  assign syndrome = expected ^ check_i;

  // single data or check bit
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == SECDED_COLUMNS[bit_index]);
    end
    for (int unsigned bit_index = 0; bit_index < SECDED_CHECK_W; bit_index++) begin
      check_flip[bit_index] = (syndrome == cm_syndrome_t'(1 << bit_index));
    end
  end

  assign data_bit_error = |flip;
  assign check_bit_error = |check_flip;

  // classify
  assign data_o = data_i ^ flip;
  assign poison_o = (syndrome == SECDED_POISON);
  assign correctable_o = data_bit_error || check_bit_error;
  assign uncorrectable_o = (syndrome != '0) && !correctable_o && !poison_o;

  `CM_ASSERT_INIT(secded_table_valid, secded_table_ok())

endmodule
