`include "cm_assert.svh"

module cm_bank
  import cm_pkg::*;
  import cm_bank_pkg::*;
  import cm_reg_pkg::cm_config_t;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter bit HUB = 1'b0,
    localparam int unsigned SUBBANKS = HUB ? HUB_SUBBANKS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,

    input cm_config_t config_i,

    output logic [NUM_CLASSES-1:0] ep_tx_valid_o[SUBBANKS],
    output cm_flit_t ep_tx_flit_o[SUBBANKS][NUM_CLASSES],
    input logic [NUM_CLASSES-1:0] ep_tx_ready_i[SUBBANKS],
    input logic ep_rx_valid_i[SUBBANKS],
    input cm_flit_t ep_rx_flit_i[SUBBANKS],
    output logic [NUM_CLASSES-1:0] ep_rx_ready_o[SUBBANKS],

    output logic init_done_o,

    output logic ecc_valid_o,
    output logic ecc_uncorrectable_o,
    output cm_laddr_t ecc_addr_o,
    output logic parity_valid_o,
    output cm_laddr_t parity_addr_o,

    input cm_inject_t inject_i
);

  localparam int unsigned ECC_W = LADDR_W + 1;

  // sub-banks
  logic       sub_init_done        [SUBBANKS];
  logic       sub_ecc_valid        [SUBBANKS];
  logic       sub_ecc_uncorrectable[SUBBANKS];
  cm_laddr_t  sub_ecc_addr         [SUBBANKS];
  logic       sub_parity_valid     [SUBBANKS];
  cm_laddr_t  sub_parity_addr      [SUBBANKS];
  logic       sub_tag_write        [SUBBANKS];
  logic       sub_tag_remove       [SUBBANKS];
  logic       sub_data_write       [SUBBANKS];
  logic       sub_tag_flip         [SUBBANKS];
  logic       sub_data_flip        [SUBBANKS];

  // injection, spent on the first matching write of any sub-bank
  cm_inject_t armed_q;
  logic       armed_tag;
  logic       armed_empty;
  logic       armed_data;
  logic       spent;

  assign armed_tag = armed_q.valid && armed_q.kind == INJECT_TAG_PARITY;
  assign armed_empty = armed_q.valid && armed_q.kind == INJECT_TAG_EMPTY;
  assign armed_data = armed_q.valid && armed_q.kind inside {INJECT_DATA_SINGLE, INJECT_DATA_DOUBLE};

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned subbank = 0; subbank < SUBBANKS; subbank++) begin
      sub_tag_flip[subbank] = ((armed_tag && sub_tag_write[subbank]) ||
                               (armed_empty && sub_tag_remove[subbank])) && !taken;
      sub_data_flip[subbank] = armed_data && sub_data_write[subbank] && !taken;
      taken = taken || sub_tag_flip[subbank] || sub_data_flip[subbank];
    end
    spent = taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else if (inject_i.valid) begin
      armed_q <= inject_i;
    end else if (spent) begin
      armed_q.valid <= 1'b0;
    end
  end

  for (genvar subbank = 0; subbank < SUBBANKS; subbank++) begin : g_subbank
    cm_bank_subbank #(
        .NUM_CORES   (NUM_CORES),
        .NUM_BANKSETS(NUM_BANKSETS),
        .BANK_KB     (BANK_KB),
        .HUB         (HUB)
    ) u_subbank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .bankset_i          (bankset_i),
        .bank_i             (bank_i),
        .subbank_i          (cm_subbank_t'(subbank)),
        .migration_enable_i (config_i.migration_enable),
        .yard_threshold_i   (config_i.yard_threshold),
        .hub_threshold_i    (config_i.hub_threshold),
        .tx_valid_o         (ep_tx_valid_o[subbank]),
        .tx_flit_o          (ep_tx_flit_o[subbank]),
        .tx_ready_i         (ep_tx_ready_i[subbank]),
        .rx_valid_i         (ep_rx_valid_i[subbank]),
        .rx_flit_i          (ep_rx_flit_i[subbank]),
        .rx_ready_o         (ep_rx_ready_o[subbank]),
        .init_done_o        (sub_init_done[subbank]),
        .ecc_valid_o        (sub_ecc_valid[subbank]),
        .ecc_uncorrectable_o(sub_ecc_uncorrectable[subbank]),
        .ecc_addr_o         (sub_ecc_addr[subbank]),
        .parity_valid_o     (sub_parity_valid[subbank]),
        .parity_addr_o      (sub_parity_addr[subbank]),
        .tag_write_o        (sub_tag_write[subbank]),
        .tag_remove_o       (sub_tag_remove[subbank]),
        .data_write_o       (sub_data_write[subbank]),
        .tag_flip_i         (sub_tag_flip[subbank]),
        .data_flip_i        (sub_data_flip[subbank]),
        .data_flip_double_i (armed_q.kind == INJECT_DATA_DOUBLE),
        .flip_bit_i         (armed_q.bit_index)
    );
  end

  // init done once every sub-bank has swept its tags
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      for (int unsigned subbank = 0; subbank < SUBBANKS; subbank++) begin
        if (!sub_init_done[subbank]) begin
          init_done_q <= 1'b0;
        end
      end
    end
  end

  assign init_done_o = init_done_q;

  // error events, one per cycle per kind
  logic [ECC_W-1:0] ecc_payload[SUBBANKS];
  logic [ECC_W-1:0] ecc_out;
  logic [ECC_W-1:0] parity_payload[SUBBANKS];
  logic [ECC_W-1:0] parity_out;

  always_comb begin
    for (int unsigned subbank = 0; subbank < SUBBANKS; subbank++) begin
      ecc_payload[subbank] = {sub_ecc_uncorrectable[subbank], sub_ecc_addr[subbank]};
      parity_payload[subbank] = {1'b0, sub_parity_addr[subbank]};
    end
  end

  cm_bank_event #(
      .SOURCES(SUBBANKS),
      .WIDTH  (ECC_W)
  ) u_ecc_event (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sub_ecc_valid),
      .data_i (ecc_payload),
      .valid_o(ecc_valid_o),
      .data_o (ecc_out)
  );

  assign ecc_uncorrectable_o = ecc_out[LADDR_W];
  assign ecc_addr_o = ecc_out[LADDR_W-1:0];

  cm_bank_event #(
      .SOURCES(SUBBANKS),
      .WIDTH  (ECC_W)
  ) u_parity_event (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sub_parity_valid),
      .data_i (parity_payload),
      .valid_o(parity_valid_o),
      .data_o (parity_out)
  );

  assign parity_addr_o = parity_out[LADDR_W-1:0];

  // shared event width, the rate limiter settings are the migration engine's and the placement
  // policy is the locator's
  logic unused_parity;
  assign unused_parity = ^{
    parity_out[LADDR_W], config_i.rate_tokens, config_i.rate_period, config_i.placement_static
  };

  `CM_ASSERT_INIT(bank_cores_valid, NUM_CORES <= MAX_CORES)
  `CM_ASSERT(bank_number_valid,
             HUB ? bank_i == cm_bank_t'(NUM_CORES) : bank_i < cm_bank_t'(NUM_CORES))
  `CM_ASSERT_INIT(bank_size_valid, BANK_KB >= 32 && (BANK_KB & (BANK_KB - 1)) == 0)
  `CM_ASSERT_KNOWN(bank_inject_known, inject_i.valid)
  `CM_ASSERT(bank_inject_idle_when_spent, spent |-> armed_q.valid)

endmodule
