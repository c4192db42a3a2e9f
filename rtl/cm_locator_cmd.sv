`include "cm_assert.svh"

module cm_locator_cmd
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 8,
    localparam int unsigned TARGETS   = loc_targets(NUM_CORES)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,

    // forwarded requests and parity evictions from the lookup pipeline
    input  logic           lookup_valid_i,
    input  cm_hdr_t        lookup_hdr_i,
    input  cm_loc_target_t lookup_target_i,
    output logic           lookup_ready_o,

    // migration commands, ahead of misses and lookups
    input  logic           mig_valid_i,
    input  cm_flit_t       mig_flit_i,
    input  cm_loc_target_t mig_target_i,
    input  logic           mig_credit_i,
    output logic           mig_ready_o,

    // misses ready to go
    input  logic           issue_valid_i,
    input  cm_mshr_t       issue_index_i,
    input  cm_laddr_t      issue_addr_i,
    input  cm_req_e        issue_req_i,
    input  cm_core_t       issue_core_i,
    input  cm_txn_t        issue_txn_i,
    input  cm_bank_t       issue_bank_i,
    input  cm_loc_target_t issue_target_i,
    input  cm_fill_t       issue_fill_i,
    output logic           issue_ready_o,

    // memory read of a new miss, on its own wires to the memory interface
    input  logic          read_take_i,
    input  cm_mshr_t      read_mshr_i,
    input  cm_laddr_t     read_addr_i,
    input  cm_fill_t      read_fill_i,
    input  cm_bank_t      read_bank_i,
    output logic          read_open_o,
    output cm_miss_read_t read_o,

    // stale acknowledgments and returned request credits
    input  logic     ack_valid_i,
    input  cm_hdr_t  ack_hdr_i,
    output logic     ack_ready_o,
    input  logic     owed_valid_i,
    input  cm_core_t owed_core_i,
    output logic     owed_sent_o,
    input  logic     maint_valid_i,
    input  cm_hdr_t  maint_hdr_i,
    output logic     maint_ready_o,

    // credit pools
    input  logic           [TARGETS-1:0] cmd_available_i,
    input  logic                         wb_available_i,
    output logic                         cmd_take_o,
    output cm_loc_target_t               cmd_take_target_o,
    output logic                         fill_take_o,
    output logic                         wb_take_o,

    // endpoint transmit side
    output logic     [NUM_CLASSES-1:0] ep_tx_valid_o,
    output cm_flit_t                   ep_tx_flit_o [NUM_CLASSES],
    // The snoop class is never sent, so its ready is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NUM_CLASSES-1:0] ep_tx_ready_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned TARGET_INDEX_W = $clog2(TARGETS);

  typedef logic [TARGET_INDEX_W-1:0] target_index_t;

  logic      request_in_valid;
  logic      request_in_ready;
  cm_flit_t  request_in_flit;
  logic      request_out_valid;
  cm_flit_t  request_out_flit;
  logic      response_in_valid;
  logic      response_in_ready;
  cm_hdr_t   response_in_hdr;
  logic      response_out_valid;
  cm_hdr_t   response_out_hdr;

  logic      lookup_want;

  logic      lookup_evict;
  logic      lookup_maint;
  logic      issue_win;
  logic      prefer_lookup_q;
  logic      prefer_lookup_d;
  cm_hdr_t   allocate_hdr;
  cm_hdr_t   credit_hdr;
  logic      read_valid_q;
  cm_laddr_t read_addr_q;
  cm_mshr_t  read_mshr_q;
  cm_fill_t  read_fill_q;
  cm_bank_t  read_bank_q;

  // An Upgrade that misses is allocated as a ReadUnique.
  always_comb begin
    allocate_hdr = '0;
    allocate_hdr.cls = CLASS_REQ;
    allocate_hdr.dst = ep_bank(issue_bank_i, bankset_i, NUM_CORES);
    allocate_hdr.src = ep_locator(bankset_i);
    allocate_hdr.op = OP_ALLOCATE;
    allocate_hdr.addr = issue_addr_i;
    allocate_hdr.req = (issue_req_i == REQ_UPGRADE) ? REQ_READ_UNIQUE : issue_req_i;
    allocate_hdr.core = issue_core_i;
    allocate_hdr.txn = issue_txn_i;
    allocate_hdr.mshr = issue_index_i;
    allocate_hdr.fill = issue_fill_i;
    allocate_hdr.bank = issue_bank_i;
    allocate_hdr.state = (issue_req_i == REQ_READ_SHARED) ? MESI_E : MESI_M;
    allocate_hdr.last = 1'b1;
  end

  always_comb begin
    credit_hdr = '0;
    credit_hdr.cls = CLASS_RSP;
    credit_hdr.dst = ep_core(owed_core_i);
    credit_hdr.src = ep_locator(bankset_i);
    credit_hdr.op = OP_CREDIT;
    credit_hdr.core = owed_core_i;
    credit_hdr.credit = CREDIT_LOC_REQ;
    credit_hdr.last = 1'b1;
  end

  // After an Allocate the lookup gets the next turn.
  // parity evictions and maintenance may write the line back, so they hold a write-back credit
  assign lookup_evict = lookup_hdr_i.op == OP_MAINT_WAY ||
      (lookup_hdr_i.op == OP_PARITY_EVICT && lookup_hdr_i.valid_line);
  assign lookup_want = lookup_valid_i && cmd_available_i[target_index_t'(lookup_target_i)] &&
      (!lookup_evict || wb_available_i);
  // No miss issues while a maintenance command waits, so that no new victim choice can be
  // pending in its bank and set when it goes.
  assign lookup_maint = lookup_valid_i && lookup_hdr_i.op == OP_MAINT_WAY;
  assign issue_win = issue_valid_i && !lookup_maint && !(lookup_want && prefer_lookup_q);

  always_comb begin
    request_in_valid = 1'b0;
    request_in_flit = '{hdr: lookup_hdr_i, data: '0};
    lookup_ready_o = 1'b0;
    issue_ready_o = 1'b0;
    mig_ready_o = 1'b0;
    prefer_lookup_d = prefer_lookup_q;

    if (mig_valid_i) begin
      request_in_valid = 1'b1;
      request_in_flit = mig_flit_i;
      mig_ready_o = request_in_ready;
    end else if (issue_win) begin
      request_in_valid = 1'b1;
      request_in_flit.hdr = allocate_hdr;
      issue_ready_o = request_in_ready;
      prefer_lookup_d = request_in_ready || prefer_lookup_q;
    end else if (lookup_want) begin
      request_in_valid = 1'b1;
      lookup_ready_o   = request_in_ready;
      prefer_lookup_d  = !request_in_ready && prefer_lookup_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_lookup_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      prefer_lookup_q <= prefer_lookup_d;
      read_valid_q <= read_take_i;
    end
  end

  // memory read, registered at the locator, at most every other cycle
  assign read_open_o = !read_valid_q;

  always_ff @(posedge clk_i) begin
    if (read_take_i) begin
      read_addr_q <= read_addr_i;
      read_mshr_q <= read_mshr_i;
      read_fill_q <= read_fill_i;
      read_bank_q <= read_bank_i;
    end
  end

  always_comb begin
    read_o = '0;
    read_o.valid = read_valid_q;
    if (read_valid_q) begin
      read_o.addr = read_addr_q;
      read_o.mshr = read_mshr_q;
      read_o.fill = read_fill_q;
      read_o.bank = read_bank_q;
    end
  end

  // miss credits taken together
  assign cmd_take_o = issue_ready_o || lookup_ready_o || (mig_ready_o && mig_credit_i);
  always_comb begin
    cmd_take_target_o = lookup_target_i;
    if (issue_ready_o) begin
      cmd_take_target_o = issue_target_i;
    end else if (mig_ready_o) begin
      cmd_take_target_o = mig_target_i;
    end
  end
  assign fill_take_o = read_take_i;
  assign wb_take_o   = issue_ready_o || (lookup_ready_o && lookup_evict);

  cm_fifo #(
      .T    (cm_flit_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_request_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (request_in_valid),
      .in_ready_o (request_in_ready),
      .in_data_i  (request_in_flit),
      .out_valid_o(request_out_valid),
      .out_ready_i(ep_tx_ready_i[CLASS_REQ]),
      .out_data_o (request_out_flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // stale acknowledgments first, then maintenance messages
  always_comb begin
    response_in_valid = ack_valid_i || maint_valid_i || owed_valid_i;
    response_in_hdr = ack_valid_i ? ack_hdr_i : (maint_valid_i ? maint_hdr_i : credit_hdr);
    ack_ready_o = ack_valid_i && response_in_ready;
    maint_ready_o = !ack_valid_i && maint_valid_i && response_in_ready;
    owed_sent_o = !ack_valid_i && !maint_valid_i && owed_valid_i && response_in_ready;
  end

  cm_fifo #(
      .T    (cm_hdr_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_response_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (response_in_valid),
      .in_ready_o (response_in_ready),
      .in_data_i  (response_in_hdr),
      .out_valid_o(response_out_valid),
      .out_ready_i(ep_tx_ready_i[CLASS_RSP]),
      .out_data_o (response_out_hdr),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // no snoops, and data only in Installs
  always_comb begin
    ep_tx_valid_o = '0;
    ep_tx_valid_o[CLASS_REQ] = request_out_valid;
    ep_tx_valid_o[CLASS_RSP] = response_out_valid;
    ep_tx_flit_o[CLASS_REQ] = request_out_flit;
    ep_tx_flit_o[CLASS_SNP] = '0;
    ep_tx_flit_o[CLASS_RSP] = '{hdr: response_out_hdr, data: '0};
  end

  `CM_ASSERT_KNOWN(cmd_control_known, {lookup_valid_i, issue_valid_i, read_take_i, ack_valid_i,
                                       owed_valid_i, maint_valid_i})
  `CM_ASSERT_ONEHOT0(cmd_two_takes, {issue_ready_o, lookup_ready_o, mig_ready_o})
  `CM_ASSERT_NEVER(cmd_issue_past_maintenance, issue_ready_o && lookup_maint)
  `CM_ASSERT_NEVER(cmd_read_back_to_back, read_take_i && read_valid_q)
  `CM_ASSERT(cmd_read_follows_take, read_o.valid |-> $past(read_take_i))
  `CM_ASSERT(cmd_mig_has_credit,
             (mig_ready_o && mig_credit_i) |-> cmd_available_i[target_index_t'(mig_target_i)])
  `CM_ASSERT(cmd_lookup_has_credit,
             lookup_ready_o |-> cmd_available_i[target_index_t'(lookup_target_i)])
  `CM_ASSERT(cmd_request_class, request_in_valid |-> (request_in_flit.hdr.cls == CLASS_REQ))
  `CM_ASSERT(cmd_response_class, response_in_valid |-> (response_in_hdr.cls == CLASS_RSP))
  `CM_ASSERT_HANDSHAKE(cmd_tx_request, ep_tx_valid_o[CLASS_REQ], ep_tx_ready_i[CLASS_REQ],
                       request_out_flit)
  `CM_ASSERT_HANDSHAKE(cmd_tx_response, ep_tx_valid_o[CLASS_RSP], ep_tx_ready_i[CLASS_RSP],
                       response_out_hdr)

endmodule
