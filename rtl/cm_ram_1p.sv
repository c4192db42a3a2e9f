`include "cm_assert.svh"

module cm_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  import cm_ram_pkg::*;

`ifdef SYNTHESIS
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    cm_ram_macro_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i   (clk_i),
        .enable_i(enable_i),
        .write_i (write_i),
        .addr_i  (addr_i),
        .wdata_i (wdata_i),
        .rdata_o (rdata_o)
    );
  end else begin : g_flop
    // The read address is registered and the word selected after the clock edge, as in a macro,
    // so that the address path ends at the register. The word is held from the next cycle on, so
    // a later write to the same address does not change the output until the next read.
    logic [        WIDTH-1:0] memory_q    [DEPTH];
    logic [$clog2(DEPTH)-1:0] read_addr_q;
    logic                     read_q;
    logic [        WIDTH-1:0] hold_q;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          read_addr_q <= addr_i;
        end
      end
      if (read_q) begin
        hold_q <= memory_q[read_addr_q];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= enable_i && !write_i;
      end
    end

    assign rdata_o = read_q ? memory_q[read_addr_q] : hold_q;
  end

  `CM_ASSERT_INIT(ram_1p_depth_valid, DEPTH >= 2 && WIDTH > 0)
  `CM_ASSERT_KNOWN(ram_1p_enable_known, enable_i, clk_i, 1'b1)
  `CM_ASSERT(ram_1p_command_known, enable_i |-> !$isunknown({write_i, addr_i}), clk_i, 1'b1)
  `CM_ASSERT(ram_1p_addr_range, enable_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
