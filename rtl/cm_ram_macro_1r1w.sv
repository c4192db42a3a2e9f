`include "cm_assert.svh"

module cm_ram_macro_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  import cm_ram_pkg::*;

  localparam int unsigned SHAPE = ram_1r1w_shape(DEPTH, WIDTH);
  localparam int unsigned SHAPE_DEPTH = RAM_1R1W_DEPTH[SHAPE];
  localparam int unsigned SHAPE_WIDTH = RAM_1R1W_WIDTH[SHAPE];
  localparam int unsigned SHAPE_ADDR_W = $clog2(SHAPE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + SHAPE_DEPTH - 1) / SHAPE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + SHAPE_WIDTH - 1) / SHAPE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * SHAPE_WIDTH;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PADDED_W-1:0] padded_t;

  logic    [ROW_W+SHAPE_ADDR_W-1:0] full_raddr;
  logic    [ROW_W+SHAPE_ADDR_W-1:0] full_waddr;
  row_t                             read_row;
  row_t                             write_row;
  row_t                             read_row_q;
  padded_t                          wdata_padded;
  padded_t [              ROWS-1:0] rdata_row;

  // address split
  assign full_raddr = (ROW_W + SHAPE_ADDR_W)'(raddr_i);
  assign full_waddr = (ROW_W + SHAPE_ADDR_W)'(waddr_i);
  assign read_row = full_raddr[SHAPE_ADDR_W+:ROW_W];
  assign write_row = full_waddr[SHAPE_ADDR_W+:ROW_W];
  assign wdata_padded = padded_t'(wdata_i);

  // tiles
  for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      cm_ram_shape_1r1w #(
          .SHAPE(SHAPE)
      ) u_shape (
          .clk_i  (clk_i),
          .read_i (read_i && (read_row == row_t'(tile_row))),
          .raddr_i(full_raddr[SHAPE_ADDR_W-1:0]),
          .rdata_o(rdata_row[tile_row][column*SHAPE_WIDTH+:SHAPE_WIDTH]),
          .write_i(write_i && (write_row == row_t'(tile_row))),
          .waddr_i(full_waddr[SHAPE_ADDR_W-1:0]),
          .wdata_i(wdata_padded[column*SHAPE_WIDTH+:SHAPE_WIDTH])
      );
    end
  end

  // not reset, because the row select only steers read data in the cycle after a read
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_row_q <= read_row;
    end
  end

  assign rdata_o = WIDTH'(rdata_row[read_row_q]);

  `CM_ASSERT_INIT(ram_macro_1r1w_rows_valid, ROWS <= (1 << ROW_W))

endmodule
