`include "cm_assert.svh"

module cm_bank_plru
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned SETS = 64
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic     [$clog2(SETS)-1:0] set_i,
    input  cm_ways_t                    candidates_i,
    output cm_way_t                     victim_o,
    input  logic                        touch_i,
    input  logic     [$clog2(SETS)-1:0] touch_set_i,
    input  cm_way_t                     touch_way_i
);

  localparam int unsigned LEVELS = WAY_W;

  // node n has children 2n+1 and 2n+2, and a clear bit points the victim at the lower half
  logic [PLRU_W-1:0] tree_q    [SETS];
  logic [PLRU_W-1:0] tree;
  logic [PLRU_W-1:0] touched;

  // candidates reachable below each node, from the leaves up
  logic [2*WAYS-2:0] available;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      available[PLRU_W+way] = candidates_i[way];
    end
    for (int node = PLRU_W - 1; node >= 0; node--) begin
      available[node] = available[2*node+1] || available[2*node+2];
    end
  end

  // walk toward the older half unless it holds no candidate
  always_comb begin
    int unsigned node;
    logic go_upper;
    tree = tree_q[set_i];
    node = 0;
    victim_o = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      go_upper = tree[node];
      if (go_upper && !available[2*node+2]) begin
        go_upper = 1'b0;
      end else if (!go_upper && !available[2*node+1]) begin
        go_upper = 1'b1;
      end
      victim_o[LEVELS-1-level] = go_upper;
      node = 2 * node + (go_upper ? 2 : 1);
    end
  end

  // point every node on the path away from the touched way
  always_comb begin
    int unsigned node;
    touched = tree_q[touch_set_i];
    node = 0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      touched[node] = !touch_way_i[LEVELS-1-level];
      node = 2 * node + (touch_way_i[LEVELS-1-level] ? 2 : 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < SETS; set++) begin
        tree_q[set] <= '0;
      end
    end else if (touch_i) begin
      tree_q[touch_set_i] <= touched;
    end
  end

  `CM_ASSERT_NEVER(plru_victim_not_candidate, (candidates_i != '0) && !candidates_i[victim_o])

endmodule
