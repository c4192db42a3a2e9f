// stamps the miss register events of every locator and memory interface into tb_lifetime
module tb_lifetime_probe
  import cm_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned NUM_MSHRS = 16
) (
    input logic clk_i
);

  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_locator
    always @(posedge clk_i) begin
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.alloc_i) begin
        tb_lifetime::alloc(
            bankset, int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.free_index_o),
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.alloc_op_i.addr);
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.issue_ready_i) begin
        tb_lifetime::issue(
            bankset, int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.issue_index_o));
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.victim_i) begin
        tb_lifetime::victim(
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.victim_valid_line_i);
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.victim_done_i) begin
        tb_lifetime::victim_done(
            bankset,
            int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.victim_done_mshr_i));
      end
      if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.fill_sent_i) begin
        tb_lifetime::fill_sent(
            bankset,
            int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.fill_sent_mshr_i));
      end
      for (int unsigned mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.free_event_o[mshr]) begin
          tb_lifetime::free(bankset, mshr);
        end
      end
    end

    // occupancy
    always @(posedge clk_i) begin
      int unsigned waiting;
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.valid_q[entry] &&
            !tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.issued_q[entry]) begin
          if (!tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.read_q[entry]) begin
            tb_lifetime::unissued(1);
          end else if (!tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.wb_available_i) begin
            tb_lifetime::unissued(0);
          end else if (!tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.cmd_available_i[
              tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.target_q[entry]]) begin
            tb_lifetime::unissued(2);
          end else if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.set_pending[entry]) begin
            tb_lifetime::unissued(3);
          end else begin
            tb_lifetime::unissued(4);
          end
        end
      end
      waiting = 0;
      for (int unsigned entry = 0; entry < cm_locator_pkg::CONFLICT_DEPTH; entry++) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_conflict.valid_q[entry] &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_conflict.head_q[entry] &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.u_conflict.wait_q[entry].kind ==
            cm_locator_pkg::WAIT_MSHR_FREE) begin
          waiting++;
        end
      end
      tb_lifetime::sample (
          $countones(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.valid_q), $countones(
          tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.valid_q &
                     ~tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.issued_q
          ), waiting, int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_mshr.free_any_o),
          int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_conflict.used_q),
          int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_input_queue.count_q));
    end
  end

  for (genvar port = 0; port < MEM_PORTS; port++) begin : g_port
    for (genvar source = 0; source < 2; source++) begin : g_source
      always @(posedge clk_i) begin
        if (tb_top.dut.g_mem[port].u_mem_if.read_push[source]) begin
          tb_lifetime::intake(
              addr_bankset(tb_top.dut.g_mem[port].u_mem_if.read_push_data[source].addr, NUM_BANKSETS
              ), int'(tb_top.dut.g_mem[port].u_mem_if.read_push_data[source].mshr));
        end
      end
    end

    always @(posedge clk_i) begin
      if (tb_top.m_axi_arvalid[port] && tb_top.m_axi_arready[port]) begin
        tb_lifetime::address(port, int'(tb_top.m_axi_arid[port]),
                             tb_addr_t'(tb_top.m_axi_araddr[port] >> LINE_OFFSET_W));
      end
      if (tb_top.m_axi_rvalid[port] && tb_top.m_axi_rready[port] && tb_top.m_axi_rlast[port]) begin
        tb_lifetime::read_last(port, int'(tb_top.m_axi_rid[port]));
      end
    end
  end

endmodule
