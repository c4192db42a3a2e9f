`include "cm_assert.svh"

module cm_ram_shape_1r1w
  import cm_ram_pkg::*;
#(
    parameter int unsigned SHAPE = 0
) (
    input  logic                                     clk_i,
    input  logic                                     read_i,
    input  logic [$clog2(RAM_1R1W_DEPTH[SHAPE])-1:0] raddr_i,
    output logic [        RAM_1R1W_WIDTH[SHAPE]-1:0] rdata_o,
    input  logic                                     write_i,
    input  logic [$clog2(RAM_1R1W_DEPTH[SHAPE])-1:0] waddr_i,
    input  logic [        RAM_1R1W_WIDTH[SHAPE]-1:0] wdata_i
);

  localparam int unsigned SHAPE_WIDTH = RAM_1R1W_WIDTH[SHAPE];

  // every bit of a word is written
  logic [SHAPE_WIDTH-1:0] write_mask;

  assign write_mask = '1;

  case (SHAPE)
    RAM_1R1W_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (write_mask)
      );
    end
    RAM_1R1W_64X64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (write_mask)
      );
    end
    RAM_1R1W_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (write_mask)
      );
    end
    default:
    begin : g_unknown
      `CM_ASSERT_INIT(ram_shape_1r1w_known, 1'b0)
    end
  endcase

endmodule
