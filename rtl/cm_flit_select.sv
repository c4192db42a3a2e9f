`include "cm_assert.svh"

module cm_flit_select
  import cm_pkg::*;
#(
    parameter int unsigned N = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic     [N-1:0] select_i,
    input  cm_flit_t         flit_i  [N],
    output cm_flit_t         flit_o
);

  // The flits are ORed as a balanced tree, because the quick mapping of the hub switch keeps a
  // chain of ORs as written. Node 1 is the root and node i takes nodes 2i and 2i+1.
  localparam int unsigned LEAVES = 2 ** $clog2(N);

  cm_flit_t node[1:2*LEAVES-1];

  always_comb begin
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      node[LEAVES+leaf] = '0;
    end
    for (int unsigned leaf = 0; leaf < N; leaf++) begin
      node[LEAVES+leaf] = select_i[leaf] ? flit_i[leaf] : '0;
    end
    for (int unsigned index = LEAVES - 1; index > 0; index--) begin
      node[index] = node[2*index] | node[2*index+1];
    end
  end

  assign flit_o = node[1];

  `CM_ASSERT_INIT(flit_select_size_valid, N > 0)
  `CM_ASSERT_ONEHOT0(flit_select_onehot, select_i)

endmodule
