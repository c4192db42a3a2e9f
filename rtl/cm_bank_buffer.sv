`include "cm_assert.svh"

module cm_bank_buffer
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_i,
    input  logic      [$clog2(DEPTH)-1:0] write_index_i,
    input  logic                          write_beat_i,
    input  cm_data_t                      write_data_i,
    input  logic                          write_poison_i,
    input  logic                          read_i,
    input  logic      [$clog2(DEPTH)-1:0] read_index_i,
    output cm_line_t                      read_data_o,
    output cm_beats_t                     read_poison_o
);

  // one column per beat so that a line reads in one cycle while beats arrive one at a time
  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    logic [BUFFER_W-1:0] word;

    cm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BUFFER_W)
    ) u_column (
        .clk_i  (clk_i),
        .read_i (read_i),
        .raddr_i(read_index_i),
        .rdata_o(word),
        .write_i(write_i && (write_beat_i == 1'(beat))),
        .waddr_i(write_index_i),
        .wdata_i({write_poison_i, write_data_i})
    );

    assign read_data_o[beat]   = word[DATA_W-1:0];
    assign read_poison_o[beat] = word[DATA_W];
  end

  `CM_ASSERT_KNOWN(buffer_control_known, {write_i, read_i})

endmodule
