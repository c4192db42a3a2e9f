`include "cm_assert.svh"

module cm_migration_engine
  import cm_pkg::*;
  import cm_reg_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,
    // the engine reads only the enable and the rate limiter
    /* verilator lint_off UNUSEDSIGNAL */
    input cm_config_t  config_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // mesh endpoint, receive only
    output logic     [NUM_CLASSES-1:0] ep_tx_valid_o,
    output cm_flit_t                   ep_tx_flit_o [NUM_CLASSES],
    // nothing is sent, so ready is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NUM_CLASSES-1:0] ep_tx_ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       ep_rx_valid_i,
    input  cm_flit_t                   ep_rx_flit_i,
    output logic     [NUM_CLASSES-1:0] ep_rx_ready_o,

    // start and its answer
    output logic          start_valid_o,
    output cm_mig_start_t start_o,
    input  logic          start_ready_i,
    input  logic          answer_valid_i,
    input  cm_mig_slot_t  answer_slot_i,
    input  logic          answer_taken_i,

    // both lock answers in
    output logic         locked_valid_o,
    output cm_mig_slot_t locked_slot_o,
    output logic         locked_source_o,
    output logic         locked_victim_o,

    // cancellation and end of a slot
    input cm_mig_mask_t cancel_i,
    input logic         done_valid_i,
    input cm_mig_slot_t done_slot_i,
    input logic         done_committed_i,

    // line buffer read for the Installs
    input  cm_mig_slot_t read_slot_i,
    input  cm_mig_line_e read_line_i,
    input  logic         read_beat_i,
    output cm_mig_beat_t read_o,

    // drop events for the counters and coverage
    output logic drop_o
);

  localparam int unsigned BANKS = NUM_CORES + 1;
  localparam int unsigned TOKEN_W = RATE_TOKENS_W;
  localparam int unsigned PERIOD_W = RATE_PERIOD_W;
  localparam int unsigned COUNT_W = $clog2(CANDIDATE_DEPTH + 1);

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_STARTING = 2'd1,
    SLOT_LOCKING = 2'd2,
    SLOT_LOCKED = 2'd3
  } slot_state_e;

  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [BEATS-1:0] beats_t;

  cm_hdr_t                             rx_hdr;
  logic                                rx_enable_q;
  logic                                rx_candidate;
  logic                                rx_answer;
  cm_mig_start_t                       candidate;
  logic                                candidate_push;
  logic                                drop_q;
  logic                                candidate_ready;
  logic                                candidate_valid;
  cm_mig_start_t                       candidate_head;
  logic                                candidate_pop;
  logic          [        COUNT_W-1:0] candidate_count;

  token_t                              tokens_q;
  token_t                              tokens_d;
  period_t                             period_count_q;
  period_t                             period_count_d;
  logic                                token_available;
  logic                                refill;

  slot_state_e                         state_q         [MIGRATION_SLOTS];
  slot_state_e                         state_d         [MIGRATION_SLOTS];
  cm_bank_t                            source_q        [MIGRATION_SLOTS];
  logic          [MIGRATION_SLOTS-1:0] answered_q;
  logic          [MIGRATION_SLOTS-1:0] answered_d;
  logic          [MIGRATION_SLOTS-1:0] source_locked_q;
  logic          [MIGRATION_SLOTS-1:0] source_locked_d;
  logic          [MIGRATION_SLOTS-1:0] victim_locked_q;
  logic          [MIGRATION_SLOTS-1:0] victim_locked_d;
  beats_t                              beats_q         [MIGRATION_SLOTS] [SWAP_LINES];
  beats_t                              beats_d         [MIGRATION_SLOTS] [SWAP_LINES];
  logic          [MIGRATION_SLOTS-1:0] cancelled_q;
  logic          [MIGRATION_SLOTS-1:0] cancelled_d;
  cm_mig_lock_t                        lock_q          [MIGRATION_SLOTS] [SWAP_LINES];
  cm_data_t                            data_q          [MIGRATION_SLOTS] [SWAP_LINES] [BEATS];
  logic                                poison_q        [MIGRATION_SLOTS] [SWAP_LINES] [BEATS];

  logic          [MIGRATION_SLOTS-1:0] slot_free;
  logic                                free_any;
  cm_mig_slot_t                        free_slot;
  logic                                start_load;
  logic                                start_valid_q;
  cm_mig_start_t                       start_q;
  logic          [MIGRATION_SLOTS-1:0] report_ready;
  logic                                report_any;
  cm_mig_slot_t                        report_slot;
  logic                                locked_valid_q;
  cm_mig_slot_t                        locked_slot_q;
  logic                                locked_source_q;
  logic                                locked_victim_q;

  cm_bank_t                            rx_bank;
  cm_mig_slot_t                        rx_slot;
  cm_mig_line_e                        rx_line;
  logic                                rx_lock_data;
  logic                                rx_nack;
  cm_mig_lock_t                        rx_lock;

  // receive side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_enable_q <= 1'b0;
    end else begin
      rx_enable_q <= 1'b1;
    end
  end

  // Every class is taken so that a stray flit cannot block a port. Only responses are addressed
  // here.
  assign ep_rx_ready_o = {NUM_CLASSES{rx_enable_q}};
  assign rx_hdr = ep_rx_flit_i.hdr;
  assign rx_candidate = ep_rx_valid_i && rx_hdr.op == OP_CANDIDATE;
  assign rx_answer = ep_rx_valid_i && (rx_hdr.op == OP_LOCK_DATA || rx_hdr.op == OP_NACK);
  assign rx_lock_data = ep_rx_valid_i && rx_hdr.op == OP_LOCK_DATA;
  assign rx_nack = ep_rx_valid_i && rx_hdr.op == OP_NACK;
  assign rx_slot = cm_mig_slot_t'(rx_hdr.mshr);
  assign rx_bank = (rx_hdr.src == ep_hub(
      bankset_i
  )) ? cm_bank_t'(NUM_CORES) : cm_bank_t'(ep_owner_core(
      rx_hdr.src
  ));
  assign rx_line = (rx_bank == source_q[rx_slot]) ? LINE_MOVING : LINE_VICTIM;

  always_comb begin
    rx_lock.addr = rx_hdr.addr;
    rx_lock.way = rx_hdr.way;
    rx_lock.valid_line = rx_hdr.valid_line;
    rx_lock.state = rx_hdr.state;
    rx_lock.sharers = rx_hdr.sharers;
    rx_lock.dirty = rx_hdr.dirty;
  end

  // the engine never sends on the mesh
  always_comb begin
    ep_tx_valid_o = '0;
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      ep_tx_flit_o[class_index] = '0;
    end
  end

  // rate limiter
  assign token_available = tokens_q != '0 && config_i.rate_tokens != '0 &&
      config_i.rate_period != '0;
  assign refill = config_i.rate_period != '0 && period_count_q >= config_i.rate_period - 1'b1;

  always_comb begin
    tokens_d = tokens_q;
    period_count_d = refill ? '0 : period_count_q + 1'b1;
    if (candidate_push) begin
      tokens_d = tokens_d - 1'b1;
    end
    if (refill && tokens_d < config_i.rate_tokens) begin
      tokens_d = tokens_d + 1'b1;
    end
    // a smaller bucket takes effect at once
    if (tokens_d > config_i.rate_tokens) begin
      tokens_d = config_i.rate_tokens;
    end
  end

  // the bucket is full after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '1;
      period_count_q <= '0;
    end else begin
      tokens_q <= tokens_d;
      period_count_q <= period_count_d;
    end
  end

  // candidate queue
  always_comb begin
    candidate = '0;
    candidate.line = rx_hdr.addr;
    candidate.way = rx_hdr.way;
    candidate.destination = rx_hdr.bank;
    candidate.source = rx_bank;
  end

  assign candidate_push = rx_candidate && config_i.migration_enable && candidate_ready &&
      token_available;

  // drop event, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= rx_candidate && !candidate_push;
    end
  end

  assign drop_o = drop_q;

  cm_fifo #(
      .T    (cm_mig_start_t),
      .DEPTH(CANDIDATE_DEPTH)
  ) u_candidate_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (candidate_push),
      .in_ready_o (candidate_ready),
      .in_data_i  (candidate),
      .out_valid_o(candidate_valid),
      .out_ready_i(candidate_pop),
      .out_data_o (candidate_head),
      .count_o    (candidate_count)
  );

  // slot allocation, lowest free first
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int unsigned slot = MIGRATION_SLOTS; slot > 0; slot--) begin
      slot_free[slot-1] = state_q[slot-1] == SLOT_FREE;
      if (slot_free[slot-1]) begin
        free_any  = 1'b1;
        free_slot = cm_mig_slot_t'(slot - 1);
      end
    end
  end

  assign start_load = candidate_valid && free_any && (!start_valid_q || start_ready_i);
  assign candidate_pop = start_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
    end else if (start_load) begin
      start_valid_q <= 1'b1;
    end else if (start_ready_i) begin
      start_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_load) begin
      start_q <= candidate_head;
      start_q.slot <= free_slot;
    end
  end

  assign start_valid_o = start_valid_q;
  assign start_o = start_q;

  // lock answers complete a slot in the order they finish
  always_comb begin
    report_any  = 1'b0;
    report_slot = '0;
    for (int unsigned slot = MIGRATION_SLOTS; slot > 0; slot--) begin
      report_ready[slot-1] = state_q[slot-1] == SLOT_LOCKING && answered_q[slot-1] &&
          beats_q[slot-1][LINE_VICTIM] == '1;
      if (report_ready[slot-1]) begin
        report_any  = 1'b1;
        report_slot = cm_mig_slot_t'(slot - 1);
      end
    end
  end

  // slot state
  always_comb begin
    state_d = state_q;
    answered_d = answered_q;
    source_locked_d = source_locked_q;
    victim_locked_d = victim_locked_q;
    beats_d = beats_q;
    cancelled_d = cancelled_q;

    if (start_load) begin
      state_d[free_slot] = SLOT_STARTING;
      answered_d[free_slot] = 1'b0;
      source_locked_d[free_slot] = 1'b0;
      victim_locked_d[free_slot] = 1'b0;
      beats_d[free_slot][LINE_MOVING] = '0;
      beats_d[free_slot][LINE_VICTIM] = '0;
      cancelled_d[free_slot] = 1'b0;
    end

    if (answer_valid_i) begin
      state_d[answer_slot_i] = answer_taken_i ? SLOT_LOCKING : SLOT_FREE;
    end

    if (rx_lock_data) begin
      beats_d[rx_slot][rx_line][rx_hdr.beat] = 1'b1;
      if (rx_line == LINE_MOVING && beats_q[rx_slot][LINE_MOVING][!rx_hdr.beat]) begin
        answered_d[rx_slot] = 1'b1;
        source_locked_d[rx_slot] = 1'b1;
      end
      if (rx_line == LINE_VICTIM) begin
        victim_locked_d[rx_slot] = 1'b1;
      end
    end

    // a LockVictim that finds no way to choose is answered with a Nack, which stands for both beats
    if (rx_nack && rx_line == LINE_MOVING) begin
      answered_d[rx_slot] = 1'b1;
    end
    if (rx_nack && rx_line == LINE_VICTIM) begin
      beats_d[rx_slot][LINE_VICTIM] = '1;
    end

    if (report_any) begin
      state_d[report_slot] = SLOT_LOCKED;
    end

    cancelled_d = cancelled_d | cancel_i;

    if (done_valid_i) begin
      state_d[done_slot_i] = SLOT_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < MIGRATION_SLOTS; slot++) begin
        state_q[slot] <= SLOT_FREE;
        beats_q[slot][LINE_MOVING] <= '0;
        beats_q[slot][LINE_VICTIM] <= '0;
      end
      answered_q <= '0;
      source_locked_q <= '0;
      victim_locked_q <= '0;
      cancelled_q <= '0;
    end else begin
      state_q <= state_d;
      answered_q <= answered_d;
      source_locked_q <= source_locked_d;
      victim_locked_q <= victim_locked_d;
      beats_q <= beats_d;
      cancelled_q <= cancelled_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_load) begin
      source_q[free_slot] <= candidate_head.source;
    end
  end

  // line buffers
  always_ff @(posedge clk_i) begin
    if (rx_lock_data) begin
      lock_q[rx_slot][rx_line] <= rx_lock;
      data_q[rx_slot][rx_line][rx_hdr.beat] <= ep_rx_flit_i.data;
      poison_q[rx_slot][rx_line][rx_hdr.beat] <= rx_hdr.poison;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_valid_q  <= 1'b0;
      locked_slot_q   <= '0;
      locked_source_q <= 1'b0;
      locked_victim_q <= 1'b0;
    end else begin
      locked_valid_q <= report_any;
      if (report_any) begin
        locked_slot_q   <= report_slot;
        locked_source_q <= source_locked_q[report_slot];
        locked_victim_q <= victim_locked_q[report_slot];
      end
    end
  end

  assign locked_valid_o  = locked_valid_q;
  assign locked_slot_o   = locked_slot_q;
  assign locked_source_o = locked_source_q;
  assign locked_victim_o = locked_victim_q;

  // The locator presents the read address a cycle ahead, so the word is registered here and no
  // path crosses the read port in either direction.
  cm_mig_beat_t read_q;

  always_ff @(posedge clk_i) begin
    read_q.lock   <= lock_q[read_slot_i][read_line_i];
    read_q.poison <= poison_q[read_slot_i][read_line_i][read_beat_i];
    read_q.data   <= data_q[read_slot_i][read_line_i][read_beat_i];
  end

  assign read_o = read_q;

  // the committed flag matters to the locator only
  logic unused_done;
  assign unused_done = ^{done_committed_i, candidate_count};

  `CM_ASSERT_INIT(engine_build_valid,
                  (NUM_CORES == 4 || NUM_CORES == 8) && NUM_BANKSETS >= 2 && NUM_BANKSETS <= 4)
  `CM_ASSERT_KNOWN(engine_rx_valid_known, ep_rx_valid_i)
  `CM_ASSERT_KNOWN(engine_control_known, {start_valid_o, answer_valid_i, locked_valid_o, cancel_i,
                                          done_valid_i})
  `CM_ASSERT(engine_rx_header_known, ep_rx_valid_i |-> !$isunknown(rx_hdr))
  `CM_ASSERT(engine_rx_response_only,
             ep_rx_valid_i |-> (rx_hdr.cls == CLASS_RSP && (rx_candidate || rx_answer)))
  `CM_ASSERT(engine_candidate_bankset, rx_candidate |-> (addr_bankset(rx_hdr.addr, NUM_BANKSETS
                                       ) == bankset_i))
  `CM_ASSERT(engine_candidate_destination,
             rx_candidate |-> (32'(rx_hdr.bank) < BANKS && rx_hdr.bank != candidate.source))
  `CM_ASSERT(engine_answer_open_slot,
             rx_answer |-> (state_q[rx_slot] == SLOT_LOCKING || state_q[rx_slot] == SLOT_STARTING))
  `CM_ASSERT(engine_answer_bank, rx_answer |-> (rx_hdr.bank == rx_bank))
  `CM_ASSERT_NEVER(engine_beat_twice, rx_lock_data && beats_q[rx_slot][rx_line][rx_hdr.beat])
  `CM_ASSERT_NEVER(engine_victim_answered_twice,
                   rx_nack && rx_line == LINE_VICTIM && beats_q[rx_slot][LINE_VICTIM] != '0)
  `CM_ASSERT(engine_answer_for_starting,
             answer_valid_i |-> (state_q[answer_slot_i] == SLOT_STARTING))
  `CM_ASSERT(
      engine_done_open_slot,
      done_valid_i |-> (state_q[done_slot_i] == SLOT_LOCKING || state_q[done_slot_i] == SLOT_LOCKED))
  `CM_ASSERT(engine_done_after_locked,
             (done_valid_i && state_q[done_slot_i] == SLOT_LOCKING) |-> cancelled_q[done_slot_i])
  for (genvar slot = 0; slot < MIGRATION_SLOTS; slot++) begin : g_slot_checks
    `CM_ASSERT(engine_cancel_open_slot,
               cancel_i[slot] |-> (state_q[slot] == SLOT_LOCKING || state_q[slot] == SLOT_LOCKED))
  end
  `CM_ASSERT(engine_start_slot_free_held,
             start_valid_o |-> (state_q[start_q.slot] == SLOT_STARTING))
  `CM_ASSERT_HANDSHAKE(engine_start, start_valid_o, start_ready_i, start_o)
  `CM_COVER(engine_candidate_dropped, drop_o)
  `CM_COVER(engine_all_slots_busy, slot_free == '0)
  `CM_COVER(engine_nack, rx_nack)
  `CM_COVER(engine_cancelled_done, done_valid_i && cancelled_q[done_slot_i])

endmodule
