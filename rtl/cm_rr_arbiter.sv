`include "cm_assert.svh"

module cm_rr_arbiter #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] request_i,
    output logic [N-1:0] grant_o,
    input  logic         advance_i
);

  typedef logic [N-1:0] vector_t;

  // requesters at or above the pointer have priority
  vector_t priority_q;
  vector_t priority_d;
  vector_t masked;
  vector_t masked_grant;
  vector_t plain_grant;

  assign masked = request_i & priority_q;
  assign masked_grant = masked & (~masked + vector_t'(1));
  assign plain_grant = request_i & (~request_i + vector_t'(1));
  assign grant_o = (masked != '0) ? masked_grant : plain_grant;

  // an empty mask after the top requester wraps the pointer to 0
  assign priority_d = ~(grant_o | (grant_o - vector_t'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && (request_i != '0)) begin
      priority_q <= priority_d;
    end
  end

  `CM_ASSERT_INIT(arbiter_size_valid, N > 0)
  `CM_ASSERT_KNOWN(arbiter_inputs_known, {request_i, advance_i})
  `CM_ASSERT_ONEHOT0(arbiter_grant_onehot, grant_o)
  `CM_ASSERT(arbiter_grant_requested, (grant_o & ~request_i) == '0)
  `CM_ASSERT(arbiter_grant_any, (request_i != '0) |-> (grant_o != '0))

endmodule
