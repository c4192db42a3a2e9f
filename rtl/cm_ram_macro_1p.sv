`include "cm_assert.svh"

module cm_ram_macro_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  import cm_ram_pkg::*;

  localparam int unsigned SHAPE = ram_1p_shape(DEPTH, WIDTH);
  localparam int unsigned SHAPE_DEPTH = RAM_1P_DEPTH[SHAPE];
  localparam int unsigned SHAPE_WIDTH = RAM_1P_WIDTH[SHAPE];
  localparam int unsigned SHAPE_ADDR_W = $clog2(SHAPE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + SHAPE_DEPTH - 1) / SHAPE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + SHAPE_WIDTH - 1) / SHAPE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * SHAPE_WIDTH;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PADDED_W-1:0] padded_t;

  logic    [ROW_W+SHAPE_ADDR_W-1:0] full_addr;
  logic    [      SHAPE_ADDR_W-1:0] tile_addr;
  row_t                             row;
  row_t                             read_row_q;
  padded_t                          wdata_padded;
  padded_t [              ROWS-1:0] rdata_row;

  // address split
  assign full_addr = (ROW_W + SHAPE_ADDR_W)'(addr_i);
  assign tile_addr = full_addr[SHAPE_ADDR_W-1:0];
  assign row = full_addr[SHAPE_ADDR_W+:ROW_W];
  assign wdata_padded = padded_t'(wdata_i);

  // tiles
  for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      cm_ram_shape_1p #(
          .SHAPE(SHAPE)
      ) u_shape (
          .clk_i   (clk_i),
          .enable_i(enable_i && (row == row_t'(tile_row))),
          .write_i (write_i),
          .addr_i  (tile_addr),
          .wdata_i (wdata_padded[column*SHAPE_WIDTH+:SHAPE_WIDTH]),
          .rdata_o (rdata_row[tile_row][column*SHAPE_WIDTH+:SHAPE_WIDTH])
      );
    end
  end

  // not reset, because the row select only steers read data in the cycle after a read
  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) begin
      read_row_q <= row;
    end
  end

  assign rdata_o = WIDTH'(rdata_row[read_row_q]);

  `CM_ASSERT_INIT(ram_macro_1p_rows_valid, ROWS <= (1 << ROW_W))

endmodule
