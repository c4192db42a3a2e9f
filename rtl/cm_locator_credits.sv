`include "cm_assert.svh"

module cm_locator_credits
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    localparam int unsigned TARGETS      = loc_targets(NUM_CORES),
    localparam int unsigned WB_RETURN_W  = $clog2(WB_RETURN_MAX + 1)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,

    // bank command queues
    input  logic                         cmd_take_i,
    input  cm_loc_target_t               cmd_take_target_i,
    input  logic                         cmd_return_i,
    input  cm_loc_target_t               cmd_return_target_i,
    output logic           [TARGETS-1:0] cmd_available_o,

    // fill buffers, by id
    input  logic                         fill_take_i,
    input  cm_loc_target_t               fill_take_target_i,
    output cm_fill_t                     fill_take_id_o,
    input  logic                         fill_return_i,
    input  cm_loc_target_t               fill_return_target_i,
    input  cm_fill_t                     fill_return_id_i,
    output logic           [TARGETS-1:0] fill_available_o,

    // write-back buffer share
    input  logic                   wb_take_i,
    input  logic [WB_RETURN_W-1:0] wb_return_i,
    output logic                   wb_available_o,
    output logic                   wb_miss_available_o,

    // request credits owed to the adapters
    input  logic     owed_add_i,
    input  cm_core_t owed_add_core_i,
    output logic     owed_valid_o,
    output cm_core_t owed_core_o,
    input  logic     owed_sent_i
);

  localparam int unsigned CMD_COUNT_W = $clog2(BANK_CMD_CREDITS + 1);
  localparam int unsigned OWED_W = $clog2(LOC_REQ_CREDITS + 1);

  localparam int unsigned TARGET_INDEX_W = $clog2(TARGETS);

  typedef logic [FILL_BUFFERS-1:0] fill_mask_t;
  typedef logic [TARGET_INDEX_W-1:0] target_index_t;
  typedef logic [OWED_W-1:0] owed_t;

  fill_mask_t                       fill_free_q  [  TARGETS];
  fill_mask_t                       fill_free_d  [  TARGETS];
  cm_loc_wb_count_t                 wb_share;
  cm_loc_wb_count_t                 wb_used_q;
  cm_loc_wb_count_t                 wb_used_d;
  cm_loc_wb_count_t                 wb_count;
  owed_t                            owed_q       [NUM_CORES];
  owed_t                            owed_d       [NUM_CORES];
  logic             [NUM_CORES-1:0] owed_request;
  logic             [NUM_CORES-1:0] owed_grant;

  // bank command queues
  for (genvar target = 0; target < TARGETS; target++) begin : g_cmd
    logic                   take;
    logic                   give;
    logic [CMD_COUNT_W-1:0] count;

    assign take = cmd_take_i && (cmd_take_target_i == cm_loc_target_t'(target));
    assign give = cmd_return_i && (cmd_return_target_i == cm_loc_target_t'(target));

    cm_credit_counter #(
        .CREDITS   (BANK_CMD_CREDITS),
        .MAX_RETURN(1)
    ) u_counter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (take),
        .return_i   (give),
        .available_o(cmd_available_o[target]),
        .count_o    (count)
    );

    `CM_ASSERT(credits_cmd_pool_range, 32'(count) <= BANK_CMD_CREDITS)
  end

  // fill buffer ids, lowest free first
  always_comb begin
    fill_take_id_o = '0;
    for (int unsigned id = FILL_BUFFERS; id > 0; id--) begin
      if (fill_free_q[target_index_t'(fill_take_target_i)][id-1]) begin
        fill_take_id_o = cm_fill_t'(id - 1);
      end
    end
  end

  always_comb begin
    for (int unsigned target = 0; target < TARGETS; target++) begin
      fill_free_d[target] = fill_free_q[target];
      if (fill_take_i && fill_take_target_i == cm_loc_target_t'(target)) begin
        fill_free_d[target][fill_take_id_o] = 1'b0;
      end
      if (fill_return_i && fill_return_target_i == cm_loc_target_t'(target)) begin
        fill_free_d[target][fill_return_id_i] = 1'b1;
      end
      fill_available_o[target] = (fill_free_q[target] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned target = 0; target < TARGETS; target++) begin
        fill_free_q[target] <= '1;
      end
    end else begin
      fill_free_q <= fill_free_d;
    end
  end

  // write-back share, counted as credits in use
  assign wb_share = loc_wb_share(NUM_BANKSETS, bankset_i);
  assign wb_used_d = wb_used_q + cm_loc_wb_count_t'(wb_take_i) - cm_loc_wb_count_t'(wb_return_i);
  assign wb_count = wb_share - wb_used_q;
  assign wb_available_o = (wb_count != '0);

  // One credit is kept for parity evictions. Otherwise misses could hold every credit while one
  // of them waits for the way that a parity error locked.
  assign wb_miss_available_o = (wb_count > cm_loc_wb_count_t'(PARITY_WB_RESERVE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_used_q <= '0;
    end else begin
      wb_used_q <= wb_used_d;
    end
  end

  // request credits owed, returned one message per cycle
  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      owed_request[core] = (owed_q[core] != '0);
    end
  end

  cm_rr_arbiter #(
      .N(NUM_CORES)
  ) u_owed_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(owed_request),
      .grant_o  (owed_grant),
      .advance_i(owed_sent_i)
  );

  always_comb begin
    owed_core_o = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (owed_grant[core]) begin
        owed_core_o = cm_core_t'(core);
      end
    end
  end

  assign owed_valid_o = |owed_request;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      owed_d[core] = owed_q[core];
      if (owed_add_i && owed_add_core_i == cm_core_t'(core)) begin
        owed_d[core] = owed_d[core] + owed_t'(1);
      end
      if (owed_sent_i && owed_core_o == cm_core_t'(core)) begin
        owed_d[core] = owed_d[core] - owed_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        owed_q[core] <= '0;
      end
    end else begin
      owed_q <= owed_d;
    end
  end

  `CM_ASSERT_INIT(credits_banksets_valid, NUM_BANKSETS >= 2 && NUM_BANKSETS <= MAX_BANKSETS)
  `CM_ASSERT_KNOWN(credits_control_known, {cmd_take_i, cmd_return_i, fill_take_i, fill_return_i,
                                           wb_take_i, wb_return_i, owed_add_i, owed_sent_i})
  `CM_ASSERT(credits_cmd_take_range, cmd_take_i |-> (32'(cmd_take_target_i) < TARGETS))
  `CM_ASSERT(credits_cmd_return_range, cmd_return_i |-> (32'(cmd_return_target_i) < TARGETS))
  `CM_ASSERT(
      credits_fill_take_free,
      fill_take_i |-> (32'(fill_take_target_i) < TARGETS && fill_free_q[target_index_t'(fill_take_target_i)] != '0))
  `CM_ASSERT(
      credits_fill_return_taken,
      fill_return_i |-> (32'(fill_return_target_i) < TARGETS && !fill_free_q[target_index_t'(fill_return_target_i)][fill_return_id_i]))
  `CM_ASSERT(credits_wb_pool_range, wb_used_q <= wb_share)
  `CM_ASSERT_NEVER(credits_wb_underflow, wb_take_i && !wb_available_o)
  `CM_ASSERT_NEVER(credits_wb_overflow, 32'(wb_return_i) > 32'(wb_used_q) + 32'(wb_take_i))
  `CM_ASSERT(credits_wb_return_range, 32'(wb_return_i) <= WB_RETURN_MAX)
  `CM_ASSERT_NEVER(credits_owed_sent_empty, owed_sent_i && !owed_valid_o)

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_owed_checks
    `CM_ASSERT(credits_owed_range, 32'(owed_q[core]) <= LOC_REQ_CREDITS)
  end

endmodule
