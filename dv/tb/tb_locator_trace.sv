// With +trace_locator, prints the messages that each locator takes and sends and the result of
// each lookup, from cycle +trace_from to cycle +trace_to. Debug aid, checks nothing.
module tb_locator_trace
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  bit enabled;
  longint unsigned from_cycle;
  longint unsigned to_cycle;

  initial begin
    enabled = $test$plusargs("trace_locator");
    if (!$value$plusargs("trace_from=%d", from_cycle)) from_cycle = 0;
    if (!$value$plusargs("trace_to=%d", to_cycle)) to_cycle = 64'hffff_ffff_ffff_ffff;
  end

  function automatic bit active();
    return enabled && tb_cycle >= from_cycle && tb_cycle <= to_cycle;
  endfunction

  function automatic string op_text(cm_loc_op_t op);
    cm_loc_kind_e kind;
    cm_req_e req;
    kind = op.kind;
    req = op.req;
    return $sformatf("%s req %s addr %h core %0d txn %0d bank %0d way %0d by_way %b", kind.name(),
                     req.name(), op.addr, op.core, op.txn, op.bank, op.way, op.by_way);
  endfunction

  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_bankset
    always @(posedge clk_i) begin
      cm_op_e response_op;
      cm_op_e command_op;
      cm_loc_result_e result;
      cm_loc_wait_e wait_kind;
      cm_loc_wait_e hold_kind;
      response_op = tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.op;
      command_op = tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.op;
      result = tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_result_q;
      wait_kind = tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.conflict_wait_o.kind;
      hold_kind = tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.hold_wait_i.kind;
      if (rst_ni && active()) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.rx_request) begin
          $display("%0d loc%0d far %s", tb_cycle, bankset,
                   op_text(tb_top.dut.g_bankset[bankset].g_present.u_locator.rx_op));
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.response_valid_q &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.op != OP_CREDIT) begin
          $display("%0d loc%0d rsp %s src %0d addr %h mshr %0d way %0d bank %0d valid_line %b dirty %b",
                   tb_cycle, bankset,
                   response_op.name(),
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.src,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.addr,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.mshr,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.way,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.bank,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.valid_line,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.response_q.dirty);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.fill_sent) begin
          $display("%0d loc%0d fill_sent mshr %0d", tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.fill_sent_i.mshr);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_valid &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_ready) begin
          $display("%0d loc%0d cmd %s addr %h bank %0d way %0d mshr %0d valid_line %b core %0d txn %0d",
                   tb_cycle, bankset,
                   command_op.name(),
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.addr,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.bank,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.way,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.mshr,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.valid_line,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.core,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_cmd.request_in_flit.hdr.txn);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_valid_q &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_done) begin
          $display("%0d loc%0d lookup %s replay %b result %s wait %s %0d bank %0d way %0d migrating %b",
                   tb_cycle, bankset,
                   op_text(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_op_q),
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_replay_q,
                   result.name(),
                   wait_kind.name(),
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.conflict_wait_o.index,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_bank_q,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_way_q,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_lookup.s2_migrating_q);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.report_i) begin
          $display("%0d loc%0d parity report %s", tb_cycle, bankset,
                   op_text(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.report_op));
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.hold_i) begin
          $display("%0d loc%0d parity hold %s wait %s %0d", tb_cycle, bankset,
                   op_text(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.hold_op_i),
                   hold_kind.name(),
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.hold_wait_i.index);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.op_take_i) begin
          $display("%0d loc%0d parity take %s", tb_cycle, bankset,
                   op_text(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_parity.op_o));
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_o) begin
          $display("%0d loc%0d commit set %0d moving bank %0d way %0d tag %h victim bank %0d way %0d valid %b tag %h",
                   tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_set_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_bank_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_way_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_tag_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_bank_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_way_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_valid_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_tag_o);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_valid_i &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_ready_o) begin
          $display("%0d loc%0d migration start slot %0d line %h source %0d way %0d destination %0d",
                   tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i.slot,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i.line,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i.source,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i.way,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i.destination);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_valid_o) begin
          $display("%0d loc%0d migration answer slot %0d taken %b", tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_slot_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_taken_o);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_cancel_o != '0) begin
          $display("%0d loc%0d migration cancel %b", tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_cancel_o);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_valid_o) begin
          $display("%0d loc%0d migration done slot %0d committed %b", tb_cycle, bankset,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_slot_o,
                   tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_committed_o);
        end
      end
    end

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_yard
      always @(posedge clk_i) begin
        if (rst_ni && active() &&
            tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.parity_valid_o) begin
          $display("%0d bank%0d.%0d parity event addr %h", tb_cycle, bankset, core,
                   tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.parity_addr_o);
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni && active() && tb_top.dut.g_bankset[bankset].g_present.u_hub.parity_valid_o) begin
        $display("%0d bank%0d.%0d parity event addr %h", tb_cycle, bankset, NUM_CORES,
                 tb_top.dut.g_bankset[bankset].g_present.u_hub.parity_addr_o);
      end
    end
  end

endmodule
