`include "cm_assert.svh"

module cm_bank_issue
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NEAR_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic         near_push_i,
    input logic         cmd_push_i,
    input cm_bank_req_t push_data_i,

    input  logic          table_ready_i,
    input  cm_entry_t     table_ready_index_i,
    input  cm_bank_step_e table_ready_step_i,
    input  cm_bank_req_t  table_ready_req_i,
    output logic          table_issue_o,

    input logic [$clog2(CORE_QUEUE_DEPTH+1)-1:0] core_count_i,
    input logic [ $clog2(LOC_QUEUE_DEPTH+1)-1:0] loc_count_i,
    input logic [ $clog2(MEM_QUEUE_DEPTH+1)-1:0] mem_count_i,
    input logic                                  core_pop_i,
    input logic                                  loc_pop_i,
    input logic [ $clog2(MIG_QUEUE_DEPTH+1)-1:0] mig_count_i,
    input logic                                  data_stage_valid_i,
    input logic                                  data_stage_tag_write_i,
    input logic                                  send_stage_valid_i,

    input logic accept_i,
    input logic reject_i,
    input logic release_i,

    output logic          read_o,
    output cm_laddr_t     read_addr_o,
    output cm_bank_pass_t pass_s2_o,
    output logic          cmd_commit_o
);

  localparam int unsigned INFLIGHT_W = 3;

  // input queues
  logic         near_valid;
  cm_bank_req_t near_head;
  logic         near_stored;
  cm_laddr_t    near_stored_addr;
  logic         near_commit;
  logic         near_rewind;
  logic         cmd_valid;
  cm_bank_req_t cmd_head;
  logic         cmd_stored;
  cm_laddr_t    cmd_stored_addr;
  logic         cmd_commit;
  logic         cmd_rewind;
  logic         take_table;
  logic         take_near;
  logic         take_cmd;

  cm_bank_queue #(
      .DEPTH(NEAR_DEPTH)
  ) u_near_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (near_push_i),
      .push_data_i  (push_data_i),
      .head_valid_o (near_valid),
      .head_data_o  (near_head),
      .stored_o     (near_stored),
      .stored_addr_o(near_stored_addr),
      .issue_i      (take_near),
      .commit_i     (near_commit),
      .rewind_i     (near_rewind)
  );

  cm_bank_queue #(
      .DEPTH(BANK_CMD_CREDITS)
  ) u_cmd_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (cmd_push_i),
      .push_data_i  (push_data_i),
      .head_valid_o (cmd_valid),
      .head_data_o  (cmd_head),
      .stored_o     (cmd_stored),
      .stored_addr_o(cmd_stored_addr),
      .issue_i      (take_cmd),
      .commit_i     (cmd_commit),
      .rewind_i     (cmd_rewind)
  );

  // every pass in flight has a place reserved in the output queues
  cm_bank_pass_t                  pass_s1;
  cm_bank_pass_t                  pass_s2_q;
  logic                           near_blocked_q;
  logic                           cmd_blocked_q;
  logic                           prefer_cmd_q;
  logic          [INFLIGHT_W-1:0] inflight;
  logic                           room;
  logic                           mem_room;
  logic                           can_issue;
  logic                           near_ok;
  logic                           cmd_ok;
  logic                           table_ok;
  logic                           pick_table;
  logic                           pick_cmd;
  logic                           pick_near;

  assign inflight = INFLIGHT_W'(pass_s2_q.valid) + INFLIGHT_W'(data_stage_valid_i) +
      INFLIGHT_W'(send_stage_valid_i);
  // a message that leaves a queue in this cycle frees its place for the pass issued now
  assign room = (32'(core_count_i) - 32'(core_pop_i) + 32'(inflight) < CORE_QUEUE_DEPTH) &&
      (32'(loc_count_i) - 32'(loc_pop_i) + 32'(inflight) < LOC_QUEUE_DEPTH) &&
      (32'(mig_count_i) + 32'(inflight) < MIG_QUEUE_DEPTH);
  assign mem_room = (32'(mem_count_i) + 32'(inflight) < MEM_QUEUE_DEPTH);

  // the tag macros have one port, so a tag write in the data stage holds issue for a cycle
  assign can_issue = init_done_i && room && !(data_stage_valid_i && data_stage_tag_write_i);

  // ready table entries first, then the two queues in turn
  assign table_ok = table_ready_i && (table_ready_step_i != STEP_WRITEBACK || mem_room);
  assign near_ok = near_valid && !near_blocked_q;
  assign cmd_ok = cmd_valid && !cmd_blocked_q;

  assign pick_table = table_ok;
  assign pick_cmd = !table_ok && cmd_ok && (prefer_cmd_q || !near_ok);
  assign pick_near = !table_ok && near_ok && !pick_cmd;

  assign take_table = can_issue && pick_table;
  assign take_cmd = can_issue && pick_cmd;
  assign take_near = can_issue && pick_near;
  assign table_issue_o = take_table;

  // The request is chosen without the room check, which depends on this cycle's output
  // handshakes and so arrives late. The check then only gates the valid bit and the source.
  always_comb begin
    pass_s1 = '0;
    pass_s1.valid = take_table || take_near || take_cmd;
    if (take_table) begin
      pass_s1.source = SOURCE_TABLE;
      pass_s1.step   = table_ready_step_i;
      pass_s1.entry  = table_ready_index_i;
    end else if (take_cmd) begin
      pass_s1.source = SOURCE_CMD;
    end else begin
      pass_s1.source = SOURCE_NEAR;
    end
    if (pick_table) begin
      pass_s1.req = table_ready_req_i;
    end else if (pick_cmd) begin
      pass_s1.req = cmd_head;
    end else begin
      pass_s1.req = near_head;
    end
  end

  // a rejected head waits until an entry is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_blocked_q <= 1'b0;
      cmd_blocked_q  <= 1'b0;
      prefer_cmd_q   <= 1'b0;
    end else begin
      if (near_rewind) begin
        near_blocked_q <= 1'b1;
      end else if (release_i) begin
        near_blocked_q <= 1'b0;
      end
      if (cmd_rewind) begin
        cmd_blocked_q <= 1'b1;
      end else if (release_i) begin
        cmd_blocked_q <= 1'b0;
      end
      if (take_near || take_cmd) begin
        prefer_cmd_q <= take_near;
      end
    end
  end

  assign near_commit = accept_i && pass_s2_q.source == SOURCE_NEAR;
  assign near_rewind = reject_i && pass_s2_q.source == SOURCE_NEAR;
  assign cmd_commit  = accept_i && pass_s2_q.source == SOURCE_CMD;
  assign cmd_rewind  = reject_i && pass_s2_q.source == SOURCE_CMD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_s2_q <= '0;
    end else begin
      pass_s2_q <= pass_s1;
      // The request issued behind a rejected one of the same queue is dropped here and issues
      // again after the rewind. Only the valid bit depends on the decision, to keep it off the
      // tag macro address path.
      if (reject_i && pass_s1.source == pass_s2_q.source) begin
        pass_s2_q.valid <= 1'b0;
      end
    end
  end

  // The tag address is the pushed flit's address whenever the chosen queue holds nothing, so the
  // late decode of the incoming flit drives only the last multiplexer in front of the tag arrays.
  logic      stored_cmd;
  logic      use_push;
  cm_laddr_t stored_addr;

  assign stored_cmd = cmd_stored && !cmd_blocked_q &&
      (prefer_cmd_q || !near_stored || near_blocked_q);
  assign stored_addr = table_ok ? table_ready_req_i.addr :
      (stored_cmd ? cmd_stored_addr : near_stored_addr);
  assign use_push = !table_ok && (pick_cmd ? !cmd_stored : !near_stored);

  assign read_o = pass_s1.valid;
  assign read_addr_o = use_push ? push_data_i.addr : stored_addr;
  assign pass_s2_o = pass_s2_q;
  assign cmd_commit_o = cmd_commit;

  `CM_ASSERT_ONEHOT0(issue_one_source, {take_table, take_near, take_cmd})
  `CM_ASSERT_NEVER(issue_reject_and_release, reject_i && release_i)
  `CM_ASSERT_NEVER(issue_accept_and_reject, accept_i && reject_i)
  `CM_ASSERT_NEVER(issue_read_addr_of_pass, read_o && read_addr_o != pass_s1.req.addr)
  `CM_ASSERT_NEVER(issue_decision_idle, (accept_i || reject_i) && !pass_s2_q.valid)

endmodule
