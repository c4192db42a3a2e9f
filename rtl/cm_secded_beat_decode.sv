`include "cm_assert.svh"

module cm_secded_beat_decode
  import cm_secded_pkg::*;
(
    input  logic [      SECDED_BEAT_W-1:0] data_i,
    input  logic [SECDED_BEAT_CHECK_W-1:0] check_i,
    output logic [      SECDED_BEAT_W-1:0] data_o,
    output logic                           correctable_o,
    output logic                           uncorrectable_o,
    output logic                           poison_o
);

  logic [SECDED_WORDS-1:0] word_correctable;
  logic [SECDED_WORDS-1:0] word_uncorrectable;
  logic [SECDED_WORDS-1:0] word_poison;

  for (genvar word = 0; word < SECDED_WORDS; word++) begin : g_word
    cm_secded_decode u_decode (
        .data_i         (data_i[word*SECDED_DATA_W+:SECDED_DATA_W]),
        .check_i        (check_i[word*SECDED_CHECK_W+:SECDED_CHECK_W]),
        .data_o         (data_o[word*SECDED_DATA_W+:SECDED_DATA_W]),
        .correctable_o  (word_correctable[word]),
        .uncorrectable_o(word_uncorrectable[word]),
        .poison_o       (word_poison[word])
    );
  end

  // an uncorrectable word poisons the whole beat
  assign correctable_o = |word_correctable;
  assign uncorrectable_o = |word_uncorrectable;
  assign poison_o = |(word_poison | word_uncorrectable);

endmodule
