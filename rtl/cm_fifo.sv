`include "cm_assert.svh"

module cm_fifo #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  // entry 0 is the head, so the output comes straight from a register
  T       [DEPTH-1:0] entry_q;
  T       [DEPTH-1:0] entry_d;
  count_t             count_q;
  count_t             count_d;
  logic               push;
  logic               pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + count_t'(1);
    end else if (pop && !push) begin
      count_d = count_q - count_t'(1);
    end
  end

  // shift on pop, write at the tail
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      entry_d[index] = entry_q[index];
      if (pop) begin
        if (index + 1 < DEPTH) begin
          entry_d[index] = entry_q[index+1];
        end
        if (push && count_t'(index + 1) == count_q) begin
          entry_d[index] = in_data_i;
        end
      end else if (push && count_t'(index) == count_q) begin
        entry_d[index] = in_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign in_ready_o = (count_q != count_t'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = entry_q[0];
  assign count_o = count_q;

  `CM_ASSERT_INIT(fifo_depth_valid, DEPTH > 0)
  `CM_ASSERT_KNOWN(fifo_control_known, {in_valid_i, out_ready_i, count_q})
  `CM_ASSERT(fifo_head_known, out_valid_o |-> !$isunknown(out_data_o))
  `CM_ASSERT_HANDSHAKE(fifo_out, out_valid_o, out_ready_i, out_data_o)

  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_count_check
    `CM_ASSERT(fifo_count_range, count_q <= count_t'(DEPTH))
  end

endmodule
