`include "cm_assert.svh"

module cm_bank_queue
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         push_i,
    input  cm_bank_req_t push_data_i,
    output logic         head_valid_o,
    output cm_bank_req_t head_data_o,
    output logic         stored_o,
    output cm_laddr_t    stored_addr_o,
    input  logic         issue_i,
    input  logic         commit_i,
    input  logic         rewind_i
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = INDEX_W + 1;

  typedef logic [POINTER_W-1:0] pointer_t;

  // entries stay until the decision stage accepts them, so a rejected head can issue again
  cm_bank_req_t               entry_q     [DEPTH];
  pointer_t                   write_q;
  pointer_t                   issue_q;
  pointer_t                   commit_q;
  logic                       stored;
  logic         [INDEX_W-1:0] issue_index;

  assign stored = (issue_q != write_q);
  assign issue_index = issue_q[INDEX_W-1:0];
  assign head_valid_o = stored || push_i;
  assign head_data_o = stored ? entry_q[issue_index] : push_data_i;
  assign stored_o = stored;
  assign stored_addr_o = entry_q[issue_index].addr;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_q[INDEX_W-1:0]] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q  <= '0;
      issue_q  <= '0;
      commit_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= write_q + pointer_t'(1);
      end

      if (commit_i) begin
        commit_q <= commit_q + pointer_t'(1);
      end

      if (rewind_i) begin
        issue_q <= commit_q;
      end else if (issue_i) begin
        issue_q <= issue_q + pointer_t'(1);
      end
    end
  end

  `CM_ASSERT_INIT(queue_depth_power_of_two, DEPTH >= 2 && (1 << INDEX_W) == DEPTH)
  `CM_ASSERT_NEVER(queue_overflow, push_i && (write_q - commit_q) == pointer_t'(DEPTH))
  `CM_ASSERT_NEVER(queue_issue_empty, issue_i && !head_valid_o)
  `CM_ASSERT_NEVER(queue_commit_unissued, (commit_i || rewind_i) && (commit_q == issue_q))
  `CM_ASSERT_NEVER(queue_commit_and_rewind, commit_i && rewind_i)

endmodule
