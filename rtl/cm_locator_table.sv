`include "cm_assert.svh"

module cm_locator_table
  import cm_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    localparam int unsigned BANKS        = NUM_CORES + 1,
    localparam int unsigned SET_W        = set_w(BANK_KB),
    localparam int unsigned TAG_W        = tag_w(NUM_BANKSETS, BANK_KB)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    output logic                                      init_done_o,
    input  logic                                      read_i,
    input  logic     [SET_W-1:0]                      read_set_i,
    output logic     [BANKS-1:0][WAYS-1:0]            valid_o,
    output logic     [BANKS-1:0][WAYS-1:0][TAG_W-1:0] tag_o,
    output logic     [BANKS-1:0][WAYS-1:0]            parity_error_o,
    input  logic                                      write_i,
    input  logic     [SET_W-1:0]                      write_set_i,
    input  cm_bank_t                                  write_bank_i,
    input  cm_way_t                                   write_way_i,
    input  logic                                      write_valid_i,
    input  logic     [TAG_W-1:0]                      write_tag_i,
    // second entry of the same set, written by a migration commit
    input  logic                                      pair_i,
    input  cm_bank_t                                  pair_bank_i,
    input  cm_way_t                                   pair_way_i,
    input  logic                                      pair_valid_i,
    input  logic     [TAG_W-1:0]                      pair_tag_i
);

  localparam int unsigned SETS = BANK_KB;
  localparam int unsigned ENTRY_W = TAG_W + 2;

  typedef logic [SET_W-1:0] set_t;

  typedef struct packed {
    logic parity;
    logic valid;
    logic [TAG_W-1:0] tag;
  } entry_t;

  logic   init_done_q;
  set_t   sweep_set_q;
  set_t   read_set_q;
  entry_t write_entry;
  entry_t pair_entry;
  entry_t clear_entry;

  // init sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (!init_done_q) begin
      sweep_set_q <= sweep_set_q + set_t'(1);
      if (sweep_set_q == set_t'(SETS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_set_q <= '0;
    end else if (read_i) begin
      read_set_q <= read_set_i;
    end
  end

  // even parity over valid and tag
  assign write_entry.valid = write_valid_i;
  assign write_entry.tag = write_tag_i;
  assign write_entry.parity = ^{write_valid_i, write_tag_i};
  assign pair_entry.valid = pair_valid_i;
  assign pair_entry.tag = pair_tag_i;
  assign pair_entry.parity = ^{pair_valid_i, pair_tag_i};
  assign clear_entry = '0;

  // One array per bank and way lets a single entry be written without a mask.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic   selected;
      logic   pair_selected;
      logic   enable;
      logic   write;
      set_t   addr;
      entry_t wdata;
      entry_t rdata;
      entry_t entry;

      assign pair_selected = pair_i && (pair_bank_i == cm_bank_t'(bank)) &&
                             (pair_way_i == cm_way_t'(way));
      assign selected = pair_selected || (write_i && (write_bank_i == cm_bank_t'(bank)) &&
                        (write_way_i == cm_way_t'(way)));
      assign write = !init_done_q || selected;
      assign enable = write || read_i;
      assign addr = !init_done_q ? sweep_set_q : (selected ? write_set_i : read_set_i);
      assign wdata = !init_done_q ? clear_entry : (pair_selected ? pair_entry : write_entry);

      cm_ram_1p #(
          .DEPTH(SETS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .enable_i(enable),
          .write_i (write),
          .addr_i  (addr),
          .wdata_i (wdata),
          .rdata_o (rdata)
      );

      // write bypass
      assign entry = (selected && (write_set_i == read_set_q)) ? wdata : rdata;

      assign valid_o[bank][way] = entry.valid;
      assign tag_o[bank][way] = entry.tag;
      assign parity_error_o[bank][way] = ^entry;
    end
  end

  `CM_ASSERT_INIT(table_geometry_valid, SETS >= 2 && TAG_W <= MAX_TAG_W && SET_W <= MAX_SET_W)
  `CM_ASSERT_KNOWN(table_control_known, {read_i, write_i})
  `CM_ASSERT_NEVER(table_read_during_sweep, read_i && !init_done_q)
  `CM_ASSERT_NEVER(table_write_during_sweep, write_i && !init_done_q)
  `CM_ASSERT_NEVER(table_read_write_collision, read_i && write_i)
  `CM_ASSERT(table_write_bank_range, write_i |-> (32'(write_bank_i) < BANKS))
  `CM_ASSERT(table_pair_with_write,
             pair_i |-> (write_i && pair_bank_i != write_bank_i && 32'(pair_bank_i) < BANKS))

endmodule
