`include "cm_assert.svh"

module cm_locator_slots
  import cm_pkg::*;
#(
    parameter  int unsigned SLOTS        = 2,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    localparam int unsigned SET_W        = set_w(BANK_KB),
    localparam int unsigned INDEX_W      = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a command to a way starts
    output logic                    free_o,
    output logic      [INDEX_W-1:0] free_index_o,
    input  logic                    start_i,
    input  cm_laddr_t               start_line_i,
    input  cm_bank_t                start_bank_i,
    input  cm_way_t                 start_way_i,
    input  logic                    start_clear_i,
    output logic      [  SLOTS-1:0] valid_o,
    output cm_laddr_t               line_o       [SLOTS],

    // its completion from the bank
    input  logic                  done_i,
    input  cm_laddr_t             done_addr_i,
    input  cm_way_t               done_way_i,
    output logic      [SLOTS-1:0] end_event_o,
    output logic                  clear_o,
    output cm_bank_t              clear_bank_o,
    output logic      [SET_W-1:0] clear_set_o,
    output cm_way_t               clear_way_o
);

  typedef logic [SLOTS-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SET_W-1:0] set_t;

  mask_t     valid_q;
  mask_t     valid_d;
  mask_t     clear_q;
  mask_t     done_match;
  cm_laddr_t line_q     [SLOTS];
  cm_bank_t  bank_q     [SLOTS];
  cm_way_t   way_q      [SLOTS];
  index_t    done_slot;

  always_comb begin
    free_o = 1'b0;
    free_index_o = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (!valid_q[slot-1]) begin
        free_o = 1'b1;
        free_index_o = index_t'(slot - 1);
      end
    end
  end

  always_comb begin
    done_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      done_match[slot] = done_i && valid_q[slot] && line_q[slot] == done_addr_i &&
                         way_q[slot] == done_way_i;
      if (done_match[slot]) begin
        done_slot = index_t'(slot);
      end
    end
  end

  always_comb begin
    valid_d = valid_q & ~done_match;
    if (start_i) begin
      valid_d[free_index_o] = 1'b1;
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
    if (start_i) begin
      line_q[free_index_o]  <= start_line_i;
      bank_q[free_index_o]  <= start_bank_i;
      way_q[free_index_o]   <= start_way_i;
      clear_q[free_index_o] <= start_clear_i;
    end
  end

  assign valid_o = valid_q;
  assign line_o = line_q;
  assign end_event_o = done_match;

  // the way leaves the copy when the command removed the line
  assign clear_o = |(done_match & clear_q);
  assign clear_bank_o = bank_q[done_slot];
  assign clear_set_o = set_t'(addr_set(line_q[done_slot], NUM_BANKSETS, BANK_KB));
  assign clear_way_o = way_q[done_slot];

  `CM_ASSERT_KNOWN(slots_control_known, {start_i, done_i})
  `CM_ASSERT_NEVER(slots_start_without_slot, start_i && !free_o)
  `CM_ASSERT_NEVER(slots_free_missed, valid_q != '1 && !free_o)
  `CM_ASSERT_ONEHOT0(slots_done_one_slot, done_match)

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    for (genvar other = slot + 1; other < SLOTS; other++) begin : g_pair
      `CM_ASSERT_NEVER(slots_line_unique,
                       valid_q[slot] && valid_q[other] && line_q[slot] == line_q[other])
    end
  end

endmodule
