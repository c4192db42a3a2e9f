`include "cm_assert.svh"

module cm_bank_tag_path
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned SETS  = 64,
    parameter int unsigned TAG_W = 20
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input logic                    read_i,
    input logic [$clog2(SETS)-1:0] read_set_i,

    output cm_ways_t    way_valid_o,
    output cm_tag_t     way_tag_o         [WAYS],
    output cm_ways_t    way_parity_error_o,
    output cm_dir_row_t dir_row_o,

    input logic                       tag_write_i,
    input logic    [$clog2(SETS)-1:0] tag_set_i,
    input cm_way_t                    tag_way_i,
    input logic                       tag_valid_i,
    input logic    [       TAG_W-1:0] tag_i,
    input logic                       tag_flip_i,

    input logic                           dir_write_i,
    input logic        [$clog2(SETS)-1:0] dir_set_i,
    input cm_dir_row_t                    dir_row_i
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WORD_W = TAG_W + 2;
  localparam int unsigned ROW_W = $bits(cm_dir_row_t);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WORD_W-1:0] word_t;

  // word layout: parity, valid, tag
  function automatic word_t tag_word(input logic valid, input logic [TAG_W-1:0] tag);
    return {^{valid, tag}, valid, tag};
  endfunction

  // init sweep
  set_t sweep_q;
  logic sweeping_q;
  logic sweep_last;

  assign sweep_last = (sweep_q == set_t'(SETS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q    <= '0;
      sweeping_q <= 1'b1;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + set_t'(1);
      if (sweep_last) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;

  // tag macros, one per way
  word_t write_word;
  word_t read_word  [WAYS];
  set_t  read_set_q;

  always_comb begin
    write_word = sweeping_q ? tag_word(1'b0, '0) : tag_word(tag_valid_i, tag_i);
    if (!sweeping_q && tag_flip_i) begin
      write_word[WORD_W-1] = !write_word[WORD_W-1];
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic way_write;
    logic way_enable;
    set_t way_address;

    assign way_write   = sweeping_q || (tag_write_i && tag_way_i == cm_way_t'(way));
    assign way_enable  = way_write || read_i;
    assign way_address = sweeping_q ? sweep_q : (way_write ? tag_set_i : read_set_i);

    cm_ram_1p #(
        .DEPTH(SETS),
        .WIDTH(WORD_W)
    ) u_tag (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(way_enable),
        .write_i (way_write),
        .addr_i  (way_address),
        .wdata_i (write_word),
        .rdata_o (read_word[way])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_set_q <= read_set_i;
    end
  end

  // a tag written in the stage after this one bypasses the macro output
  always_comb begin
    word_t word;
    for (int unsigned way = 0; way < WAYS; way++) begin
      word = read_word[way];
      if (tag_write_i && tag_set_i == read_set_q && tag_way_i == cm_way_t'(way)) begin
        word = write_word;
      end
      way_valid_o[way] = word[TAG_W];
      way_tag_o[way] = cm_tag_t'(word[TAG_W-1:0]);
      way_parity_error_o[way] = ^word;
    end
  end

  // directory fields
  cm_dir_row_t dir_read;
  logic        dir_write_q;
  set_t        dir_set_q;
  cm_dir_row_t dir_row_q;

  cm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_dir (
      .clk_i  (clk_i),
      .read_i (read_i),
      .raddr_i(read_set_i),
      .rdata_o(dir_read),
      .write_i(dir_write_i),
      .waddr_i(dir_set_i),
      .wdata_i(dir_row_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_write_q <= 1'b0;
    end else begin
      dir_write_q <= dir_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dir_set_q <= dir_set_i;
    dir_row_q <= dir_row_i;
  end

  // the write in progress is younger than the one a cycle ago
  always_comb begin
    dir_row_o = dir_read;
    if (dir_write_i && dir_set_i == read_set_q) begin
      dir_row_o = dir_row_i;
    end else if (dir_write_q && dir_set_q == read_set_q) begin
      dir_row_o = dir_row_q;
    end
  end

  `CM_ASSERT_INIT(tag_path_sets_valid, SETS >= 2 && (1 << SET_W) == SETS)
  `CM_ASSERT_NEVER(tag_path_access_in_sweep, sweeping_q && (read_i || tag_write_i || dir_write_i))
  `CM_ASSERT_NEVER(tag_path_read_during_tag_write, read_i && tag_write_i)

endmodule
