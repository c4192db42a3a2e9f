`include "cm_assert.svh"

module cm_ram_1r1w #(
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

`ifdef SYNTHESIS
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    cm_ram_macro_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i  (clk_i),
        .read_i (read_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .write_i(write_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (read_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `CM_ASSERT_INIT(ram_1r1w_depth_valid, DEPTH >= 2 && WIDTH > 0)
  `CM_ASSERT_KNOWN(ram_1r1w_enable_known, {read_i, write_i}, clk_i, 1'b1)
  `CM_ASSERT(ram_1r1w_read_range, read_i |-> (32'(raddr_i) < DEPTH), clk_i, 1'b1)
  `CM_ASSERT(ram_1r1w_write_range, write_i |-> (32'(waddr_i) < DEPTH), clk_i, 1'b1)

endmodule
