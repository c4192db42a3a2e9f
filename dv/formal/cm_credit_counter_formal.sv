`include "cm_formal.svh"

module cm_credit_counter_formal #(
    parameter  int unsigned CREDITS    = 5,
    parameter  int unsigned MAX_RETURN = 2,
    localparam int unsigned RETURN_W   = $clog2(MAX_RETURN + 1),
    localparam int unsigned COUNT_W    = $clog2(CREDITS + 1),
    localparam int unsigned STIMULUS_W = 1 + RETURN_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  typedef logic [COUNT_W-1:0] count_t;

  logic                  want;
  logic   [RETURN_W-1:0] give_back;
  logic                  take;
  logic   [RETURN_W-1:0] returned;
  logic                  available;
  count_t                count;

  assign {want, give_back} = stimulus_i;

  cm_credit_counter #(
      .CREDITS   (CREDITS),
      .MAX_RETURN(MAX_RETURN)
  ) u_counter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (take),
      .return_i   (returned),
      .available_o(available),
      .count_o    (count)
  );

  // the sink holds every credit taken until it gives it back, at most MAX_RETURN a cycle
  count_t held_q;
  count_t limit;

  assign take = want && available;
  assign limit = (32'(held_q) < MAX_RETURN) ? held_q : count_t'(MAX_RETURN);
  assign returned = (32'(give_back) < 32'(limit)) ? give_back : RETURN_W'(limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + count_t'(take) - count_t'(returned);
    end
  end

  credit_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) + 32'(held_q) == CREDITS);
  credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= CREDITS);
  credit_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) available == (32'(held_q) < CREDITS));

  `CM_FORMAL_START_IN_RESET

endmodule
