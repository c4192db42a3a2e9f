`include "cm_assert.svh"

module cm_secded_beat_encode
  import cm_secded_pkg::*;
(
    input  logic [      SECDED_BEAT_W-1:0] data_i,
    input  logic                           poison_i,
    output logic [SECDED_BEAT_CHECK_W-1:0] check_o
);

  for (genvar word = 0; word < SECDED_WORDS; word++) begin : g_word
    cm_secded_encode u_encode (
        .data_i  (data_i[word*SECDED_DATA_W+:SECDED_DATA_W]),
        .poison_i(poison_i),
        .check_o (check_o[word*SECDED_CHECK_W+:SECDED_CHECK_W])
    );
  end

endmodule
