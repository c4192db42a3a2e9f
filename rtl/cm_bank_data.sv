`include "cm_assert.svh"

module cm_bank_data
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned SETS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_data_op_e                    op_i,
    input logic        [$clog2(SETS)-1:0] set_i,
    input cm_way_t                        way_i,
    input cm_line_t                       wdata_i,
    input cm_beats_t                      wpoison_i,
    input logic                           flip_i,
    input logic                           flip_double_i,
    input logic        [INJECT_BIT_W-1:0] flip_bit_i,

    output cm_line_t  rdata_o,
    output cm_beats_t rpoison_o,
    output logic      correctable_o,
    output logic      uncorrectable_o
);

  localparam int unsigned ADDR_W = $clog2(SETS) + WAY_W;
  localparam int unsigned BEAT_BIT_W = INJECT_BIT_W - 1;
  localparam int unsigned FLIP_INDEX_W = $clog2(CODEWORD_W);

  typedef logic [CODEWORD_W-1:0] codeword_t;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ BEATS-1:0] beat_correctable;
  logic [ BEATS-1:0] beat_uncorrectable;

  assign enable  = (op_i != DATA_NONE);
  assign write   = (op_i == DATA_WRITE);
  assign address = {set_i, way_i};

  // both beats of a line sit in separate macro columns and are read together
  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    logic      [     CHECK_W-1:0] check;
    codeword_t                    codeword;
    codeword_t                    stored;
    logic                         flip_here;
    logic      [FLIP_INDEX_W-1:0] flip_index;

    assign flip_index = FLIP_INDEX_W'(flip_bit_i[BEAT_BIT_W-1:0]);

    cm_secded_beat_encode u_encode (
        .data_i  (wdata_i[beat]),
        .poison_i(wpoison_i[beat]),
        .check_o (check)
    );

    // injected flips land on the data bits of the stored codeword
    assign flip_here = flip_i && (flip_bit_i[BEAT_BIT_W] == 1'(beat));

    // the second flip of a double error stays in the same 64-bit word
    always_comb begin
      codeword = {check, wdata_i[beat]};
      if (flip_here) begin
        codeword[flip_index] = !codeword[flip_index];
        if (flip_double_i) begin
          codeword[flip_index^FLIP_INDEX_W'(1)] = !codeword[flip_index^FLIP_INDEX_W'(1)];
        end
      end
    end

    cm_ram_1p #(
        .DEPTH(SETS * WAYS),
        .WIDTH(CODEWORD_W)
    ) u_column (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(enable),
        .write_i (write),
        .addr_i  (address),
        .wdata_i (codeword),
        .rdata_o (stored)
    );

    cm_secded_beat_decode u_decode (
        .data_i         (stored[DATA_W-1:0]),
        .check_i        (stored[CODEWORD_W-1:DATA_W]),
        .data_o         (rdata_o[beat]),
        .correctable_o  (beat_correctable[beat]),
        .uncorrectable_o(beat_uncorrectable[beat]),
        .poison_o       (rpoison_o[beat])
    );
  end

  assign correctable_o   = |beat_correctable;
  assign uncorrectable_o = |beat_uncorrectable;

  `CM_ASSERT_KNOWN(data_op_known, op_i)
  `CM_ASSERT_NEVER(data_flip_without_write, flip_i && !write)

endmodule
