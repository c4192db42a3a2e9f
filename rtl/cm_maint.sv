`include "cm_assert.svh"

module cm_maint
  import cm_pkg::*;
  import cm_reg_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned NUM_MSHRS = 16,
    localparam int unsigned BANKS = NUM_CORES + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // apb4 slave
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

    // configuration and error injection
    output cm_config_t config_o,
    output cm_inject_t inject_o[NUM_BANKSETS][BANKS],

    // error events
    input logic      bank_ecc_valid_i        [NUM_BANKSETS][BANKS],
    input logic      bank_ecc_uncorrectable_i[NUM_BANKSETS][BANKS],
    input cm_laddr_t bank_ecc_addr_i         [NUM_BANKSETS][BANKS],
    input logic      bank_parity_valid_i     [NUM_BANKSETS][BANKS],
    input cm_laddr_t bank_parity_addr_i      [NUM_BANKSETS][BANKS],
    input logic      locator_fatal_valid_i   [NUM_BANKSETS],
    input cm_laddr_t locator_fatal_addr_i    [NUM_BANKSETS],
    input logic      axi_error_valid_i       [   MEM_PORTS],
    input logic      axi_error_write_i       [   MEM_PORTS],
    input cm_laddr_t axi_error_addr_i        [   MEM_PORTS],

    // completed requests of every core
    input cm_event_t event_i[NUM_CORES],

    // write-back drain of every memory interface
    output logic drain_request_o,
    input  logic drain_done_i,

    // fabric endpoint
    output logic     [NUM_CLASSES-1:0] ep_tx_valid_o,
    output cm_flit_t                   ep_tx_flit_o [NUM_CLASSES],
    input  logic     [NUM_CLASSES-1:0] ep_tx_ready_i,
    input  logic                       ep_rx_valid_i,
    input  cm_flit_t                   ep_rx_flit_i,
    output logic     [NUM_CLASSES-1:0] ep_rx_ready_o
);

  typedef cm_inject_t inject_t;
  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [PADDR_W-32-1:0] addr_high_t;

  localparam int unsigned ADDR_LOW_W = 32 - LINE_OFFSET_W;
  localparam int unsigned SETS = 1 << set_w(BANK_KB);

  function automatic word_t merge(input word_t old, input word_t mask, input word_t value);
    return (old & ~mask) | (value & mask);
  endfunction

  // byte enables as a bit mask
  word_t strobe_mask;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin
      strobe_mask[byte_index*8+:8] = {8{pstrb_i[byte_index]}};
    end
  end

  // control registers
  word_t                         migration_q;
  word_t                         rate_q;
  logic                          placement_static_q;
  cm_laddr_t                     maint_line_q;
  word_t                         maint_way_q;
  word_t                         maint_cmd_q;
  logic                          maint_done_q;
  word_t                         irq_status_q;
  word_t                         irq_enable_q;
  word_t                         inject_q;
  logic                          irq_q;

  // error log and counters
  logic        [ERROR_KINDS-1:0] error_clear;
  logic        [ERROR_KINDS-1:0] error_logged;
  logic        [ERROR_KINDS-1:0] record_valid;
  cm_laddr_t                     record_addr        [ERROR_KINDS];
  word_t                         record_count       [ERROR_KINDS];
  logic                          counter_clear;
  cm_core_t                      counter_core;
  cm_counter_e                   counter_index;
  cm_counter_t                   counter_value;

  cm_maint_errors #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) u_errors (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .bank_ecc_valid_i        (bank_ecc_valid_i),
      .bank_ecc_uncorrectable_i(bank_ecc_uncorrectable_i),
      .bank_ecc_addr_i         (bank_ecc_addr_i),
      .bank_parity_valid_i     (bank_parity_valid_i),
      .bank_parity_addr_i      (bank_parity_addr_i),
      .locator_fatal_valid_i   (locator_fatal_valid_i),
      .locator_fatal_addr_i    (locator_fatal_addr_i),
      .axi_error_valid_i       (axi_error_valid_i),
      .axi_error_write_i       (axi_error_write_i),
      .axi_error_addr_i        (axi_error_addr_i),
      .clear_i                 (error_clear),
      .logged_o                (error_logged),
      .record_valid_o          (record_valid),
      .record_addr_o           (record_addr),
      .record_count_o          (record_count)
  );

  cm_maint_counters #(
      .NUM_CORES(NUM_CORES)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (event_i),
      .clear_i       (counter_clear),
      .read_core_i   (counter_core),
      .read_counter_i(counter_index),
      .read_value_o  (counter_value)
  );

  // address decode
  logic            aligned;
  logic            in_errors;
  logic            in_counters;
  cm_error_e       error_kind;
  logic      [3:0] error_offset;
  logic      [5:2] counter_offset;
  logic            counter_high;

  assign aligned = (paddr_i[1:0] == 2'b00);
  assign in_errors = (paddr_i >= REG_ERROR_BASE) &&
                     (paddr_i < REG_ERROR_BASE + cm_reg_addr_t'(ERROR_KINDS * ERROR_STRIDE));
  assign in_counters = (paddr_i >= REG_COUNTER_BASE) &&
                       (paddr_i < REG_COUNTER_BASE + cm_reg_addr_t'(NUM_CORES * COUNTER_CORE_STRIDE));
  assign error_kind = cm_error_e'(paddr_i[6:4]);
  assign error_offset = paddr_i[3:0];
  assign counter_core = cm_core_t'(paddr_i[8:6]);
  assign counter_offset = paddr_i[5:2];
  assign counter_index = cm_counter_e'(counter_offset[5:3]);
  assign counter_high = counter_offset[2];

  // maintenance command as it would be after this write
  logic maint_start_write;
  logic [MAINT_CMD_OP_W-1:0] command_op;
  logic [MAINT_CMD_TARGET_W-1:0] command_target;
  logic way_in_build;
  logic maint_busy;
  logic maint_done;

  assign maint_start_write = (paddr_i == REG_MAINT_CMD) && pstrb_i[MAINT_CMD_START/8] &&
                             pwdata_i[MAINT_CMD_START];
  // OP and TARGET share the lowest byte
  assign command_op = pstrb_i[0] ? pwdata_i[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W] :
                                   maint_cmd_q[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W];
  assign command_target = pstrb_i[0] ? pwdata_i[MAINT_CMD_TARGET_LSB+:MAINT_CMD_TARGET_W] :
                                       maint_cmd_q[MAINT_CMD_TARGET_LSB+:MAINT_CMD_TARGET_W];
  assign way_in_build = (32'(maint_way_q[MAINT_WAY_BANKSET_LSB+:MAINT_WAY_BANKSET_W]) < NUM_BANKSETS) &&
                        (32'(maint_way_q[MAINT_WAY_BANK_LSB+:MAINT_WAY_BANK_W]) < BANKS) &&
                        (32'(maint_way_q[MAINT_WAY_SET_LSB+:MAINT_WAY_SET_W]) < SETS);

  // read side, registered for the access phase
  logic  read_mapped;
  word_t read_data;

  always_comb begin
    read_mapped = aligned;
    read_data   = '0;
    if (in_errors) begin
      case (32'(error_offset))
        ERROR_ADDR_LO: read_data = {record_addr[error_kind][ADDR_LOW_W-1:0], LINE_OFFSET_W'(0)};
        ERROR_ADDR_HI: read_data = word_t'(record_addr[error_kind][LADDR_W-1:ADDR_LOW_W]);
        ERROR_COUNT: read_data = record_count[error_kind];
        ERROR_STATUS: read_data[ERROR_STATUS_VALID] = record_valid[error_kind];
        default: read_mapped = 1'b0;
      endcase
    end else if (in_counters) begin
      if (32'(counter_index) < COUNTERS) begin
        read_data = counter_high ? word_t'(counter_value[COUNTER_W-1:32]) : counter_value[31:0];
      end else begin
        read_mapped = 1'b0;
      end
    end else begin
      case (paddr_i)
        REG_ID: read_data = ID_VALUE;
        REG_VERSION: read_data = VERSION_VALUE;
        REG_BUILD: begin
          read_data[BUILD_CORES_LSB+:BUILD_CORES_W] = BUILD_CORES_W'(NUM_CORES);
          read_data[BUILD_BANKSETS_LSB+:BUILD_BANKSETS_W] = BUILD_BANKSETS_W'(NUM_BANKSETS);
          read_data[BUILD_MSHRS_LSB+:BUILD_MSHRS_W] = BUILD_MSHRS_W'(NUM_MSHRS);
          read_data[BUILD_BANK_KB_LSB+:BUILD_BANK_KB_W] = BUILD_BANK_KB_W'(BANK_KB);
        end
        REG_STATUS: begin
          read_data[STATUS_INIT_DONE]  = init_done_i;
          read_data[STATUS_MAINT_BUSY] = maint_busy;
        end
        REG_MIGRATION: read_data = migration_q;
        REG_RATE: read_data = rate_q;
        REG_PLACEMENT: read_data[PLACEMENT_STATIC] = placement_static_q;
        REG_COUNTER_CTRL: read_data = '0;
        REG_MAINT_ADDR_LO: read_data = {maint_line_q[ADDR_LOW_W-1:0], LINE_OFFSET_W'(0)};
        REG_MAINT_ADDR_HI: read_data = word_t'(maint_line_q[LADDR_W-1:ADDR_LOW_W]);
        REG_MAINT_WAY: read_data = maint_way_q;
        REG_MAINT_CMD: read_data = maint_cmd_q;
        REG_MAINT_STATUS: begin
          read_data[MAINT_STATUS_DONE] = maint_done_q;
          read_data[MAINT_STATUS_BUSY] = maint_busy;
        end
        REG_IRQ_STATUS: read_data = irq_status_q;
        REG_IRQ_ENABLE: read_data = irq_enable_q;
        REG_INJECT: read_data = inject_q;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // write side
  logic    write_mapped;
  logic    write_refused;
  word_t   write_value;
  inject_t inject_request;
  logic    [INJECT_KIND_W-1:0] inject_kind;
  logic    [INJECT_BANK_W-1:0] inject_bank;
  logic    [INJECT_BANKSET_W-1:0] inject_bankset;

  assign inject_kind = pwdata_i[INJECT_KIND_LSB+:INJECT_KIND_W];
  assign inject_bank = pwdata_i[INJECT_BANK_LSB+:INJECT_BANK_W];
  assign inject_bankset = pwdata_i[INJECT_BANKSET_LSB+:INJECT_BANKSET_W];

  always_comb begin
    write_mapped  = read_mapped;
    write_refused = 1'b0;
    if (maint_start_write) begin
      write_refused = maint_busy || (command_op == 2'd3) ||
                      (command_target == 2'd3) ||
                      (command_target == 2'(MAINT_TARGET_WAY) && !way_in_build);
    end
    if (paddr_i == REG_INJECT && pstrb_i[INJECT_ARM/8] && pwdata_i[INJECT_ARM]) begin
      write_refused = (32'(inject_bank) >= BANKS) || (32'(inject_bankset) >= NUM_BANKSETS);
    end
  end

  // one transfer completes per access phase
  logic  access;
  logic  write;
  word_t rdata_q;
  logic  error_q;

  assign access = psel_i && penable_i && pready_o;
  assign write = access && pwrite_i && !pslverr_o;
  assign write_value = pwdata_i & strobe_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (psel_i) begin
      rdata_q <= read_data;
      error_q <= pwrite_i ? (!write_mapped || write_refused) : !read_mapped;
    end
  end

  // pready follows init_done by a cycle, so the first transfer already reads the sweep as ended
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  assign pready_o  = init_done_q;
  assign prdata_o  = (access && !pwrite_i && !pslverr_o) ? rdata_q : '0;
  assign pslverr_o = psel_i && penable_i && error_q;

  // register writes
  logic                    write_inject;
  logic  [ERROR_KINDS-1:0] irq_error;
  word_t                   irq_event;
  logic                    maint_start;

  assign maint_start = write && maint_start_write;

  assign write_inject = write && (paddr_i == REG_INJECT) && pstrb_i[INJECT_ARM/8] &&
                        pwdata_i[INJECT_ARM];
  assign counter_clear = write && (paddr_i == REG_COUNTER_CTRL) && write_value[COUNTER_CLEAR];

  always_comb begin
    for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
      error_clear[kind] = write && in_errors && (32'(error_kind) == kind) &&
                          (32'(error_offset) == ERROR_STATUS) && write_value[ERROR_STATUS_VALID];
    end
    irq_error = error_logged;
    irq_event = word_t'(irq_error);
    irq_event[IRQ_MAINT_DONE] = maint_done;
  end

  word_t address_low;

  assign address_low = merge(
      {maint_line_q[ADDR_LOW_W-1:0], LINE_OFFSET_W'(0)}, strobe_mask, pwdata_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      migration_q <= MIGRATION_RESET;
      rate_q <= RATE_RESET;
      placement_static_q <= PLACEMENT_RESET[PLACEMENT_STATIC];
      maint_line_q <= '0;
      maint_way_q <= '0;
      maint_cmd_q <= '0;
      maint_done_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= IRQ_ENABLE_RESET;
      inject_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((irq_status_q & irq_enable_q) != '0);

      // events set status bits after the write-one-to-clear of this cycle
      if (write && (paddr_i == REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~write_value) | irq_event;
      end else begin
        irq_status_q <= irq_status_q | irq_event;
      end
      if (maint_done) begin
        maint_done_q <= 1'b1;
      end

      if (write) begin
        case (paddr_i)
          REG_MIGRATION: begin
            migration_q <= merge(migration_q, strobe_mask, pwdata_i & 32'h0000_0331);
          end
          REG_RATE: begin
            rate_q <= merge(rate_q, strobe_mask, pwdata_i & 32'hFFFF_000F);
          end
          REG_PLACEMENT: begin
            if (pstrb_i[PLACEMENT_STATIC/8]) begin
              placement_static_q <= pwdata_i[PLACEMENT_STATIC];
            end
          end
          REG_MAINT_ADDR_LO: begin
            maint_line_q[ADDR_LOW_W-1:0] <= address_low[31:LINE_OFFSET_W];
          end
          REG_MAINT_ADDR_HI: begin
            maint_line_q[LADDR_W-1:ADDR_LOW_W] <= addr_high_t
                '(merge(word_t'(maint_line_q[LADDR_W-1:ADDR_LOW_W]), strobe_mask, pwdata_i));
          end
          REG_MAINT_WAY: begin
            maint_way_q <= merge(maint_way_q, strobe_mask, pwdata_i & 32'h3F0F_00FF);
          end
          REG_MAINT_CMD: begin
            maint_cmd_q <= merge(maint_cmd_q, strobe_mask, pwdata_i & 32'h0000_0033);
          end
          REG_MAINT_STATUS: begin
            if (write_value[MAINT_STATUS_DONE] && !maint_done) begin
              maint_done_q <= 1'b0;
            end
          end
          REG_IRQ_ENABLE: begin
            irq_enable_q <= merge(irq_enable_q, strobe_mask, pwdata_i & 32'h0000_013F);
          end
          REG_INJECT: begin
            inject_q <= merge(inject_q, strobe_mask, pwdata_i & 32'h003F_1FF3);
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign irq_o = irq_q;

  // configuration output
  assign config_o.migration_enable = migration_q[MIGRATION_ENABLE];
  assign config_o.yard_threshold = migration_q[MIGRATION_YARD_LSB+:THRESHOLD_W];
  assign config_o.hub_threshold = migration_q[MIGRATION_HUB_LSB+:THRESHOLD_W];
  assign config_o.rate_tokens = rate_q[RATE_TOKENS_LSB+:RATE_TOKENS_W];
  assign config_o.rate_period = rate_q[RATE_PERIOD_LSB+:RATE_PERIOD_W];
  assign config_o.placement_static = placement_static_q;

  // one-shot injection pulse to the addressed bank
  logic    [NUM_BANKSETS-1:0][BANKS-1:0] inject_valid_q;
  inject_t                               inject_fields_q;

  assign inject_request.valid = 1'b1;
  assign inject_request.kind = cm_inject_e'(inject_kind);
  assign inject_request.bit_index = pwdata_i[INJECT_BIT_LSB+:INJECT_BIT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_valid_q  <= '0;
      inject_fields_q <= '0;
    end else begin
      for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          inject_valid_q[bankset][bank] <= write_inject && (32'(inject_bankset) == bankset) &&
                                           (32'(inject_bank) == bank);
        end
      end
      if (write_inject) begin
        inject_fields_q <= inject_request;
      end
    end
  end

  always_comb begin
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        inject_o[bankset][bank] = inject_fields_q;
        inject_o[bankset][bank].valid = inject_valid_q[bankset][bank];
      end
    end
  end

  // maintenance operations
  logic     ops_tx_valid;
  cm_flit_t ops_tx_flit;

  cm_maint_ops #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_ops (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (maint_start),
      .op_i           (cm_maint_e'(command_op)),
      .target_i       (cm_maint_target_e'(command_target)),
      .line_i         (maint_line_q),
      .bankset_i      (maint_way_q[MAINT_WAY_BANKSET_LSB+:MAINT_WAY_BANKSET_W]),
      .bank_i         (maint_way_q[MAINT_WAY_BANK_LSB+:MAINT_WAY_BANK_W]),
      .set_i          (maint_way_q[MAINT_WAY_SET_LSB+:MAINT_WAY_SET_W]),
      .way_i          (maint_way_q[MAINT_WAY_WAY_LSB+:MAINT_WAY_WAY_W]),
      .busy_o         (maint_busy),
      .done_o         (maint_done),
      .drain_request_o(drain_request_o),
      .drain_done_i   (drain_done_i),
      .tx_valid_o     (ops_tx_valid),
      .tx_flit_o      (ops_tx_flit),
      .tx_ready_i     (ep_tx_ready_i[CLASS_REQ]),
      .rx_valid_i     (ep_rx_valid_i && ep_rx_flit_i.hdr.cls == CLASS_RSP),
      .rx_op_i        (ep_rx_flit_i.hdr.op),
      .rx_src_i       (ep_rx_flit_i.hdr.src),
      .rx_credit_i    (ep_rx_flit_i.hdr.credit)
  );

  // requests only, and every answer is taken at once
  always_comb begin
    ep_tx_valid_o = '0;
    ep_tx_valid_o[CLASS_REQ] = ops_tx_valid;
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      ep_tx_flit_o[class_index] = '0;
    end
    ep_tx_flit_o[CLASS_REQ] = ops_tx_flit;
  end
  assign ep_rx_ready_o[CLASS_REQ] = 1'b0;
  assign ep_rx_ready_o[CLASS_SNP] = 1'b0;
  assign ep_rx_ready_o[CLASS_RSP] = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, ep_tx_ready_i[CLASS_SNP], ep_tx_ready_i[CLASS_RSP],
                           ep_rx_flit_i, address_low[LINE_OFFSET_W-1:0]};

  `CM_ASSERT_INIT(maint_build_valid,
                  NUM_CORES <= MAX_CORES && NUM_BANKSETS <= MAX_BANKSETS && NUM_MSHRS <= MAX_MSHRS)
  `CM_ASSERT_KNOWN(maint_apb_known, {psel_i, penable_i})
  `CM_ASSERT(maint_apb_setup_first, (psel_i && penable_i) |-> $past(psel_i))
  `CM_ASSERT(maint_apb_stable, (psel_i && penable_i) |-> ($stable(paddr_i) && $stable(pwrite_i)
                               && $stable(pwdata_i)))
  `CM_ASSERT_NEVER(maint_ready_before_init, pready_o && !init_done_i)
  `CM_ASSERT(maint_rx_response, ep_rx_valid_i |-> (ep_rx_flit_i.hdr.cls == CLASS_RSP))
  `CM_ASSERT(maint_done_after_busy, maint_done |-> maint_busy)

endmodule
