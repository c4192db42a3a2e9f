`include "cm_assert.svh"

module cm_l2_top
  import cm_pkg::*;
  import cm_mesh_pkg::*;
  import cm_reg_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned NUM_MSHRS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // core request channel
    input  logic         core_req_valid_i[NUM_CORES],
    output logic         core_req_ready_o[NUM_CORES],
    input  cm_core_req_t core_req_i      [NUM_CORES],

    // core snoop channel
    output logic         core_snp_valid_o[NUM_CORES],
    input  logic         core_snp_ready_i[NUM_CORES],
    output cm_core_snp_t core_snp_o      [NUM_CORES],

    // core snoop response channel
    input  logic             core_snp_rsp_valid_i[NUM_CORES],
    output logic             core_snp_rsp_ready_o[NUM_CORES],
    input  cm_core_snp_rsp_t core_snp_rsp_i      [NUM_CORES],

    // core response channel
    output logic         core_rsp_valid_o[NUM_CORES],
    input  logic         core_rsp_ready_i[NUM_CORES],
    output cm_core_rsp_t core_rsp_o      [NUM_CORES],

    // core upstream data channel
    input  logic           core_wdata_valid_i[NUM_CORES],
    output logic           core_wdata_ready_o[NUM_CORES],
    input  cm_core_wdata_t core_wdata_i      [NUM_CORES],

    // axi write address
    output logic                  m_axi_awvalid_o[MEM_PORTS],
    input  logic                  m_axi_awready_i[MEM_PORTS],
    output logic [  AXI_ID_W-1:0] m_axi_awid_o   [MEM_PORTS],
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o [MEM_PORTS],
    output logic [           7:0] m_axi_awlen_o  [MEM_PORTS],
    output logic [           2:0] m_axi_awsize_o [MEM_PORTS],
    output logic [           1:0] m_axi_awburst_o[MEM_PORTS],
    output logic                  m_axi_awuser_o [MEM_PORTS],

    // axi write data
    output logic                    m_axi_wvalid_o[MEM_PORTS],
    input  logic                    m_axi_wready_i[MEM_PORTS],
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o [MEM_PORTS],
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o [MEM_PORTS],
    output logic                    m_axi_wlast_o [MEM_PORTS],
    output logic                    m_axi_wuser_o [MEM_PORTS],

    // axi write response
    input  logic                m_axi_bvalid_i[MEM_PORTS],
    output logic                m_axi_bready_o[MEM_PORTS],
    input  logic [AXI_ID_W-1:0] m_axi_bid_i   [MEM_PORTS],
    input  logic [         1:0] m_axi_bresp_i [MEM_PORTS],

    // axi read address
    output logic                  m_axi_arvalid_o[MEM_PORTS],
    input  logic                  m_axi_arready_i[MEM_PORTS],
    output logic [  AXI_ID_W-1:0] m_axi_arid_o   [MEM_PORTS],
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o [MEM_PORTS],
    output logic [           7:0] m_axi_arlen_o  [MEM_PORTS],
    output logic [           2:0] m_axi_arsize_o [MEM_PORTS],
    output logic [           1:0] m_axi_arburst_o[MEM_PORTS],

    // axi read data
    input  logic                  m_axi_rvalid_i[MEM_PORTS],
    output logic                  m_axi_rready_o[MEM_PORTS],
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i   [MEM_PORTS],
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i [MEM_PORTS],
    input  logic [           1:0] m_axi_rresp_i [MEM_PORTS],
    input  logic                  m_axi_rlast_i [MEM_PORTS],
    input  logic                  m_axi_ruser_i [MEM_PORTS],

    // apb4 configuration slave
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o,
    output logic init_done_o
);

  localparam int unsigned BANKS = NUM_CORES + 1;

  // reset release is synchronized inside the block
  logic rst_n;

  cm_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // fabric endpoint nets, indexed as the mesh sees them
  logic     [NUM_CLASSES-1:0] core_tx_valid     [   MAX_CORES];
  cm_flit_t                   core_tx_flit      [   MAX_CORES] [ NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] core_tx_ready     [   MAX_CORES];
  logic                       core_rx_valid     [   MAX_CORES] [CORE_INTAKES];
  cm_flit_t                   core_rx_flit      [   MAX_CORES] [CORE_INTAKES];
  logic     [NUM_CLASSES-1:0] core_rx_ready     [   MAX_CORES] [CORE_INTAKES];
  logic     [NUM_CLASSES-1:0] yard_tx_valid     [   MAX_CORES] [MAX_BANKSETS];
  cm_flit_t                   yard_tx_flit      [   MAX_CORES] [MAX_BANKSETS] [NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] yard_tx_ready     [   MAX_CORES] [MAX_BANKSETS];
  logic                       yard_rx_valid     [   MAX_CORES] [MAX_BANKSETS];
  cm_flit_t                   yard_rx_flit      [   MAX_CORES] [MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] yard_rx_ready     [   MAX_CORES] [MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] hub_tx_valid      [MAX_BANKSETS] [HUB_SUBBANKS];
  cm_flit_t                   hub_tx_flit       [MAX_BANKSETS] [HUB_SUBBANKS] [NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] hub_tx_ready      [MAX_BANKSETS] [HUB_SUBBANKS];
  logic                       hub_rx_valid      [MAX_BANKSETS] [HUB_SUBBANKS];
  cm_flit_t                   hub_rx_flit       [MAX_BANKSETS] [HUB_SUBBANKS];
  logic     [NUM_CLASSES-1:0] hub_rx_ready      [MAX_BANKSETS] [HUB_SUBBANKS];
  logic     [NUM_CLASSES-1:0] locator_tx_valid  [MAX_BANKSETS];
  cm_flit_t                   locator_tx_flit   [MAX_BANKSETS] [ NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] locator_tx_ready  [MAX_BANKSETS];
  logic                       locator_rx_valid  [MAX_BANKSETS];
  cm_flit_t                   locator_rx_flit   [MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] locator_rx_ready  [MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] migration_tx_valid[MAX_BANKSETS];
  cm_flit_t                   migration_tx_flit [MAX_BANKSETS] [ NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] migration_tx_ready[MAX_BANKSETS];
  logic                       migration_rx_valid[MAX_BANKSETS];
  cm_flit_t                   migration_rx_flit [MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] migration_rx_ready[MAX_BANKSETS];
  logic     [NUM_CLASSES-1:0] mem_tx_valid      [   MEM_PORTS] [   MAX_LOCAL];
  cm_flit_t                   mem_tx_flit       [   MEM_PORTS] [   MAX_LOCAL] [NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] mem_tx_ready      [   MEM_PORTS] [   MAX_LOCAL];
  logic                       mem_rx_valid      [   MEM_PORTS] [   MAX_LOCAL];
  cm_flit_t                   mem_rx_flit       [   MEM_PORTS] [   MAX_LOCAL];
  logic     [NUM_CLASSES-1:0] mem_rx_ready      [   MEM_PORTS] [   MAX_LOCAL];
  logic     [NUM_CLASSES-1:0] maint_tx_valid;
  cm_flit_t                   maint_tx_flit     [ NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] maint_tx_ready;
  logic                       maint_rx_valid;
  cm_flit_t                   maint_rx_flit;
  logic     [NUM_CLASSES-1:0] maint_rx_ready;

  cm_mesh #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_mesh (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .core_tx_valid_i     (core_tx_valid),
      .core_tx_flit_i      (core_tx_flit),
      .core_tx_ready_o     (core_tx_ready),
      .core_rx_valid_o     (core_rx_valid),
      .core_rx_flit_o      (core_rx_flit),
      .core_rx_ready_i     (core_rx_ready),
      .yard_tx_valid_i     (yard_tx_valid),
      .yard_tx_flit_i      (yard_tx_flit),
      .yard_tx_ready_o     (yard_tx_ready),
      .yard_rx_valid_o     (yard_rx_valid),
      .yard_rx_flit_o      (yard_rx_flit),
      .yard_rx_ready_i     (yard_rx_ready),
      .hub_tx_valid_i      (hub_tx_valid),
      .hub_tx_flit_i       (hub_tx_flit),
      .hub_tx_ready_o      (hub_tx_ready),
      .hub_rx_valid_o      (hub_rx_valid),
      .hub_rx_flit_o       (hub_rx_flit),
      .hub_rx_ready_i      (hub_rx_ready),
      .locator_tx_valid_i  (locator_tx_valid),
      .locator_tx_flit_i   (locator_tx_flit),
      .locator_tx_ready_o  (locator_tx_ready),
      .locator_rx_valid_o  (locator_rx_valid),
      .locator_rx_flit_o   (locator_rx_flit),
      .locator_rx_ready_i  (locator_rx_ready),
      .migration_tx_valid_i(migration_tx_valid),
      .migration_tx_flit_i (migration_tx_flit),
      .migration_tx_ready_o(migration_tx_ready),
      .migration_rx_valid_o(migration_rx_valid),
      .migration_rx_flit_o (migration_rx_flit),
      .migration_rx_ready_i(migration_rx_ready),
      .mem_tx_valid_i      (mem_tx_valid),
      .mem_tx_flit_i       (mem_tx_flit),
      .mem_tx_ready_o      (mem_tx_ready),
      .mem_rx_valid_o      (mem_rx_valid),
      .mem_rx_flit_o       (mem_rx_flit),
      .mem_rx_ready_i      (mem_rx_ready),
      .maint_tx_valid_i    (maint_tx_valid),
      .maint_tx_flit_i     (maint_tx_flit),
      .maint_tx_ready_o    (maint_tx_ready),
      .maint_rx_valid_o    (maint_rx_valid),
      .maint_rx_flit_o     (maint_rx_flit),
      .maint_rx_ready_i    (maint_rx_ready)
  );

  // sidebands
  logic                                  init_done_q;
  cm_event_t                             core_event            [   NUM_CORES];
  logic                                  bank_init_done        [NUM_BANKSETS] [BANKS];
  logic                                  locator_init_done     [NUM_BANKSETS];
  logic                                  bank_ecc_valid        [NUM_BANKSETS] [BANKS];
  logic                                  bank_ecc_uncorrectable[NUM_BANKSETS] [BANKS];
  cm_laddr_t                             bank_ecc_addr         [NUM_BANKSETS] [BANKS];
  logic                                  bank_parity_valid     [NUM_BANKSETS] [BANKS];
  cm_laddr_t                             bank_parity_addr      [NUM_BANKSETS] [BANKS];
  logic                                  locator_fatal_valid   [NUM_BANKSETS];
  cm_laddr_t                             locator_fatal_addr    [NUM_BANKSETS];
  logic                                  axi_error_valid       [   MEM_PORTS];
  logic                                  axi_error_write       [   MEM_PORTS];
  cm_laddr_t                             axi_error_addr        [   MEM_PORTS];
  cm_fill_sent_t                         fill_sent             [   MEM_PORTS];
  cm_miss_read_t                         miss_read             [MAX_BANKSETS];
  logic          [MAX_BANKSETS-1:0][1:0] wb_credit             [   MEM_PORTS];
  cm_config_t                            config_out;
  logic          [MAX_BANKSETS-1:0]      migration_drop;

  cm_inject_t                            inject                [NUM_BANKSETS] [BANKS];

  // core port adapters
  for (genvar core = 0; core < MAX_CORES; core++) begin : g_core
    if (core < NUM_CORES) begin : g_present
      cm_core_port #(
          .NUM_CORES   (NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS),
          .BANK_KB     (BANK_KB)
      ) u_core_port (
          .clk_i          (clk_i),
          .rst_ni         (rst_n),
          .core_i         (cm_core_t'(core)),
          .init_done_i    (init_done_q),
          .req_valid_i    (core_req_valid_i[core]),
          .req_ready_o    (core_req_ready_o[core]),
          .req_i          (core_req_i[core]),
          .snp_valid_o    (core_snp_valid_o[core]),
          .snp_ready_i    (core_snp_ready_i[core]),
          .snp_o          (core_snp_o[core]),
          .snp_rsp_valid_i(core_snp_rsp_valid_i[core]),
          .snp_rsp_ready_o(core_snp_rsp_ready_o[core]),
          .snp_rsp_i      (core_snp_rsp_i[core]),
          .rsp_valid_o    (core_rsp_valid_o[core]),
          .rsp_ready_i    (core_rsp_ready_i[core]),
          .rsp_o          (core_rsp_o[core]),
          .wdata_valid_i  (core_wdata_valid_i[core]),
          .wdata_ready_o  (core_wdata_ready_o[core]),
          .wdata_i        (core_wdata_i[core]),
          .ep_tx_valid_o  (core_tx_valid[core]),
          .ep_tx_flit_o   (core_tx_flit[core]),
          .ep_tx_ready_i  (core_tx_ready[core]),
          .ep_rx_valid_i  (core_rx_valid[core]),
          .ep_rx_flit_i   (core_rx_flit[core]),
          .ep_rx_ready_o  (core_rx_ready[core]),
          .event_o        (core_event[core])
      );
    end else begin : g_absent
      assign core_tx_valid[core] = '0;
      for (genvar intake = 0; intake < CORE_INTAKES; intake++) begin : g_intake
        assign core_rx_ready[core][intake] = '0;
      end
      for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
        assign core_tx_flit[core][class_index] = '0;
      end
    end
  end

  // yard banks
  for (genvar core = 0; core < MAX_CORES; core++) begin : g_yard_core
    for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_yard
      if (core < NUM_CORES && bankset < NUM_BANKSETS) begin : g_present
        logic     [NUM_CLASSES-1:0] tx_valid[1];
        cm_flit_t                   tx_flit [1] [NUM_CLASSES];
        logic     [NUM_CLASSES-1:0] tx_ready[1];
        logic                       rx_valid[1];
        cm_flit_t                   rx_flit [1];
        logic     [NUM_CLASSES-1:0] rx_ready[1];

        cm_bank #(
            .NUM_CORES   (NUM_CORES),
            .NUM_BANKSETS(NUM_BANKSETS),
            .BANK_KB     (BANK_KB),
            .HUB         (1'b0)
        ) u_bank (
            .clk_i              (clk_i),
            .rst_ni             (rst_n),
            .bankset_i          (cm_bankset_t'(bankset)),
            .bank_i             (cm_bank_t'(core)),
            .config_i           (config_out),
            .ep_tx_valid_o      (tx_valid),
            .ep_tx_flit_o       (tx_flit),
            .ep_tx_ready_i      (tx_ready),
            .ep_rx_valid_i      (rx_valid),
            .ep_rx_flit_i       (rx_flit),
            .ep_rx_ready_o      (rx_ready),
            .init_done_o        (bank_init_done[bankset][core]),
            .ecc_valid_o        (bank_ecc_valid[bankset][core]),
            .ecc_uncorrectable_o(bank_ecc_uncorrectable[bankset][core]),
            .ecc_addr_o         (bank_ecc_addr[bankset][core]),
            .parity_valid_o     (bank_parity_valid[bankset][core]),
            .parity_addr_o      (bank_parity_addr[bankset][core]),
            .inject_i           (inject[bankset][core])
        );

        assign yard_tx_valid[core][bankset] = tx_valid[0];
        assign yard_tx_flit[core][bankset] = tx_flit[0];
        assign tx_ready[0] = yard_tx_ready[core][bankset];
        assign rx_valid[0] = yard_rx_valid[core][bankset];
        assign rx_flit[0] = yard_rx_flit[core][bankset];
        assign yard_rx_ready[core][bankset] = rx_ready[0];
      end else begin : g_absent
        assign yard_tx_valid[core][bankset] = '0;
        assign yard_rx_ready[core][bankset] = '0;
        for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
          assign yard_tx_flit[core][bankset][class_index] = '0;
        end
      end
    end
  end

  // hub banks, locators and the migration endpoints of each bankset
  for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_bankset
    if (bankset < NUM_BANKSETS) begin : g_present
      localparam logic MEM_PORT = bankset_mem_port(cm_bankset_t'(bankset));

      // migration control between the engine and its locator
      logic                            start_valid;
      cm_migration_pkg::cm_mig_start_t start;
      logic                            start_ready;
      logic                            answer_valid;
      cm_migration_pkg::cm_mig_slot_t  answer_slot;
      logic                            answer_taken;
      logic                            locked_valid;
      cm_migration_pkg::cm_mig_slot_t  locked_slot;
      logic                            locked_source;
      logic                            locked_victim;
      cm_migration_pkg::cm_mig_mask_t  cancel;
      logic                            done_valid;
      cm_migration_pkg::cm_mig_slot_t  done_slot;
      logic                            done_committed;
      cm_migration_pkg::cm_mig_slot_t  read_slot;
      cm_migration_pkg::cm_mig_line_e  read_line;
      logic                            read_beat;
      cm_migration_pkg::cm_mig_beat_t  read_beat_data;

      cm_bank #(
          .NUM_CORES   (NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS),
          .BANK_KB     (BANK_KB),
          .HUB         (1'b1)
      ) u_hub (
          .clk_i              (clk_i),
          .rst_ni             (rst_n),
          .bankset_i          (cm_bankset_t'(bankset)),
          .bank_i             (cm_bank_t'(NUM_CORES)),
          .config_i           (config_out),
          .ep_tx_valid_o      (hub_tx_valid[bankset]),
          .ep_tx_flit_o       (hub_tx_flit[bankset]),
          .ep_tx_ready_i      (hub_tx_ready[bankset]),
          .ep_rx_valid_i      (hub_rx_valid[bankset]),
          .ep_rx_flit_i       (hub_rx_flit[bankset]),
          .ep_rx_ready_o      (hub_rx_ready[bankset]),
          .init_done_o        (bank_init_done[bankset][NUM_CORES]),
          .ecc_valid_o        (bank_ecc_valid[bankset][NUM_CORES]),
          .ecc_uncorrectable_o(bank_ecc_uncorrectable[bankset][NUM_CORES]),
          .ecc_addr_o         (bank_ecc_addr[bankset][NUM_CORES]),
          .parity_valid_o     (bank_parity_valid[bankset][NUM_CORES]),
          .parity_addr_o      (bank_parity_addr[bankset][NUM_CORES]),
          .inject_i           (inject[bankset][NUM_CORES])
      );

      cm_locator #(
          .NUM_CORES   (NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS),
          .BANK_KB     (BANK_KB),
          .NUM_MSHRS   (NUM_MSHRS)
      ) u_locator (
          .clk_i               (clk_i),
          .rst_ni              (rst_n),
          .bankset_i           (cm_bankset_t'(bankset)),
          .ep_tx_valid_o       (locator_tx_valid[bankset]),
          .ep_tx_flit_o        (locator_tx_flit[bankset]),
          .ep_tx_ready_i       (locator_tx_ready[bankset]),
          .ep_rx_valid_i       (locator_rx_valid[bankset]),
          .ep_rx_flit_i        (locator_rx_flit[bankset]),
          .ep_rx_ready_o       (locator_rx_ready[bankset]),
          .migration_enable_i  (config_out.migration_enable),
          .placement_static_i  (config_out.placement_static),
          .mig_start_valid_i   (start_valid),
          .mig_start_i         (start),
          .mig_start_ready_o   (start_ready),
          .mig_answer_valid_o  (answer_valid),
          .mig_answer_slot_o   (answer_slot),
          .mig_answer_taken_o  (answer_taken),
          .mig_locked_valid_i  (locked_valid),
          .mig_locked_slot_i   (locked_slot),
          .mig_locked_source_i (locked_source),
          .mig_locked_victim_i (locked_victim),
          .mig_cancel_o        (cancel),
          .mig_done_valid_o    (done_valid),
          .mig_done_slot_o     (done_slot),
          .mig_done_committed_o(done_committed),
          .mig_read_slot_o     (read_slot),
          .mig_read_line_o     (read_line),
          .mig_read_beat_o     (read_beat),
          .mig_read_i          (read_beat_data),
          .miss_read_o         (miss_read[bankset]),
          .fill_sent_i         (fill_sent[MEM_PORT]),
          .wb_credit_i         (wb_credit[MEM_PORT][bankset]),
          .init_done_o         (locator_init_done[bankset]),
          .parity_fatal_valid_o(locator_fatal_valid[bankset]),
          .parity_fatal_addr_o (locator_fatal_addr[bankset])
      );

      cm_migration_engine #(
          .NUM_CORES   (NUM_CORES),
          .NUM_BANKSETS(NUM_BANKSETS)
      ) u_migration (
          .clk_i           (clk_i),
          .rst_ni          (rst_n),
          .bankset_i       (cm_bankset_t'(bankset)),
          .config_i        (config_out),
          .ep_tx_valid_o   (migration_tx_valid[bankset]),
          .ep_tx_flit_o    (migration_tx_flit[bankset]),
          .ep_tx_ready_i   (migration_tx_ready[bankset]),
          .ep_rx_valid_i   (migration_rx_valid[bankset]),
          .ep_rx_flit_i    (migration_rx_flit[bankset]),
          .ep_rx_ready_o   (migration_rx_ready[bankset]),
          .start_valid_o   (start_valid),
          .start_o         (start),
          .start_ready_i   (start_ready),
          .answer_valid_i  (answer_valid),
          .answer_slot_i   (answer_slot),
          .answer_taken_i  (answer_taken),
          .locked_valid_o  (locked_valid),
          .locked_slot_o   (locked_slot),
          .locked_source_o (locked_source),
          .locked_victim_o (locked_victim),
          .cancel_i        (cancel),
          .done_valid_i    (done_valid),
          .done_slot_i     (done_slot),
          .done_committed_i(done_committed),
          .read_slot_i     (read_slot),
          .read_line_i     (read_line),
          .read_beat_i     (read_beat),
          .read_o          (read_beat_data),
          .drop_o          (migration_drop[bankset])
      );
    end else begin : g_absent
      for (genvar subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin : g_subbank
        assign hub_tx_valid[bankset][subbank] = '0;
        assign hub_rx_ready[bankset][subbank] = '0;
        for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_hub_class
          assign hub_tx_flit[bankset][subbank][class_index] = '0;
        end
      end
      assign locator_tx_valid[bankset] = '0;
      assign locator_rx_ready[bankset] = '0;
      assign migration_tx_valid[bankset] = '0;
      assign migration_rx_ready[bankset] = '0;
      assign migration_drop[bankset] = 1'b0;
      assign miss_read[bankset] = '0;
      for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
        assign locator_tx_flit[bankset][class_index]   = '0;
        assign migration_tx_flit[bankset][class_index] = '0;
      end
    end
  end

  // memory interfaces
  logic                 drain_request;
  logic [MEM_PORTS-1:0] drain_done;

  for (genvar port = 0; port < MEM_PORTS; port++) begin : g_mem
    cm_flit_t      [NUM_CLASSES-1:0] tx_flit    [MAX_LOCAL];
    cm_miss_read_t                   read_source[MAX_LOCAL];

    // banksets port and port + 2
    for (genvar source = 0; source < MAX_LOCAL; source++) begin : g_read_source
      assign read_source[source] = miss_read[2*source+port];
    end

    cm_mem_if #(
        .NUM_BANKSETS(NUM_BANKSETS),
        .BANK_KB     (BANK_KB),
        .NUM_CORES   (NUM_CORES),
        .PORT        (port)
    ) u_mem_if (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .init_done_i      (init_done_q),
        .ep_tx_valid_o    (mem_tx_valid[port]),
        .ep_tx_flit_o     (tx_flit),
        .ep_tx_ready_i    (mem_tx_ready[port]),
        .ep_rx_valid_i    (mem_rx_valid[port]),
        .ep_rx_flit_i     (mem_rx_flit[port]),
        .ep_rx_ready_o    (mem_rx_ready[port]),
        .m_axi_awvalid_o  (m_axi_awvalid_o[port]),
        .m_axi_awready_i  (m_axi_awready_i[port]),
        .m_axi_awid_o     (m_axi_awid_o[port]),
        .m_axi_awaddr_o   (m_axi_awaddr_o[port]),
        .m_axi_awlen_o    (m_axi_awlen_o[port]),
        .m_axi_awsize_o   (m_axi_awsize_o[port]),
        .m_axi_awburst_o  (m_axi_awburst_o[port]),
        .m_axi_awuser_o   (m_axi_awuser_o[port]),
        .m_axi_wvalid_o   (m_axi_wvalid_o[port]),
        .m_axi_wready_i   (m_axi_wready_i[port]),
        .m_axi_wdata_o    (m_axi_wdata_o[port]),
        .m_axi_wstrb_o    (m_axi_wstrb_o[port]),
        .m_axi_wlast_o    (m_axi_wlast_o[port]),
        .m_axi_wuser_o    (m_axi_wuser_o[port]),
        .m_axi_bvalid_i   (m_axi_bvalid_i[port]),
        .m_axi_bready_o   (m_axi_bready_o[port]),
        .m_axi_bid_i      (m_axi_bid_i[port]),
        .m_axi_bresp_i    (m_axi_bresp_i[port]),
        .m_axi_arvalid_o  (m_axi_arvalid_o[port]),
        .m_axi_arready_i  (m_axi_arready_i[port]),
        .m_axi_arid_o     (m_axi_arid_o[port]),
        .m_axi_araddr_o   (m_axi_araddr_o[port]),
        .m_axi_arlen_o    (m_axi_arlen_o[port]),
        .m_axi_arsize_o   (m_axi_arsize_o[port]),
        .m_axi_arburst_o  (m_axi_arburst_o[port]),
        .m_axi_rvalid_i   (m_axi_rvalid_i[port]),
        .m_axi_rready_o   (m_axi_rready_o[port]),
        .m_axi_rid_i      (m_axi_rid_i[port]),
        .m_axi_rdata_i    (m_axi_rdata_i[port]),
        .m_axi_rresp_i    (m_axi_rresp_i[port]),
        .m_axi_rlast_i    (m_axi_rlast_i[port]),
        .m_axi_ruser_i    (m_axi_ruser_i[port]),
        .miss_read_i      (read_source),
        .fill_sent_o      (fill_sent[port]),
        .wb_credit_o      (wb_credit[port]),
        .axi_error_valid_o(axi_error_valid[port]),
        .axi_error_write_o(axi_error_write[port]),
        .axi_error_addr_o (axi_error_addr[port]),
        .drain_request_i  (drain_request),
        .drain_done_o     (drain_done[port])
    );

    for (genvar link = 0; link < MAX_LOCAL; link++) begin : g_local
      for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
        assign mem_tx_flit[port][link][class_index] = tx_flit[link][class_index];
      end
    end
  end

  // maintenance and configuration
  cm_maint #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_maint (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .init_done_i             (init_done_q),
      .paddr_i                 (paddr_i),
      .psel_i                  (psel_i),
      .penable_i               (penable_i),
      .pwrite_i                (pwrite_i),
      .pwdata_i                (pwdata_i),
      .pstrb_i                 (pstrb_i),
      .pprot_i                 (pprot_i),
      .prdata_o                (prdata_o),
      .pready_o                (pready_o),
      .pslverr_o               (pslverr_o),
      .irq_o                   (irq_o),
      .config_o                (config_out),
      .inject_o                (inject),
      .bank_ecc_valid_i        (bank_ecc_valid),
      .bank_ecc_uncorrectable_i(bank_ecc_uncorrectable),
      .bank_ecc_addr_i         (bank_ecc_addr),
      .bank_parity_valid_i     (bank_parity_valid),
      .bank_parity_addr_i      (bank_parity_addr),
      .locator_fatal_valid_i   (locator_fatal_valid),
      .locator_fatal_addr_i    (locator_fatal_addr),
      .axi_error_valid_i       (axi_error_valid),
      .axi_error_write_i       (axi_error_write),
      .axi_error_addr_i        (axi_error_addr),
      .event_i                 (core_event),
      .drain_request_o         (drain_request),
      .drain_done_i            (&drain_done),
      .ep_tx_valid_o           (maint_tx_valid),
      .ep_tx_flit_o            (maint_tx_flit),
      .ep_tx_ready_i           (maint_tx_ready),
      .ep_rx_valid_i           (maint_rx_valid),
      .ep_rx_flit_i            (maint_rx_flit),
      .ep_rx_ready_o           (maint_rx_ready)
  );

  // every tag sweep has ended
  logic init_done_all;

  always_comb begin
    init_done_all = 1'b1;
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      init_done_all = init_done_all && locator_init_done[bankset];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        init_done_all = init_done_all && bank_init_done[bankset][bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_all;
    end
  end

  assign init_done_o = init_done_q;

  // candidate drops are seen by coverage only
  logic unused_top;
  assign unused_top = ^{migration_drop};

  `CM_ASSERT_INIT(top_cores_valid, NUM_CORES == 4 || NUM_CORES == 8)
  `CM_ASSERT_INIT(top_banksets_valid, NUM_BANKSETS >= 2 && NUM_BANKSETS <= MAX_BANKSETS)
  `CM_ASSERT_INIT(top_bank_size_valid, BANK_KB >= 32 && (BANK_KB & (BANK_KB - 1)) == 0)
  `CM_ASSERT_INIT(top_mshrs_valid, NUM_MSHRS >= 4 && NUM_MSHRS <= MAX_MSHRS)
  `CM_ASSERT(top_init_done_stays, init_done_q |=> init_done_q, clk_i, rst_n)

endmodule
