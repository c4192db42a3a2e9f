`include "cm_formal.svh"

module cm_rr_arbiter_formal #(
    parameter  int unsigned N          = 4,
    localparam int unsigned STIMULUS_W = N + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  typedef logic [WAIT_W-1:0] wait_t;

  logic [N-1:0] request;
  logic [N-1:0] grant;
  logic         advance;

  assign {request, advance} = stimulus_i;

  cm_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .grant_o  (grant),
      .advance_i(advance)
  );

  arbiter_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & (grant - 1'b1)) == '0);
  arbiter_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~request) == '0);
  arbiter_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request == '0 || grant != '0);

  // grants taken by others while a request is held
  for (genvar index = 0; index < N; index++) begin : g_wait
    wait_t waits_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waits_q <= '0;
      end else if (!request[index] || (advance && grant[index])) begin
        waits_q <= '0;
      end else if (advance) begin
        waits_q <= waits_q + wait_t'(1);
      end
    end

    arbiter_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waits_q) < N);
  end

  `CM_FORMAL_START_IN_RESET

endmodule
