`include "cm_assert.svh"

module cm_maint_ops
  import cm_pkg::*;
  import cm_reg_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // operation from the registers
    input  logic                             start_i,
    input  cm_maint_e                        op_i,
    input  cm_maint_target_e                 target_i,
    input  cm_laddr_t                        line_i,
    input  cm_bankset_t                      bankset_i,
    input  cm_bank_t                         bank_i,
    input  logic             [MAX_SET_W-1:0] set_i,
    input  cm_way_t                          way_i,
    output logic                             busy_o,
    output logic                             done_o,

    // write-back drain of the memory interfaces
    output logic drain_request_o,
    input  logic drain_done_i,

    // fabric endpoint
    output logic       tx_valid_o,
    output cm_flit_t   tx_flit_o,
    input  logic       tx_ready_i,
    input  logic       rx_valid_i,
    input  cm_op_e     rx_op_i,
    input  cm_ep_t     rx_src_i,
    input  cm_credit_e rx_credit_i
);

  typedef logic [NUM_BANKSETS-1:0] mask_t;

  localparam int unsigned BANKSET_INDEX_W = (NUM_BANKSETS > 1) ? $clog2(NUM_BANKSETS) : 1;

  typedef logic [BANKSET_INDEX_W-1:0] bankset_index_t;

  // one request per named bankset, one credit per locator
  logic                             busy_q;
  logic                             drain_q;
  logic                             answered;
  mask_t                            pending_q;
  mask_t                            waiting_q;
  mask_t                            credit_q;
  mask_t                            credit_return;
  mask_t                            done_return;
  cm_maint_e                        op_q;
  cm_maint_target_e                 target_q;
  cm_laddr_t                        line_q;
  cm_bank_t                         bank_q;
  cm_way_t                          way_q;
  logic             [MAX_SET_W-1:0] set_q;
  mask_t                            named;

  always_comb begin
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      case (target_i)
        MAINT_TARGET_ADDRESS:
        named[bankset] = (addr_bankset(line_i, NUM_BANKSETS) == cm_bankset_t'(bankset));
        MAINT_TARGET_WAY: named[bankset] = (bankset_i == cm_bankset_t'(bankset));
        default: named[bankset] = 1'b1;
      endcase
    end
  end

  // answers from the locators
  logic           rx_locator;
  bankset_index_t rx_bankset;

  assign rx_locator = rx_valid_i && rx_src_i >= EP_LOC_BASE &&
                      rx_src_i < EP_LOC_BASE + cm_ep_t'(NUM_BANKSETS);
  assign rx_bankset = bankset_index_t'(rx_src_i - EP_LOC_BASE);

  always_comb begin
    credit_return = '0;
    done_return   = '0;
    if (rx_locator && rx_op_i == OP_CREDIT && rx_credit_i == CREDIT_MAINT) begin
      credit_return[rx_bankset] = 1'b1;
    end
    if (rx_locator && rx_op_i == OP_MAINT_DONE) begin
      done_return[rx_bankset] = 1'b1;
    end
  end

  // next request, registered so that the flit holds while the mesh stalls
  logic           send_any;
  bankset_index_t send_bankset;
  logic           tx_valid_q;
  cm_hdr_t        tx_hdr_q;
  cm_hdr_t        send_hdr;
  logic           load;

  always_comb begin
    send_any = 1'b0;
    send_bankset = '0;
    for (int bankset = NUM_BANKSETS - 1; bankset >= 0; bankset--) begin
      if (pending_q[bankset] && credit_q[bankset]) begin
        send_any = 1'b1;
        send_bankset = bankset_index_t'(bankset);
      end
    end
  end

  always_comb begin
    send_hdr = '0;
    send_hdr.cls = CLASS_REQ;
    send_hdr.dst = ep_locator(cm_bankset_t'(send_bankset));
    send_hdr.src = EP_MAINT;
    send_hdr.op = OP_MAINT_REQ;
    send_hdr.maint = op_q;
    send_hdr.last = 1'b1;
    case (target_q)
      MAINT_TARGET_ADDRESS: send_hdr.addr = line_q;
      MAINT_TARGET_WAY: begin
        send_hdr.addr = addr_join('0, set_q, cm_bankset_t'(send_bankset), NUM_BANKSETS, BANK_KB);
        send_hdr.bank = bank_q;
        send_hdr.way = way_q;
        send_hdr.valid_line = 1'b1;
      end
      default: send_hdr.keep = 1'b1;
    endcase
  end

  assign load = send_any && (!tx_valid_q || tx_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      drain_q <= 1'b0;
      pending_q <= '0;
      waiting_q <= '0;
      credit_q <= '1;
      tx_valid_q <= 1'b0;
      op_q <= MAINT_CLEAN;
      target_q <= MAINT_TARGET_ADDRESS;
      line_q <= '0;
      bank_q <= '0;
      way_q <= '0;
      set_q <= '0;
    end else begin
      credit_q  <= credit_q | credit_return;
      waiting_q <= waiting_q & ~done_return;
      if (load) begin
        pending_q[send_bankset] <= 1'b0;
        credit_q[send_bankset]  <= 1'b0;
      end
      if (load) begin
        tx_valid_q <= 1'b1;
      end else if (tx_ready_i) begin
        tx_valid_q <= 1'b0;
      end
      if (start_i) begin
        busy_q <= 1'b1;
        pending_q <= named;
        waiting_q <= named;
        op_q <= op_i;
        target_q <= target_i;
        line_q <= line_i;
        bank_q <= bank_i;
        way_q <= way_i;
        set_q <= set_i;
      end else if (done_o) begin
        busy_q <= 1'b0;
      end
      if (done_o) begin
        drain_q <= 1'b0;
      end else if (answered && !drain_done_i) begin
        drain_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      tx_hdr_q <= send_hdr;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_flit_o = '{hdr: tx_hdr_q, data: '0};
  // Every locator has answered, so each write-back of the operation holds an entry of a
  // write-back buffer or has been issued. DONE waits until memory has answered each of them.
  assign answered = busy_q && pending_q == '0 && waiting_q == '0 && !tx_valid_q;
  assign drain_request_o = drain_q;
  assign done_o = drain_q && drain_done_i;
  assign busy_o = busy_q;

  `CM_ASSERT_KNOWN(ops_control_known, {start_i, rx_valid_i, tx_valid_o})
  `CM_ASSERT_NEVER(ops_start_while_busy, start_i && busy_q)
  `CM_ASSERT_NEVER(ops_drain_idle, drain_q && !answered)
  `CM_ASSERT_NEVER(ops_credit_overflow, (credit_return & credit_q) != '0)
  `CM_ASSERT_NEVER(ops_done_unexpected, (done_return & ~waiting_q) != '0)
  `CM_ASSERT_NEVER(ops_done_before_send, (done_return & pending_q) != '0)
  `CM_ASSERT(ops_rx_known, rx_valid_i |-> (rx_op_i inside {OP_CREDIT, OP_MAINT_DONE} && rx_locator))
  `CM_ASSERT_HANDSHAKE(ops_tx, tx_valid_o, tx_ready_i, tx_hdr_q)
  `CM_COVER(ops_flush_started, start_i && target_i == MAINT_TARGET_FLUSH)

endmodule
