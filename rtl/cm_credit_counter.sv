`include "cm_assert.svh"

module cm_credit_counter #(
    parameter int unsigned CREDITS    = 4,
    parameter int unsigned MAX_RETURN = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            take_i,
    input  logic [$clog2(MAX_RETURN+1)-1:0] return_i,
    output logic                            available_o,
    output logic [   $clog2(CREDITS+1)-1:0] count_o
);

  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned RETURN_W = $clog2(MAX_RETURN + 1);

  typedef logic [COUNT_W-1:0] count_t;

  count_t count_q;
  count_t count_d;

  assign count_d = take_i ? count_q + count_t'(return_i) - count_t'(1) : count_q + count_t'(return_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= count_t'(CREDITS);
    end else begin
      count_q <= count_d;
    end
  end

  assign available_o = (count_q != '0);
  assign count_o = count_q;

  `CM_ASSERT_INIT(credit_parameters_valid, CREDITS > 0 && MAX_RETURN > 0)
  `CM_ASSERT_KNOWN(credit_inputs_known, {take_i, return_i})
  `CM_ASSERT_NEVER(credit_underflow, take_i && !available_o)
  `CM_ASSERT_NEVER(credit_overflow, 32'(count_q) + 32'(return_i) > CREDITS + 32'(take_i))

  if ((1 << RETURN_W) - 1 > MAX_RETURN) begin : g_return_check
    `CM_ASSERT_NEVER(credit_return_range, 32'(return_i) > MAX_RETURN)
  end

endmodule
