`include "cm_assert.svh"

module cm_ram_shape_1p
  import cm_ram_pkg::*;
#(
    parameter int unsigned SHAPE = 0
) (
    input  logic                                   clk_i,
    input  logic                                   enable_i,
    input  logic                                   write_i,
    input  logic [$clog2(RAM_1P_DEPTH[SHAPE])-1:0] addr_i,
    input  logic [        RAM_1P_WIDTH[SHAPE]-1:0] wdata_i,
    output logic [        RAM_1P_WIDTH[SHAPE]-1:0] rdata_o
);

  case (SHAPE)
    RAM_1P_256X256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_64X256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_256X128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_256X64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_128X64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_256X32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_256X34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_2048X39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_64X21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_64X25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    RAM_1P_64X28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown
      `CM_ASSERT_INIT(ram_shape_1p_known, 1'b0)
    end
  endcase

endmodule
