`include "cm_assert.svh"

module cm_secded_encode
  import cm_secded_pkg::*;
(
    input  logic [ SECDED_DATA_W-1:0] data_i,
    input  logic                      poison_i,
    output logic [SECDED_CHECK_W-1:0] check_o
);

  logic [SECDED_CHECK_W-1:0] parity;

  for (genvar row = 0; row < SECDED_CHECK_W; row++) begin : g_row
    assign parity[row] = ^(data_i & SECDED_ROWS[row]);
  end

  assign check_o = poison_i ? (parity ^ SECDED_POISON) : parity;

  `CM_ASSERT_INIT(secded_table_valid, secded_table_ok())

endmodule
