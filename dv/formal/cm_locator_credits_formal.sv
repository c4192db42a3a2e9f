`include "cm_formal.svh"

module cm_locator_credits_formal
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 2,
    parameter  int unsigned NUM_BANKSETS = 4,
    localparam int unsigned TARGETS      = loc_targets(NUM_CORES),
    localparam int unsigned RETURN_W     = $clog2(WB_RETURN_MAX + 1),
    localparam int unsigned STIMULUS_W   = 2 * TARGET_W + FILL_W + CORE_W + BANKSET_W + 9
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  localparam int unsigned OWED_W = $clog2(LOC_REQ_CREDITS + 1);
  localparam int unsigned WAIT_W = $clog2(NUM_CORES + 1);

  typedef logic [FILL_BUFFERS-1:0] fill_mask_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // stimulus
  logic                 fill_take_wanted;
  cm_loc_target_t       fill_take_target;
  logic                 fill_return_wanted;
  cm_loc_target_t       fill_return_target;
  cm_fill_t             fill_return_id;
  logic                 miss_take_wanted;
  logic                 parity_take_wanted;
  logic           [1:0] miss_return_wanted;
  logic                 parity_return_wanted;
  logic                 owed_add_wanted;
  cm_core_t             owed_add_core;
  logic                 owed_sent_wanted;
  cm_bankset_t          bankset;

  assign {fill_take_wanted, fill_take_target, fill_return_wanted, fill_return_target,
          fill_return_id, miss_take_wanted, parity_take_wanted, miss_return_wanted,
          parity_return_wanted, owed_add_wanted, owed_add_core, owed_sent_wanted, bankset} = stimulus_i;

  // the bankset is drawn in reset and kept
  cm_bankset_t bankset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bankset_q <= bankset;
    end
  end

  // credit unit
  logic                    fill_take;
  cm_fill_t                fill_take_id;
  logic                    fill_return;
  logic     [ TARGETS-1:0] fill_available;
  logic     [ TARGETS-1:0] cmd_available;
  logic                    wb_take;
  logic     [RETURN_W-1:0] wb_return;
  logic                    wb_available;
  logic                    wb_miss_available;
  logic                    owed_add;
  logic                    owed_valid;
  cm_core_t                owed_core;
  logic                    owed_sent;

  cm_locator_credits #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) u_credits (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .bankset_i           (bankset_q),
      .cmd_take_i          (1'b0),
      .cmd_take_target_i   ('0),
      .cmd_return_i        (1'b0),
      .cmd_return_target_i ('0),
      .cmd_available_o     (cmd_available),
      .fill_take_i         (fill_take),
      .fill_take_target_i  (fill_take_target),
      .fill_take_id_o      (fill_take_id),
      .fill_return_i       (fill_return),
      .fill_return_target_i(fill_return_target),
      .fill_return_id_i    (fill_return_id),
      .fill_available_o    (fill_available),
      .wb_take_i           (wb_take),
      .wb_return_i         (wb_return),
      .wb_available_o      (wb_available),
      .wb_miss_available_o (wb_miss_available),
      .owed_add_i          (owed_add),
      .owed_add_core_i     (owed_add_core),
      .owed_valid_o        (owed_valid),
      .owed_core_o         (owed_core),
      .owed_sent_i         (owed_sent)
  );

  // fill buffers held by the user, taken only when available and each returned once
  fill_mask_t held_q              [TARGETS];
  logic       take_target_valid;
  logic       return_target_valid;

  assign take_target_valid = 32'(fill_take_target) < TARGETS;
  assign return_target_valid = 32'(fill_return_target) < TARGETS;
  assign fill_take = fill_take_wanted && take_target_valid && fill_available[fill_take_target];
  assign fill_return = fill_return_wanted && return_target_valid &&
                       held_q[fill_return_target][fill_return_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned target = 0; target < TARGETS; target++) begin
        held_q[target] <= '0;
      end
    end else begin
      if (fill_return) begin
        held_q[fill_return_target][fill_return_id] <= 1'b0;
      end
      if (fill_take) begin
        held_q[fill_take_target][fill_take_id] <= 1'b1;
      end
    end
  end

  logic [TARGETS-1:0] fill_available_wrong;

  always_comb begin
    for (int unsigned target = 0; target < TARGETS; target++) begin
      fill_available_wrong[target] = fill_available[target] != (held_q[target] != '1);
    end
  end

  // write-back credits held by misses and by parity evictions
  cm_loc_wb_count_t       share;
  cm_loc_wb_count_t       miss_held_q;
  cm_loc_wb_count_t       parity_held_q;
  cm_loc_wb_count_t       held;
  logic                   miss_take;
  logic                   parity_take;
  logic             [1:0] miss_return;
  logic                   parity_return;

  assign share = loc_wb_share(NUM_BANKSETS, bankset_q);
  assign held = miss_held_q + parity_held_q;
  assign parity_take = parity_take_wanted && wb_available;
  assign miss_take = miss_take_wanted && !parity_take && wb_miss_available;
  assign wb_take = miss_take || parity_take;
  assign miss_return = (32'(miss_return_wanted) <= 32'(miss_held_q)) ? miss_return_wanted :
                                                                      2'(miss_held_q);
  assign parity_return = parity_return_wanted && (parity_held_q != '0);
  assign wb_return = RETURN_W'(miss_return) + RETURN_W'(parity_return);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_held_q   <= '0;
      parity_held_q <= '0;
    end else begin
      miss_held_q <= miss_held_q + cm_loc_wb_count_t'(miss_take) - cm_loc_wb_count_t'(miss_return);
      parity_held_q <= parity_held_q + cm_loc_wb_count_t'(parity_take) -
          cm_loc_wb_count_t'(parity_return);
    end
  end

  // request credits owed to each core, added only within the core's pool
  owed_t owed_q    [NUM_CORES];
  wait_t wait_q    [NUM_CORES];
  logic  add_valid;
  logic  owed_any;
  logic  owed_over;

  assign add_valid = 32'(owed_add_core) < NUM_CORES;
  assign owed_add  = owed_add_wanted && add_valid && (32'(owed_q[owed_add_core]) < LOC_REQ_CREDITS);
  assign owed_sent = owed_sent_wanted && owed_valid;

  always_comb begin
    owed_any  = 1'b0;
    owed_over = 1'b0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      owed_any  = owed_any || (owed_q[core] != '0);
      owed_over = owed_over || (32'(wait_q[core]) >= NUM_CORES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        owed_q[core] <= '0;
        wait_q[core] <= '0;
      end
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        owed_q[core] <= owed_q[core] +
            owed_t'(owed_add && owed_add_core == cm_core_t'(core)) -
            owed_t'(owed_sent && owed_core == cm_core_t'(core));
        if (owed_q[core] == '0 || (owed_sent && owed_core == cm_core_t'(core))) begin
          wait_q[core] <= '0;
        end else if (owed_sent && wait_q[core] != '1) begin
          wait_q[core] <= wait_q[core] + wait_t'(1);
        end
      end
    end
  end

  // fill ids: never given twice, and available exactly while one is free
  credits_fill_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_take || !held_q[fill_take_target][fill_take_id]);
  credits_fill_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_available_wrong == '0);

  // write-back share, with one credit a miss can never take
  credits_wb_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_available == (held < share));
  credits_wb_miss_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_miss_available == (32'(held) + PARITY_WB_RESERVE < 32'(share)));
  credits_wb_parity_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parity_held_q != '0 || wb_available);

  // owed request credits: sent only where owed, and each core served within NUM_CORES sends
  credits_owed_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_valid == owed_any);
  credits_owed_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !owed_valid || (32'(owed_core) < NUM_CORES && owed_q[owed_core] != '0));
  credits_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owed_over);

  `CM_FORMAL_START_IN_RESET

endmodule
