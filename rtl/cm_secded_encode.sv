`include "cm_assert.svh"

module cm_secded_encode
  import cm_secded_pkg::*;
(
    input  logic [ SECDED_DATA_W-1:0] data_i,
    input  logic                      poison_i,
    output logic [SECDED_CHECK_W-1:0] check_o
);

  logic [SECDED_CHECK_W-1:0] parity;

  always_comb begin
    parity = '0;
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      if (data_i[bit_index]) begin
        parity = parity ^ SECDED_COLUMNS[bit_index];
      end
    end
  end

  assign check_o = poison_i ? (parity ^ SECDED_POISON) : parity;

  `CM_ASSERT_INIT(secded_table_valid, secded_table_ok())

endmodule
