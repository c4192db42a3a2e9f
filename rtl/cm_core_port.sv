`include "cm_assert.svh"

module cm_core_port
  import cm_pkg::*;
  import cm_core_port_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cm_core_t core_i,
    input logic     init_done_i,

    // core request channel
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  cm_core_req_t req_i,

    // core snoop channel
    output logic         snp_valid_o,
    input  logic         snp_ready_i,
    output cm_core_snp_t snp_o,

    // core snoop response channel
    input  logic             snp_rsp_valid_i,
    output logic             snp_rsp_ready_o,
    input  cm_core_snp_rsp_t snp_rsp_i,

    // core response channel
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output cm_core_rsp_t rsp_o,

    // core upstream data channel
    input  logic           wdata_valid_i,
    output logic           wdata_ready_o,
    input  cm_core_wdata_t wdata_i,

    // fabric endpoint, with a mesh intake and a local intake from the own yard banks
    output logic     [NUM_CLASSES-1:0] ep_tx_valid_o,
    output cm_flit_t                   ep_tx_flit_o [ NUM_CLASSES],
    input  logic     [NUM_CLASSES-1:0] ep_tx_ready_i,
    input  logic                       ep_rx_valid_i[CORE_INTAKES],
    input  cm_flit_t                   ep_rx_flit_i [CORE_INTAKES],
    output logic     [NUM_CLASSES-1:0] ep_rx_ready_o[CORE_INTAKES],

    // completed requests
    output cm_event_t event_o
);

  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned SOURCE_WB = 0;
  localparam int unsigned SOURCE_SNOOP = 1;
  localparam int unsigned SOURCE_FENCE = 2;
  localparam int unsigned RETURN_W = $clog2(CORE_INTAKES + 1);

  typedef logic [RETURN_W-1:0] return_t;

  // request acceptance
  logic alloc_ready;
  logic wb_free;
  logic accept;
  logic accept_wb;

  assign req_ready_o = init_done_i && alloc_ready && ((req_i.op != REQ_WRITEBACK) || wb_free);
  assign accept = req_valid_i && req_ready_o;
  assign accept_wb = accept && (req_i.op == REQ_WRITEBACK);

  // upstream beats always have a buffer reserved by their request or snoop answer
  logic wb_beat;
  logic snoop_beat;

  assign wdata_ready_o = init_done_i;
  assign wb_beat = wdata_valid_i && wdata_ready_o && (wdata_i.kind == WDATA_WRITEBACK);
  assign snoop_beat = wdata_valid_i && wdata_ready_o && (wdata_i.kind == WDATA_SNOOP);

  // receive side, one flit per intake
  cm_hdr_t                    rx_hdr            [CORE_INTAKES];
  logic    [CORE_INTAKES-1:0] rx_rsp;
  logic    [CORE_INTAKES-1:0] rx_snoop;
  logic    [CORE_INTAKES-1:0] rx_ordered;
  logic    [CORE_INTAKES-1:0] rx_locator_credit;
  logic    [CORE_INTAKES-1:0] snoop_ready;
  cm_txn_t                    rx_txn            [CORE_INTAKES];
  cm_ep_t                     rx_src            [CORE_INTAKES];

  for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake
    assign rx_hdr[intake] = ep_rx_flit_i[intake].hdr;
    assign rx_txn[intake] = rx_hdr[intake].txn;
    assign rx_src[intake] = rx_hdr[intake].src;
    assign rx_rsp[intake] = ep_rx_valid_i[intake] && (rx_hdr[intake].cls == CLASS_RSP);
    assign rx_snoop[intake] = ep_rx_valid_i[intake] && (rx_hdr[intake].cls == CLASS_SNP);
    assign rx_ordered[intake] = rx_rsp[intake] && (rx_hdr[intake].op == OP_INV_ORDERED);
    assign rx_locator_credit[intake] = rx_rsp[intake] && (rx_hdr[intake].op == OP_CREDIT) &&
        (rx_hdr[intake].credit == CREDIT_LOC_REQ);

    assign ep_rx_ready_o[intake][CLASS_REQ] = 1'b0;
    assign ep_rx_ready_o[intake][CLASS_SNP] = snoop_ready[intake];
    assign ep_rx_ready_o[intake][CLASS_RSP] = 1'b1;

    `CM_ASSERT_NEVER(core_port_request_class_in,
                     ep_rx_valid_i[intake] && (rx_hdr[intake].cls == CLASS_REQ))
    `CM_ASSERT(core_port_rx_class_ready,
               ep_rx_valid_i[intake] |-> ep_rx_ready_o[intake][rx_hdr[intake].cls])
    `CM_ASSERT(core_port_rsp_op,
               rx_rsp[intake] |-> (rx_hdr[intake].op inside {OP_RSP_DATA, OP_RSP_ACK, OP_RSP_MISS, OP_RSP_RETRY, OP_RSP_PULL, OP_INV_ORDERED, OP_CREDIT}))
    `CM_ASSERT(core_port_credit_kind,
               (rx_rsp[intake] && (rx_hdr[intake].op == OP_CREDIT)) |-> rx_locator_credit[intake])
  end

  // end-to-end credits
  logic         [MAX_BANKSETS-1:0]                   yard_credit;
  logic         [MAX_BANKSETS-1:0][HUB_SUBBANKS-1:0] hub_credit;
  logic         [MAX_BANKSETS-1:0]                   locator_credit;
  logic                                              issue_valid;
  logic                                              issue_far;
  cm_txn_t                                           issue_slot;
  cm_core_req_t                                      issue_req;
  cm_bankset_t                                       issue_bankset;
  cm_subbank_t                                       issue_subbank;
  logic         [CORE_INTAKES-1:0]                   yard_return;
  logic         [CORE_INTAKES-1:0]                   hub_return;
  cm_bankset_t                                       return_bankset [CORE_INTAKES];
  cm_subbank_t                                       return_subbank [CORE_INTAKES];

  for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_bankset
    if (bankset < NUM_BANKSETS) begin : g_present
      logic yard_take;
      return_t yard_give;
      logic locator_take;
      return_t locator_give;
      logic [$clog2(YARD_REQ_CREDITS+1)-1:0] yard_count;
      logic [$clog2(LOC_REQ_CREDITS+1)-1:0] locator_count;
      logic unused_count;

      assign yard_take = issue_valid && !issue_far && (issue_bankset == cm_bankset_t'(bankset));
      assign locator_take = issue_valid && issue_far && (issue_bankset == cm_bankset_t'(bankset));

      // both intakes can return a credit of one pool in the same cycle
      always_comb begin
        yard_give = '0;
        locator_give = '0;
        for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
          yard_give = yard_give + return_t'(yard_return[intake] &&
                                            (return_bankset[intake] == cm_bankset_t'(bankset)));
          locator_give = locator_give + return_t'(rx_locator_credit[intake] &&
                                                  (rx_src[intake] == ep_locator(
              cm_bankset_t'(bankset))));
        end
      end

      cm_credit_counter #(
          .CREDITS   (YARD_REQ_CREDITS),
          .MAX_RETURN(CORE_INTAKES)
      ) u_yard_credits (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .take_i     (yard_take),
          .return_i   (yard_give),
          .available_o(yard_credit[bankset]),
          .count_o    (yard_count)
      );

      cm_credit_counter #(
          .CREDITS   (LOC_REQ_CREDITS),
          .MAX_RETURN(CORE_INTAKES)
      ) u_locator_credits (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .take_i     (locator_take),
          .return_i   (locator_give),
          .available_o(locator_credit[bankset]),
          .count_o    (locator_count)
      );

      // the counts feed only the credit assertions inside the counters
      assign unused_count = ^{yard_count, locator_count};

      for (genvar subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin : g_subbank
        logic hub_take;
        return_t hub_give;
        logic [$clog2(HUB_REQ_CREDITS+1)-1:0] hub_count;
        logic unused_hub_count;

        assign hub_take = yard_take && (issue_subbank == cm_subbank_t'(subbank));
        always_comb begin
          hub_give = '0;
          for (int unsigned intake = 0; intake < CORE_INTAKES; intake++) begin
            hub_give = hub_give + return_t'(hub_return[intake] &&
                                            (return_bankset[intake] == cm_bankset_t'(bankset)) &&
                                            (return_subbank[intake] == cm_subbank_t'(subbank)));
          end
        end

        cm_credit_counter #(
            .CREDITS   (HUB_REQ_CREDITS),
            .MAX_RETURN(CORE_INTAKES)
        ) u_hub_credits (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .take_i     (hub_take),
            .return_i   (hub_give),
            .available_o(hub_credit[bankset][subbank]),
            .count_o    (hub_count)
        );

        assign unused_hub_count = ^hub_count;
      end
    end else begin : g_absent
      assign yard_credit[bankset] = 1'b0;
      assign hub_credit[bankset] = '0;
      assign locator_credit[bankset] = 1'b0;
    end
  end

  // reorder buffer
  logic            [CORE_INTAKES-1:0] pull_valid;
  logic            [CORE_INTAKES-1:0] release_valid;
  cm_laddr_t                          snoop_addr;
  cm_snoop_match_t                    snoop_match;
  logic                               lower_valid;
  cm_mesi_e                           lower_grant;
  logic                               give_valid;
  cm_laddr_t                          fence_addr    [CORE_INTAKES];
  cm_slot_mask_t                      fence_match   [CORE_INTAKES];
  cm_slot_mask_t                      near_wait;
  logic                               issue_enable;
  cm_txn_t                            alloc_slot;

  cm_core_port_rob #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_i           (core_i),
      .alloc_valid_i    (accept),
      .alloc_req_i      (req_i),
      .alloc_ready_o    (alloc_ready),
      .alloc_slot_o     (alloc_slot),
      .yard_credit_i    (yard_credit),
      .hub_credit_i     (hub_credit),
      .locator_credit_i (locator_credit),
      .issue_enable_i   (issue_enable),
      .issue_valid_o    (issue_valid),
      .issue_far_o      (issue_far),
      .issue_slot_o     (issue_slot),
      .issue_req_o      (issue_req),
      .issue_bankset_o  (issue_bankset),
      .issue_subbank_o  (issue_subbank),
      .answer_valid_i   (rx_rsp),
      .answer_flit_i    (ep_rx_flit_i),
      .yard_return_o    (yard_return),
      .hub_return_o     (hub_return),
      .return_bankset_o (return_bankset),
      .return_subbank_o (return_subbank),
      .pull_valid_o     (pull_valid),
      .release_valid_o  (release_valid),
      .snoop_addr_i     (snoop_addr),
      .snoop_match_o    (snoop_match),
      .lower_valid_i    (lower_valid),
      .lower_grant_i    (lower_grant),
      .give_valid_i     (give_valid),
      .snoop_out_valid_i(snp_valid_o),
      .snoop_out_addr_i (snp_o.addr),
      .snoop_taken_i    (snp_valid_o && snp_ready_i),
      .fence_addr_i     (fence_addr),
      .fence_match_o    (fence_match),
      .near_wait_o      (near_wait),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_o            (rsp_o),
      .event_o          (event_o)
  );

  // request class output register
  logic     req_tx_valid_q;
  cm_flit_t req_tx_flit_q;
  cm_flit_t issue_flit;

  assign issue_enable = !req_tx_valid_q || ep_tx_ready_i[CLASS_REQ];

  // the edge node copies a near probe to the hub sub-bank of its line
  always_comb begin
    issue_flit = '0;
    issue_flit.hdr.cls = CLASS_REQ;
    issue_flit.hdr.dst = issue_far ? ep_locator(issue_bankset) : ep_yard(core_i, issue_bankset);
    issue_flit.hdr.src = ep_core(core_i);
    issue_flit.hdr.op = issue_far ? OP_REQ_FAR : OP_REQ_NEAR;
    issue_flit.hdr.addr = issue_req.addr;
    issue_flit.hdr.req = issue_req.op;
    issue_flit.hdr.core = core_i;
    issue_flit.hdr.txn = issue_slot;
    issue_flit.hdr.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_tx_valid_q <= 1'b0;
    end else if (issue_enable) begin
      req_tx_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_enable && issue_valid) begin
      req_tx_flit_q <= issue_flit;
    end
  end

  // WriteBack buffers
  logic     wb_tx_valid;
  cm_flit_t wb_tx_flit;
  logic     wb_tx_take;

  cm_core_port_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_i         (core_i),
      .alloc_valid_i  (accept_wb),
      .alloc_slot_i   (alloc_slot),
      .alloc_addr_i   (req_i.addr),
      .free_o         (wb_free),
      .beat_valid_i   (wb_beat),
      .beat_i         (wdata_i),
      .pull_valid_i   (pull_valid),
      .pull_slot_i    (rx_txn),
      .pull_dst_i     (rx_src),
      .release_valid_i(release_valid),
      .release_slot_i (rx_txn),
      .tx_valid_o     (wb_tx_valid),
      .tx_flit_o      (wb_tx_flit),
      .tx_take_i      (wb_tx_take)
  );

  // snoops and fences
  logic     snoop_tx_valid;
  cm_flit_t snoop_tx_flit;
  logic     snoop_tx_take;
  logic     fence_tx_valid;
  cm_flit_t fence_tx_flit;
  logic     fence_tx_take;

  cm_core_port_snoop u_snoop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_i          (core_i),
      .snoop_valid_i   (rx_snoop),
      .ordered_valid_i (rx_ordered),
      .rx_flit_i       (ep_rx_flit_i),
      .snoop_ready_o   (snoop_ready),
      .snoop_addr_o    (snoop_addr),
      .snoop_match_i   (snoop_match),
      .lower_valid_o   (lower_valid),
      .lower_grant_o   (lower_grant),
      .give_valid_o    (give_valid),
      .fence_addr_o    (fence_addr),
      .fence_match_i   (fence_match),
      .near_wait_i     (near_wait),
      .snp_valid_o     (snp_valid_o),
      .snp_ready_i     (snp_ready_i),
      .snp_o           (snp_o),
      .snp_rsp_valid_i (snp_rsp_valid_i),
      .snp_rsp_ready_o (snp_rsp_ready_o),
      .snp_rsp_i       (snp_rsp_i),
      .beat_valid_i    (snoop_beat),
      .beat_i          (wdata_i),
      .rsp_tx_valid_o  (snoop_tx_valid),
      .rsp_tx_flit_o   (snoop_tx_flit),
      .rsp_tx_take_i   (snoop_tx_take),
      .fence_tx_valid_o(fence_tx_valid),
      .fence_tx_flit_o (fence_tx_flit),
      .fence_tx_take_i (fence_tx_take)
  );

  // response class output, one message at a time
  logic     [RSP_SOURCES-1:0] source_valid;
  cm_flit_t                   source_flit    [RSP_SOURCES];
  logic     [RSP_SOURCES-1:0] source_grant;
  logic     [RSP_SOURCES-1:0] source_take;
  logic     [RSP_SOURCES-1:0] source_request;
  logic     [RSP_SOURCES-1:0] lock_q;
  cm_flit_t                   chosen_flit;
  logic                       rsp_tx_valid_q;
  cm_flit_t                   rsp_tx_flit_q;
  logic                       rsp_load;

  assign source_valid[SOURCE_WB] = wb_tx_valid;
  assign source_valid[SOURCE_SNOOP] = snoop_tx_valid;
  assign source_valid[SOURCE_FENCE] = fence_tx_valid;
  assign source_flit[SOURCE_WB] = wb_tx_flit;
  assign source_flit[SOURCE_SNOOP] = snoop_tx_flit;
  assign source_flit[SOURCE_FENCE] = fence_tx_flit;

  // the second flit of a message follows its first with nothing in between
  assign source_request = (lock_q != '0) ? (source_valid & lock_q) : source_valid;
  assign rsp_load = (!rsp_tx_valid_q || ep_tx_ready_i[CLASS_RSP]) && (source_request != '0);
  assign source_take = rsp_load ? source_grant : '0;

  cm_rr_arbiter #(
      .N(RSP_SOURCES)
  ) u_rsp_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(source_request),
      .grant_o  (source_grant),
      .advance_i(rsp_load && chosen_flit.hdr.last)
  );

  always_comb begin
    chosen_flit = source_flit[SOURCE_WB];
    for (int unsigned source = 0; source < RSP_SOURCES; source++) begin
      if (source_grant[source]) begin
        chosen_flit = source_flit[source];
      end
    end
  end

  assign wb_tx_take = source_take[SOURCE_WB];
  assign snoop_tx_take = source_take[SOURCE_SNOOP];
  assign fence_tx_take = source_take[SOURCE_FENCE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_tx_valid_q <= 1'b0;
      lock_q <= '0;
    end else begin
      if (rsp_load) begin
        rsp_tx_valid_q <= 1'b1;
        lock_q <= chosen_flit.hdr.last ? '0 : source_grant;
      end else if (ep_tx_ready_i[CLASS_RSP]) begin
        rsp_tx_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_tx_flit_q <= chosen_flit;
    end
  end

  // endpoint outputs
  assign ep_tx_valid_o[CLASS_REQ] = req_tx_valid_q;
  assign ep_tx_valid_o[CLASS_SNP] = 1'b0;
  assign ep_tx_valid_o[CLASS_RSP] = rsp_tx_valid_q;
  assign ep_tx_flit_o[CLASS_REQ]  = req_tx_flit_q;
  assign ep_tx_flit_o[CLASS_SNP]  = '0;
  assign ep_tx_flit_o[CLASS_RSP]  = rsp_tx_flit_q;

  logic unused_rx;
  assign unused_rx = ^{ep_tx_ready_i[CLASS_SNP], rx_hdr[INTAKE_MESH], rx_hdr[INTAKE_LOCAL]};

  `CM_ASSERT_INIT(core_port_cores_valid, NUM_CORES <= MAX_CORES)
  `CM_ASSERT_INIT(core_port_banksets_valid, NUM_BANKSETS >= 2 && NUM_BANKSETS <= MAX_BANKSETS)
  `CM_ASSERT(core_port_core_valid, 32'(core_i) < NUM_CORES)
  `CM_ASSERT_KNOWN(core_port_core_known, core_i)
  `CM_ASSERT_NEVER(core_port_request_before_init, accept && !init_done_i)
  `CM_ASSERT_KNOWN(core_port_request_known, req_valid_i)
  `CM_ASSERT(
      core_port_request_op,
      req_valid_i |-> (req_i.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT}))
  `CM_ASSERT_HANDSHAKE(core_port_req_tx, req_tx_valid_q, ep_tx_ready_i[CLASS_REQ], req_tx_flit_q)
  `CM_ASSERT_HANDSHAKE(core_port_rsp_tx, rsp_tx_valid_q, ep_tx_ready_i[CLASS_RSP], rsp_tx_flit_q)
  `CM_ASSERT(
      core_port_rsp_tx_consecutive,
      (rsp_tx_valid_q && !rsp_tx_flit_q.hdr.last && ep_tx_ready_i[CLASS_RSP]) |=> (rsp_tx_valid_q && (rsp_tx_flit_q.hdr.beat == 1'b1)))

endmodule
