`include "cm_assert.svh"

module cm_maint_errors
  import cm_pkg::*;
  import cm_reg_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    localparam int unsigned BANKS = NUM_CORES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // error events from the banks, locators and memory interfaces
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

    // one record per kind
    input  logic      [ERROR_KINDS-1:0] clear_i,
    output logic      [ERROR_KINDS-1:0] logged_o,
    output logic      [ERROR_KINDS-1:0] record_valid_o,
    output cm_laddr_t                   record_addr_o [ERROR_KINDS],
    output logic      [ APB_DATA_W-1:0] record_count_o[ERROR_KINDS]
);

  localparam int unsigned SOURCES = NUM_BANKSETS * BANKS;
  localparam int unsigned HITS_W = $clog2(SOURCES + 1);

  typedef logic [HITS_W-1:0] hits_t;
  typedef logic [APB_DATA_W-1:0] count_t;

  // input stage, every event of every source
  logic      [ERROR_KINDS-1:0][SOURCES-1:0] valid_d;
  logic      [ERROR_KINDS-1:0][SOURCES-1:0] valid_q;
  cm_laddr_t                                ecc_addr_q   [     SOURCES];
  cm_laddr_t                                parity_addr_q[     SOURCES];
  cm_laddr_t                                fatal_addr_q [NUM_BANKSETS];
  cm_laddr_t                                axi_addr_q   [   MEM_PORTS];

  always_comb begin
    valid_d = '0;
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        valid_d[ERROR_CORRECTABLE][bankset*BANKS+bank] =
            bank_ecc_valid_i[bankset][bank] && !bank_ecc_uncorrectable_i[bankset][bank];
        valid_d[ERROR_UNCORRECTABLE][bankset*BANKS+bank] =
            bank_ecc_valid_i[bankset][bank] && bank_ecc_uncorrectable_i[bankset][bank];
        valid_d[ERROR_TAG_PARITY][bankset*BANKS+bank] = bank_parity_valid_i[bankset][bank];
      end
      valid_d[ERROR_LOCATOR_FATAL][bankset] = locator_fatal_valid_i[bankset];
    end
    for (int unsigned port = 0; port < MEM_PORTS; port++) begin
      valid_d[ERROR_AXI_READ][port]  = axi_error_valid_i[port] && !axi_error_write_i[port];
      valid_d[ERROR_AXI_WRITE][port] = axi_error_valid_i[port] && axi_error_write_i[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_ecc_valid_i[bankset][bank]) begin
          ecc_addr_q[bankset*BANKS+bank] <= bank_ecc_addr_i[bankset][bank];
        end
        if (bank_parity_valid_i[bankset][bank]) begin
          parity_addr_q[bankset*BANKS+bank] <= bank_parity_addr_i[bankset][bank];
        end
      end
      if (locator_fatal_valid_i[bankset]) begin
        fatal_addr_q[bankset] <= locator_fatal_addr_i[bankset];
      end
    end
    for (int unsigned port = 0; port < MEM_PORTS; port++) begin
      if (axi_error_valid_i[port]) begin
        axi_addr_q[port] <= axi_error_addr_i[port];
      end
    end
  end

  // flatten the addresses of each kind, lowest index first
  cm_laddr_t source_addr[ERROR_KINDS][SOURCES];

  always_comb begin
    for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        source_addr[kind][source] = '0;
      end
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_addr[ERROR_CORRECTABLE][source]   = ecc_addr_q[source];
      source_addr[ERROR_UNCORRECTABLE][source] = ecc_addr_q[source];
      source_addr[ERROR_TAG_PARITY][source]    = parity_addr_q[source];
    end
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      source_addr[ERROR_LOCATOR_FATAL][bankset] = fatal_addr_q[bankset];
    end
    for (int unsigned port = 0; port < MEM_PORTS; port++) begin
      source_addr[ERROR_AXI_READ][port]  = axi_addr_q[port];
      source_addr[ERROR_AXI_WRITE][port] = axi_addr_q[port];
    end
  end

  // count the events and take the address of the lowest source by AND-OR
  logic      [ERROR_KINDS-1:0]              valid;
  logic      [ERROR_KINDS-1:0][SOURCES-1:0] first;
  hits_t                                    hits      [ERROR_KINDS];
  cm_laddr_t                                first_addr[ERROR_KINDS];

  always_comb begin
    for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
      valid[kind] = |valid_q[kind];
      first[kind] = valid_q[kind] & (~valid_q[kind] + 1'b1);
      hits[kind] = '0;
      first_addr[kind] = '0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        hits[kind] = hits[kind] + hits_t'(valid_q[kind][source]);
        first_addr[kind] = first_addr[kind] |
            (source_addr[kind][source] & {$bits(cm_laddr_t) {first[kind][source]}});
      end
    end
  end

  // records
  cm_laddr_t                   record_addr_q  [ERROR_KINDS];
  count_t                      record_count_q [ERROR_KINDS];
  logic      [ERROR_KINDS-1:0] record_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
      for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
        record_count_q[kind] <= '0;
      end
    end else begin
      for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
        // a clear starts a new record that already holds this cycle's events
        if (clear_i[kind]) begin
          record_valid_q[kind] <= valid[kind];
          record_count_q[kind] <= count_t'(hits[kind]);
        end else if (valid[kind]) begin
          record_valid_q[kind] <= 1'b1;
          if (record_count_q[kind] > ~count_t'(hits[kind])) begin
            record_count_q[kind] <= '1;
          end else begin
            record_count_q[kind] <= record_count_q[kind] + count_t'(hits[kind]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
      if (valid[kind] && (clear_i[kind] || !record_valid_q[kind])) begin
        record_addr_q[kind] <= first_addr[kind];
      end
    end
  end

  assign logged_o = valid;
  assign record_valid_o = record_valid_q;

  always_comb begin
    for (int unsigned kind = 0; kind < ERROR_KINDS; kind++) begin
      record_addr_o[kind]  = record_valid_q[kind] ? record_addr_q[kind] : '0;
      record_count_o[kind] = record_count_q[kind];
    end
  end

  `CM_ASSERT_INIT(errors_sources_fit, NUM_BANKSETS <= MAX_BANKSETS && NUM_CORES <= MAX_CORES)

  for (genvar kind = 0; kind < ERROR_KINDS; kind++) begin : g_check
    `CM_ASSERT(errors_count_needs_record, record_valid_q[kind] || (record_count_q[kind] == '0))
    `CM_ASSERT(errors_first_one_hot, $onehot0(first[kind]))
  end
  `CM_ASSERT_KNOWN(errors_valid_known, valid_q)

endmodule
