`include "cm_formal.svh"

// The bound is left out of the safety proofs and checked on its own.
// one way per bank in simulation makes fills evict and Allocates park often
`ifdef CM_FORMAL_ONE_WAY
`define CM_LOCATOR_WAYS 1
`else
`define CM_LOCATOR_WAYS 2
`endif

`ifdef CM_FORMAL_BOUND
`define CM_LOCATOR_CHECK assume
`else
`define CM_LOCATOR_CHECK assert
`endif

module cm_locator_formal
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 4,
    parameter  int unsigned NUM_BANKSETS = 2,
    parameter  int unsigned BANK_KB      = 32,
    parameter  int unsigned NUM_MSHRS    = 4,
    parameter  int unsigned MODEL_WAYS   = `CM_LOCATOR_WAYS,
    parameter  int unsigned FAIR         = 4,
    parameter  int unsigned BOUND        = 128,
    localparam int unsigned TAG_W        = tag_w(NUM_BANKSETS, BANK_KB),
    localparam int unsigned STIMULUS_W   = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  // Three lines share set 0 of bankset 0. Core 0 sends every request, so every fill goes to its
  // yard bank, and migrations move lines between that bank and the hub bank.
  localparam int unsigned LINES = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned TXNS = LOC_REQ_CREDITS;
  localparam int unsigned ANSWER_DEPTH = 8;
  localparam int unsigned WAY_INDEX_W = $clog2(MODEL_WAYS) > 0 ? $clog2(MODEL_WAYS) : 1;
  localparam int unsigned AGE_W = $clog2(BOUND + 2);
  localparam int unsigned FAIR_W = $clog2(FAIR + 1);
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned MSHR_INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned HUB = NUM_CORES;

  typedef logic [1:0] line_t;
  typedef logic [WAY_INDEX_W-1:0] way_t;
  typedef logic [1:0] txn_t;
  typedef logic [MSHR_INDEX_W-1:0] mshr_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam line_t NO_LINE = 2'd3;

  typedef enum logic [2:0] {
    ANSWER_CREDIT = 3'd0,
    ANSWER_FILL   = 3'd1,
    ANSWER_VICTIM = 3'd2,
    ANSWER_DONE   = 3'd3,
    ANSWER_CMD    = 3'd4
  } answer_e;

  typedef struct packed {
    answer_e kind;
    line_t   line;
    way_t    way;
    logic    valid_line;
    logic    credit;
    mshr_t   mshr;
    cm_fill_t fill;
  } answer_t;

  typedef struct packed {
    logic request;
    line_t request_line;
    logic [2:0] request_kind;
    txn_t request_txn;
    logic answer;
    logic answer_bank;
    logic [1:0] ready;
    logic victim_way;
    logic evict;
    logic evict_way;
    logic memory;
    logic memory_mshr;
    logic start;
    line_t start_line;
    logic start_bank;
    logic start_way;
    logic start_slot;
    logic [SLOTS-1:0] source_arrive;
    logic [SLOTS-1:0] destination_arrive;
    logic report;
    logic [1:0] lock_nack;
    logic [1:0] victim_nack;
    logic [2:0] fair;
  } stimulus_t;

  stimulus_t stimulus;

  assign stimulus = stimulus_t'(stimulus_i[$bits(stimulus_t)-1:0]);

  // line and bank names
  function automatic cm_laddr_t line_addr(input line_t line);
    return (cm_laddr_t'(line) + 1'b1) << (bankset_field_w(NUM_BANKSETS) + set_w(BANK_KB));
  endfunction

  function automatic line_t addr_line(input cm_laddr_t addr);
    line_t line;
    line = NO_LINE;
    for (int unsigned index = 0; index < LINES; index++) begin
      if (addr == line_addr(line_t'(index))) begin
        line = line_t'(index);
      end
    end
    return line;
  endfunction

  function automatic line_t tag_line(input logic [TAG_W-1:0] tag);
    line_t line;
    line = NO_LINE;
    for (int unsigned index = 0; index < LINES; index++) begin
      if (32'(tag) == index + 1) begin
        line = line_t'(index);
      end
    end
    return line;
  endfunction

  function automatic cm_bank_t bank_number(input logic bank);
    return bank ? cm_bank_t'(HUB) : '0;
  endfunction

  function automatic cm_ep_t bank_ep(input logic bank);
    return bank ? ep_hub('0) : ep_yard('0, '0);
  endfunction

  logic fair;
  logic [FAIR_W-1:0] patience_q;

  assign fair = &stimulus.fair || 32'(patience_q) == FAIR - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patience_q <= '0;
    end else begin
      patience_q <= fair ? '0 : patience_q + 1'b1;
    end
  end

  // locator ports
  logic [NUM_CLASSES-1:0] tx_valid;
  cm_flit_t tx_flit[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] tx_ready;
  logic rx_valid;
  cm_flit_t rx_flit;
  logic [NUM_CLASSES-1:0] rx_ready;
  logic start_valid;
  cm_mig_start_t start;
  logic start_ready;
  logic answer_valid;
  cm_mig_slot_t answer_slot;
  logic answer_taken;
  logic locked_valid;
  cm_mig_slot_t locked_slot;
  logic locked_source;
  logic locked_victim;
  cm_mig_mask_t cancel;
  logic done_valid;
  cm_mig_slot_t done_slot;
  logic done_committed;
  cm_mig_slot_t read_slot;
  cm_mig_line_e read_line;
  logic read_beat;
  cm_mig_beat_t read_word;
  cm_miss_read_t miss_read;
  cm_fill_sent_t fill_sent;
  logic init_done;
  logic parity_fatal_valid;
  cm_laddr_t parity_fatal_addr;

  cm_locator #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_locator (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .bankset_i           ('0),
      .ep_tx_valid_o       (tx_valid),
      .ep_tx_flit_o        (tx_flit),
      .ep_tx_ready_i       (tx_ready),
      .ep_rx_valid_i       (rx_valid),
      .ep_rx_flit_i        (rx_flit),
      .ep_rx_ready_o       (rx_ready),
      .migration_enable_i  (1'b1),
      .placement_static_i  (1'b0),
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
      .mig_read_i          (read_word),
      .miss_read_o         (miss_read),
      .fill_sent_i         (fill_sent),
      .wb_credit_i         (2'b00),
      .init_done_o         (init_done),
      .parity_fatal_valid_o(parity_fatal_valid),
      .parity_fatal_addr_o (parity_fatal_addr)
  );

  assign tx_ready = {NUM_CLASSES{fair}} | NUM_CLASSES'({stimulus.ready[1], 1'b0, stimulus.ready[0]});

  // bank ways
  logic way_valid_q[BANKS][MODEL_WAYS];
  line_t way_line_q[BANKS][MODEL_WAYS];
  logic way_locked_q[BANKS][MODEL_WAYS];
  logic way_migration_q[BANKS][MODEL_WAYS];
  logic way_owner_q[BANKS][MODEL_WAYS];
  logic way_evicting_q[BANKS][MODEL_WAYS];
  logic way_reported_q[BANKS][MODEL_WAYS];
  logic landing_q[2];
  logic landing_bank_q[2];
  way_t landing_way_q[2];
  line_t way_fill_line_q[BANKS][MODEL_WAYS];
  mshr_t way_mshr_q[BANKS][MODEL_WAYS];
  cm_fill_t way_fill_q[BANKS][MODEL_WAYS];

  // an Allocate that found no way, one per bank and set
  logic parked_q[BANKS];
  line_t parked_line_q[BANKS];
  mshr_t parked_mshr_q[BANKS];
  cm_fill_t parked_fill_q[BANKS];

  // fill buffers of the yard bank and the memory reads in flight
  logic [FILL_BUFFERS-1:0] fill_here_q;
  logic read_pending_q[NUM_MSHRS];
  cm_fill_t read_fill_q[NUM_MSHRS];

  // core 0
  logic [2:0] credits_q;
  logic txn_busy_q[TXNS];
  age_t age_q[TXNS];

  // engine
  logic slot_busy_q[SLOTS];
  logic moving_copy_q[SLOTS];
  line_t moving_buffer_q[SLOTS];
  logic victim_copy_q[SLOTS];
  line_t victim_buffer_q[SLOTS];
  logic source_wait_q[SLOTS];
  logic source_in_q[SLOTS];
  logic source_data_q[SLOTS];
  logic destination_wait_q[SLOTS];
  logic destination_in_q[SLOTS];
  logic destination_data_q[SLOTS];
  logic start_q;
  logic start_slot_q;
  line_t start_line_q;
  logic start_bank_q;
  logic start_way_q;

  logic load_start;

  assign load_start = !start_q && stimulus.start && stimulus.start_line != NO_LINE &&
      !slot_busy_q[stimulus.start_slot] && 32'(stimulus.start_way) < MODEL_WAYS;

  assign start_valid = start_q;

  always_comb begin
    start = '0;
    start.slot = cm_mig_slot_t'(start_slot_q);
    start.line = line_addr(start_line_q);
    start.source = bank_number(start_bank_q);
    start.way = cm_way_t'(start_way_q);
    start.destination = bank_number(!start_bank_q);
  end

  // the engine reports a slot locked once both lock answers are in
  logic report_any;
  logic report_slot;

  always_comb begin
    report_any  = 1'b0;
    report_slot = 1'b0;
    for (int unsigned index = SLOTS; index > 0; index--) begin
      if (source_in_q[index-1] && destination_in_q[index-1]) begin
        report_any  = 1'b1;
        report_slot = 1'(index - 1);
      end
    end
  end

  assign locked_valid  = report_any && (stimulus.report || fair);
  assign locked_slot   = cm_mig_slot_t'(report_slot);
  assign locked_source = source_data_q[report_slot];
  assign locked_victim = destination_data_q[report_slot];

  // engine buffer read, one cycle late
  logic read_slot_q;
  cm_mig_line_e read_line_q;
  logic read_beat_q;
  line_t read_buffer;
  logic read_held;

  always_comb begin
    read_held = read_line_q == LINE_MOVING ? moving_copy_q[read_slot_q] :
        victim_copy_q[read_slot_q];
    read_buffer = read_line_q == LINE_MOVING ? moving_buffer_q[read_slot_q] :
        victim_buffer_q[read_slot_q];
    if (!read_held) begin
      read_buffer = NO_LINE;
    end
    read_word = '0;
    read_word.lock.addr = line_addr(read_buffer);
    read_word.lock.valid_line = read_held;
    read_word.lock.state = MESI_E;
    read_word.data = cm_data_t'({read_buffer, read_beat_q});
  end

  // commands as the banks take them
  cm_hdr_t hdr;
  logic accept;
  logic cmd_bank;
  way_t cmd_way;
  logic cmd_slot;
  line_t cmd_line;
  mshr_t cmd_mshr;
  logic cmd_known;
  logic cmd_owned;

  assign hdr = tx_flit[CLASS_REQ].hdr;
  assign accept = tx_valid[CLASS_REQ] && tx_ready[CLASS_REQ];
  assign cmd_bank = hdr.bank == cm_bank_t'(HUB);
  assign cmd_way = way_t'(hdr.way);
  assign cmd_slot = hdr.mshr[0];
  assign cmd_mshr = mshr_t'(hdr.mshr);
  assign cmd_line = addr_line(hdr.addr);
  assign cmd_known = (hdr.bank == '0 || hdr.bank == cm_bank_t'(HUB)) &&
      hdr.dst == ep_bank(hdr.bank, '0, NUM_CORES) && (cmd_line != NO_LINE || hdr.op == OP_UNLOCK) &&
      (hdr.op == OP_LOCK_VICTIM || hdr.op == OP_ALLOCATE || 32'(hdr.way) < MODEL_WAYS);
  assign cmd_owned = way_locked_q[cmd_bank][cmd_way] && way_migration_q[cmd_bank][cmd_way] &&
      way_owner_q[cmd_bank][cmd_way] == cmd_slot;

  // Victim choice of an Allocate or a LockVictim: an invalid unlocked way first, else the way
  // that the stimulus names if it is unlocked, else the other one.
  logic choice_found[BANKS];
  way_t choice_way[BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      choice_found[bank] = 1'b0;
      choice_way[bank] = '0;
      for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
        if (!way_locked_q[bank][way] && (!choice_found[bank] ||
            way_t'(way) == way_t'(stimulus.victim_way))) begin
          choice_found[bank] = 1'b1;
          choice_way[bank] = way_t'(way);
        end
      end
      for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
        if (!way_locked_q[bank][way] && !way_valid_q[bank][way]) begin
          choice_way[bank] = way_t'(way);
        end
      end
    end
  end

  // a parked Allocate chooses again once a way of its set is free
  logic unpark[BANKS];

  // a fill installs once its data is in and its victim has left
  logic install_fill;
  way_t install_fill_way;

  always_comb begin
    install_fill = 1'b0;
    install_fill_way = '0;
    for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
      if (way_locked_q[0][way] && !way_migration_q[0][way] && !way_evicting_q[0][way] &&
          fill_here_q[way_fill_q[0][way]]) begin
        install_fill = 1'b1;
        install_fill_way = way_t'(way);
      end
    end
  end

  // a valid victim of a fill finishes its write-back
  logic evict_done;
  logic evict_bank;
  way_t evict_way;

  assign evict_bank = 1'b0;
  assign evict_way = way_t'(stimulus.evict_way);
  assign evict_done = (stimulus.evict || fair) && 32'(stimulus.evict_way) < MODEL_WAYS &&
      way_locked_q[0][evict_way] && !way_migration_q[0][evict_way] &&
      way_evicting_q[0][evict_way];

  // memory answers a read
  logic memory_send;
  mshr_t memory_mshr;

  always_comb begin
    memory_mshr = mshr_t'(stimulus.memory_mshr);
    if (fair || !read_pending_q[memory_mshr]) begin
      for (int unsigned index = NUM_MSHRS; index > 0; index--) begin
        if (read_pending_q[index-1]) begin
          memory_mshr = mshr_t'(index - 1);
        end
      end
    end
    memory_send = (stimulus.memory || fair) && read_pending_q[memory_mshr];
  end

  assign fill_sent.valid = memory_send;
  assign fill_sent.bankset = '0;
  assign fill_sent.mshr = cm_mshr_t'(memory_mshr);

  // answers to the locator, in order per bank
  answer_t answer_q[BANKS][ANSWER_DEPTH];
  logic [$clog2(ANSWER_DEPTH+1)-1:0] answer_count_q[BANKS];
  logic answer_turn_q;
  logic answer_pick;
  logic answer_pop;
  answer_t answer_head;
  logic [1:0] answer_push[BANKS];
  answer_t answer_new[BANKS][2];

  // the request of this cycle, if core 0 has a credit and the transaction number is free
  logic request_send;
  cm_req_e request_req;

  always_comb begin
    case (stimulus.request_kind)
      3'd1: request_req = REQ_READ_UNIQUE;
      3'd2: request_req = REQ_UPGRADE;
      3'd3: request_req = REQ_WRITEBACK;
      3'd4: request_req = REQ_EVICT;
      default: request_req = REQ_READ_SHARED;
    endcase
  end

  always_comb begin
    answer_pick = fair ? answer_turn_q : stimulus.answer_bank;
    if (fair && answer_count_q[answer_pick] == '0) begin
      answer_pick = !answer_pick;
    end
    answer_pop = (stimulus.answer || fair) && answer_count_q[answer_pick] != '0 &&
        rx_ready[CLASS_RSP];
    answer_head = answer_q[answer_pick][0];
    request_send = !answer_pop && stimulus.request && stimulus.request_line != NO_LINE &&
        credits_q != '0 && !txn_busy_q[stimulus.request_txn] && rx_ready[CLASS_REQ];
  end

  always_comb begin
    rx_valid = answer_pop || request_send;
    rx_flit = '0;
    rx_flit.hdr.dst = ep_locator('0);
    if (answer_pop) begin
      rx_flit.hdr.cls = CLASS_RSP;
      rx_flit.hdr.src = bank_ep(answer_pick);
      rx_flit.hdr.bank = bank_number(answer_pick);
      rx_flit.hdr.addr = answer_head.line == NO_LINE ? '0 : line_addr(answer_head.line);
      rx_flit.hdr.way = cm_way_t'(answer_head.way);
      rx_flit.hdr.mshr = cm_mshr_t'(answer_head.mshr);
      rx_flit.hdr.fill = answer_head.fill;
      rx_flit.hdr.valid_line = answer_head.valid_line;
      rx_flit.hdr.last = 1'b1;
      case (answer_head.kind)
        ANSWER_CREDIT: begin
          rx_flit.hdr.op = OP_CREDIT;
          rx_flit.hdr.credit = CREDIT_BANK_CMD;
        end
        ANSWER_FILL: begin
          rx_flit.hdr.op = OP_CREDIT;
          rx_flit.hdr.credit = CREDIT_FILL;
        end
        ANSWER_VICTIM: begin
          rx_flit.hdr.op = OP_VICTIM;
          rx_flit.hdr.credit = answer_head.credit ? CREDIT_BANK_CMD : CREDIT_LOC_REQ;
        end
        ANSWER_DONE: begin
          rx_flit.hdr.op = OP_VICTIM_DONE;
        end
        default: begin
          rx_flit.hdr.op = OP_CMD_DONE;
        end
      endcase
    end else if (request_send) begin
      rx_flit.hdr.cls = CLASS_REQ;
      rx_flit.hdr.src = ep_core('0);
      rx_flit.hdr.op = OP_REQ_FAR;
      rx_flit.hdr.req = request_req;
      rx_flit.hdr.addr = line_addr(stimulus.request_line);
      rx_flit.hdr.txn = cm_txn_t'(stimulus.request_txn);
      rx_flit.hdr.last = 1'b1;
    end
  end

  // responses to core 0
  cm_hdr_t response;
  logic response_take;
  logic credit_back;
  logic stale_ack;

  assign response = tx_flit[CLASS_RSP].hdr;
  assign response_take = tx_valid[CLASS_RSP] && tx_ready[CLASS_RSP];
  assign credit_back = response_take && response.op == OP_CREDIT;
  assign stale_ack = response_take && response.op == OP_RSP_ACK;

  // the locator's answer to a request
  logic served_command;
  logic served_ack;

  assign served_command = accept && (hdr.op == OP_REQ_FWD || hdr.op == OP_ALLOCATE);
  logic served[TXNS];

  assign served_ack = stale_ack;

  always_comb begin
    for (int unsigned index = 0; index < TXNS; index++) begin
      served[index] = (served_command && txn_t'(hdr.txn) == txn_t'(index)) ||
          (served_ack && txn_t'(response.txn) == txn_t'(index));
    end
  end

  // bank answers to each command, built from the state before the command
  logic install_last;
  logic victim_pick_found;
  way_t victim_pick;
  logic lock_granted;
  logic forward_served;

  always_comb begin
    install_last = accept && hdr.op == OP_INSTALL && hdr.beat;
    victim_pick_found = choice_found[cmd_bank];
    victim_pick = choice_way[cmd_bank];
    if (hdr.op == OP_LOCK_VICTIM && &stimulus.victim_nack) begin
      victim_pick_found = 1'b0;
    end
    lock_granted = !(&stimulus.lock_nack) && way_valid_q[cmd_bank][cmd_way] &&
        !way_locked_q[cmd_bank][cmd_way] && way_line_q[cmd_bank][cmd_way] == cmd_line;
    forward_served = (way_valid_q[cmd_bank][cmd_way] && !way_locked_q[cmd_bank][cmd_way] &&
        way_line_q[cmd_bank][cmd_way] == cmd_line) || (way_locked_q[cmd_bank][cmd_way] &&
        !way_migration_q[cmd_bank][cmd_way] && way_fill_line_q[cmd_bank][cmd_way] == cmd_line);
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      answer_push[bank] = '0;
      answer_new[bank][0] = '0;
      answer_new[bank][1] = '0;
      unpark[bank] = parked_q[bank] && choice_found[bank];
      if (accept && cmd_bank == 1'(bank)) begin
        answer_new[bank][0].kind = ANSWER_CREDIT;
        answer_new[bank][0].line = cmd_line;
        case (hdr.op)
          OP_ALLOCATE: begin
            if (choice_found[bank] && !parked_q[bank]) begin
              answer_new[bank][0].kind = ANSWER_VICTIM;
              answer_new[bank][0].credit = 1'b1;
              answer_new[bank][0].way = choice_way[bank];
              answer_new[bank][0].mshr = cmd_mshr;
              answer_new[bank][0].valid_line = way_valid_q[bank][choice_way[bank]];
              answer_new[bank][0].line = way_valid_q[bank][choice_way[bank]] ?
                  way_line_q[bank][choice_way[bank]] : NO_LINE;
            end
            answer_push[bank] = 2'd1;
          end
          OP_LOCK_VICTIM: begin
            if (victim_pick_found) begin
              answer_new[bank][0].kind = ANSWER_VICTIM;
              answer_new[bank][0].credit = 1'b1;
              answer_new[bank][0].way = victim_pick;
              answer_new[bank][0].mshr = mshr_t'(cmd_slot);
              answer_new[bank][0].valid_line = way_valid_q[bank][victim_pick];
              answer_new[bank][0].line = way_valid_q[bank][victim_pick] ?
                  way_line_q[bank][victim_pick] : NO_LINE;
            end
            answer_push[bank] = 2'd1;
          end
          OP_INSTALL: begin
            if (hdr.beat) begin
              answer_new[bank][1].kind = ANSWER_CMD;
              answer_new[bank][1].line = cmd_line;
              answer_new[bank][1].way = cmd_way;
              answer_new[bank][1].mshr = mshr_t'(cmd_slot);
              answer_push[bank] = 2'd2;
            end
          end
          OP_RELEASE, OP_UNLOCK: begin
            answer_new[bank][1].kind = ANSWER_CMD;
            answer_new[bank][1].line = cmd_line;
            answer_new[bank][1].way = cmd_way;
            answer_new[bank][1].mshr = mshr_t'(cmd_slot);
            answer_push[bank] = 2'd2;
          end
          default: begin
            answer_push[bank] = 2'd1;
          end
        endcase
      end else if (bank == 0 && install_fill) begin
        answer_new[bank][0].kind = ANSWER_FILL;
        answer_new[bank][0].fill = way_fill_q[0][install_fill_way];
        answer_new[bank][0].line = way_fill_line_q[0][install_fill_way];
        answer_push[bank] = 2'd1;
      end else if (unpark[bank]) begin
        answer_new[bank][0].kind = ANSWER_VICTIM;
        answer_new[bank][0].way = choice_way[bank];
        answer_new[bank][0].mshr = parked_mshr_q[bank];
        answer_new[bank][0].valid_line = way_valid_q[bank][choice_way[bank]];
        answer_new[bank][0].line = way_valid_q[bank][choice_way[bank]] ?
            way_line_q[bank][choice_way[bank]] : NO_LINE;
        answer_push[bank] = 2'd1;
      end else if (bank == 0 && evict_done) begin
        answer_new[bank][0].kind = ANSWER_DONE;
        answer_new[bank][0].line = way_line_q[0][evict_way];
        answer_new[bank][0].way = evict_way;
        answer_new[bank][0].mshr = way_mshr_q[0][evict_way];
        answer_push[bank] = 2'd1;
      end
    end
  end

  // one bank event a cycle besides commands, in the order above
  logic event_install;
  logic event_unpark[BANKS];
  logic event_evict;

  always_comb begin
    event_install = install_fill && !(accept && !cmd_bank);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      event_unpark[bank] = unpark[bank] && !(accept && cmd_bank == 1'(bank)) &&
          !(bank == 0 && install_fill);
    end
    event_evict = evict_done && !(accept && !cmd_bank) && !install_fill && !unpark[0];
  end

  // harness state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
          way_valid_q[bank][way] <= 1'b0;
          way_line_q[bank][way] <= '0;
          way_locked_q[bank][way] <= 1'b0;
          way_migration_q[bank][way] <= 1'b0;
          way_owner_q[bank][way] <= 1'b0;
          way_evicting_q[bank][way] <= 1'b0;
          way_reported_q[bank][way] <= 1'b1;
          way_fill_line_q[bank][way] <= '0;
          way_mshr_q[bank][way] <= '0;
          way_fill_q[bank][way] <= '0;
        end
        parked_q[bank] <= 1'b0;
        parked_line_q[bank] <= '0;
        parked_mshr_q[bank] <= '0;
        parked_fill_q[bank] <= '0;
        answer_count_q[bank] <= '0;
        for (int unsigned index = 0; index < ANSWER_DEPTH; index++) begin
          answer_q[bank][index] <= '0;
        end
      end
      fill_here_q <= '0;
      for (int unsigned stage = 0; stage < 2; stage++) begin
        landing_q[stage] <= 1'b0;
        landing_bank_q[stage] <= 1'b0;
        landing_way_q[stage] <= '0;
      end
      for (int unsigned index = 0; index < NUM_MSHRS; index++) begin
        read_pending_q[index] <= 1'b0;
        read_fill_q[index] <= '0;
      end
      credits_q <= 3'(LOC_REQ_CREDITS);
      for (int unsigned index = 0; index < TXNS; index++) begin
        txn_busy_q[index] <= 1'b0;
        age_q[index] <= '0;
      end
      for (int unsigned index = 0; index < SLOTS; index++) begin
        slot_busy_q[index] <= 1'b0;
        moving_copy_q[index] <= 1'b0;
        moving_buffer_q[index] <= '0;
        victim_copy_q[index] <= 1'b0;
        victim_buffer_q[index] <= '0;
        source_wait_q[index] <= 1'b0;
        source_in_q[index] <= 1'b0;
        source_data_q[index] <= 1'b0;
        destination_wait_q[index] <= 1'b0;
        destination_in_q[index] <= 1'b0;
        destination_data_q[index] <= 1'b0;
      end
      start_q <= 1'b0;
      start_slot_q <= 1'b0;
      start_line_q <= '0;
      start_bank_q <= 1'b0;
      start_way_q <= 1'b0;
      answer_turn_q <= 1'b0;
      read_slot_q <= 1'b0;
      read_line_q <= LINE_MOVING;
      read_beat_q <= 1'b0;
    end else begin
      read_slot_q <= read_slot[0];
      read_line_q <= read_line;
      read_beat_q <= read_beat;

      // core 0
      credits_q <= credits_q - 3'(request_send) + 3'(credit_back);
      for (int unsigned index = 0; index < TXNS; index++) begin
        if (served[index]) begin
          txn_busy_q[index] <= 1'b0;
        end
        age_q[index] <= (txn_busy_q[index] && !served[index]) ? age_q[index] + 1'b1 : '0;
      end
      if (request_send) begin
        txn_busy_q[stimulus.request_txn] <= 1'b1;
      end

      // memory reads
      if (miss_read.valid) begin
        read_pending_q[mshr_t'(miss_read.mshr)] <= 1'b1;
        read_fill_q[mshr_t'(miss_read.mshr)] <= miss_read.fill;
      end
      if (memory_send) begin
        read_pending_q[memory_mshr] <= 1'b0;
        fill_here_q[read_fill_q[memory_mshr]] <= 1'b1;
      end

      // engine starts
      if (load_start) begin
        start_q <= 1'b1;
        start_slot_q <= stimulus.start_slot;
        start_line_q <= stimulus.start_line;
        start_bank_q <= stimulus.start_bank;
        start_way_q <= stimulus.start_way;
        slot_busy_q[stimulus.start_slot] <= 1'b1;
        moving_copy_q[stimulus.start_slot] <= 1'b0;
        victim_copy_q[stimulus.start_slot] <= 1'b0;
      end
      if (start_ready) begin
        start_q <= 1'b0;
      end
      if (answer_valid && !answer_taken && 32'(answer_slot) < SLOTS) begin
        slot_busy_q[answer_slot[0]] <= 1'b0;
      end
      if (done_valid && 32'(done_slot) < SLOTS) begin
        slot_busy_q[done_slot[0]] <= 1'b0;
      end

      // lock answers reach the engine
      for (int unsigned index = 0; index < SLOTS; index++) begin
        if (source_wait_q[index] && (stimulus.source_arrive[index] || fair)) begin
          source_wait_q[index] <= 1'b0;
          source_in_q[index]   <= 1'b1;
        end
        if (destination_wait_q[index] && (stimulus.destination_arrive[index] || fair)) begin
          destination_wait_q[index] <= 1'b0;
          destination_in_q[index]   <= 1'b1;
        end
      end
      if (locked_valid) begin
        source_in_q[report_slot] <= 1'b0;
        destination_in_q[report_slot] <= 1'b0;
      end

      // bank events
      if (event_install) begin
        way_valid_q[0][install_fill_way] <= 1'b1;
        way_line_q[0][install_fill_way] <= way_fill_line_q[0][install_fill_way];
        way_locked_q[0][install_fill_way] <= 1'b0;
        fill_here_q[way_fill_q[0][install_fill_way]] <= 1'b0;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (event_unpark[bank]) begin
          parked_q[bank] <= 1'b0;
          way_locked_q[bank][choice_way[bank]] <= 1'b1;
          way_migration_q[bank][choice_way[bank]] <= 1'b0;
          way_evicting_q[bank][choice_way[bank]] <= way_valid_q[bank][choice_way[bank]];
          way_fill_line_q[bank][choice_way[bank]] <= parked_line_q[bank];
          way_mshr_q[bank][choice_way[bank]] <= parked_mshr_q[bank];
          way_fill_q[bank][choice_way[bank]] <= parked_fill_q[bank];
        end
      end
      if (event_evict) begin
        way_evicting_q[0][evict_way] <= 1'b0;
        way_valid_q[0][evict_way] <= 1'b0;
      end

      // the banks act on a command when they take it
      if (accept) begin
        case (hdr.op)
          OP_ALLOCATE: begin
            if (choice_found[cmd_bank] && !parked_q[cmd_bank]) begin
              way_locked_q[cmd_bank][choice_way[cmd_bank]] <= 1'b1;
              way_migration_q[cmd_bank][choice_way[cmd_bank]] <= 1'b0;
              way_evicting_q[cmd_bank][choice_way[cmd_bank]] <=
                  way_valid_q[cmd_bank][choice_way[cmd_bank]];
              way_fill_line_q[cmd_bank][choice_way[cmd_bank]] <= cmd_line;
              way_mshr_q[cmd_bank][choice_way[cmd_bank]] <= cmd_mshr;
              way_fill_q[cmd_bank][choice_way[cmd_bank]] <= hdr.fill;
            end else begin
              parked_q[cmd_bank] <= 1'b1;
              parked_line_q[cmd_bank] <= cmd_line;
              parked_mshr_q[cmd_bank] <= cmd_mshr;
              parked_fill_q[cmd_bank] <= hdr.fill;
            end
          end
          OP_LOCK: begin
            source_wait_q[cmd_slot] <= 1'b1;
            source_data_q[cmd_slot] <= lock_granted;
            if (lock_granted) begin
              way_locked_q[cmd_bank][cmd_way] <= 1'b1;
              way_migration_q[cmd_bank][cmd_way] <= 1'b1;
              way_owner_q[cmd_bank][cmd_way] <= cmd_slot;
              moving_copy_q[cmd_slot] <= 1'b1;
              moving_buffer_q[cmd_slot] <= cmd_line;
            end
          end
          OP_LOCK_VICTIM: begin
            destination_wait_q[cmd_slot] <= 1'b1;
            destination_data_q[cmd_slot] <= victim_pick_found;
            if (victim_pick_found) begin
              way_locked_q[cmd_bank][victim_pick] <= 1'b1;
              way_migration_q[cmd_bank][victim_pick] <= 1'b1;
              way_owner_q[cmd_bank][victim_pick] <= cmd_slot;
              victim_copy_q[cmd_slot] <= way_valid_q[cmd_bank][victim_pick];
              victim_buffer_q[cmd_slot] <= way_line_q[cmd_bank][victim_pick];
            end
          end
          OP_INSTALL: begin
            if (hdr.beat) begin
              way_valid_q[cmd_bank][cmd_way] <= 1'b1;
              way_line_q[cmd_bank][cmd_way] <= cmd_line;
              way_locked_q[cmd_bank][cmd_way] <= 1'b0;
              if (moving_copy_q[cmd_slot] && moving_buffer_q[cmd_slot] == cmd_line) begin
                moving_copy_q[cmd_slot] <= 1'b0;
              end else if (victim_copy_q[cmd_slot] && victim_buffer_q[cmd_slot] == cmd_line) begin
                victim_copy_q[cmd_slot] <= 1'b0;
              end
            end
          end
          OP_RELEASE: begin
            way_valid_q[cmd_bank][cmd_way]  <= 1'b0;
            way_locked_q[cmd_bank][cmd_way] <= 1'b0;
          end
          OP_UNLOCK: begin
            way_locked_q[cmd_bank][cmd_way] <= 1'b0;
            if (way_valid_q[cmd_bank][cmd_way]) begin
              if (moving_copy_q[cmd_slot] &&
                  moving_buffer_q[cmd_slot] == way_line_q[cmd_bank][cmd_way]) begin
                moving_copy_q[cmd_slot] <= 1'b0;
              end else if (victim_copy_q[cmd_slot] &&
                           victim_buffer_q[cmd_slot] == way_line_q[cmd_bank][cmd_way]) begin
                victim_copy_q[cmd_slot] <= 1'b0;
              end
            end
          end
          OP_REQ_FWD: begin
            if (!forward_served) begin
              // the adapter sends the request again after OP_RSP_RETRY
              txn_busy_q[txn_t'(hdr.txn)] <= 1'b0;
            end
          end
          default: begin
          end
        endcase
      end

      // Victim reports still on their way to the locator. The locator registers a response and
      // writes its table in the next cycle, so the entry shows it two cycles after it was sent.
      landing_q[0] <= answer_pop && answer_head.kind == ANSWER_VICTIM;
      landing_bank_q[0] <= answer_pick;
      landing_way_q[0] <= answer_head.way;
      landing_q[1] <= landing_q[0];
      landing_bank_q[1] <= landing_bank_q[0];
      landing_way_q[1] <= landing_way_q[0];
      if (landing_q[1]) begin
        way_reported_q[landing_bank_q[1]][landing_way_q[1]] <= 1'b1;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned push = 0; push < 2; push++) begin
          if (32'(answer_push[bank]) > push && answer_new[bank][push].kind == ANSWER_VICTIM) begin
            way_reported_q[bank][answer_new[bank][push].way] <= 1'b0;
          end
        end
      end

      // answer queues
      if (fair) begin
        answer_turn_q <= !answer_turn_q;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (answer_pop && answer_pick == 1'(bank)) begin
          for (int unsigned index = 0; index + 1 < ANSWER_DEPTH; index++) begin
            answer_q[bank][index] <= answer_q[bank][index+1];
          end
        end
        for (int unsigned push = 0; push < 2; push++) begin
          if (32'(answer_push[bank]) > push) begin
            answer_q[bank][3'(32'(answer_count_q[bank]) + push -
                32'(answer_pop && answer_pick == 1'(bank)))] <= answer_new[bank][push];
          end
        end
        answer_count_q[bank] <= answer_count_q[bank] + answer_push[bank] -
            4'(answer_pop && answer_pick == 1'(bank));
      end
    end
  end

  // copies of each line in the banks and the engine, and entries in the locator's table
  count_t copies [LINES];
  count_t entries[LINES];
  count_t settled[LINES];
  logic evicting[LINES];
  logic [TAG_W+1:0] table_entry[BANKS][MODEL_WAYS];
  logic table_valid[BANKS][MODEL_WAYS];
  line_t table_line[BANKS][MODEL_WAYS];

  for (genvar way = 0; way < MODEL_WAYS; way++) begin : g_table
    assign table_entry[0][way] = u_locator.u_table.g_bank[0].g_way[way].u_ram.g_flop.memory_q[0];
    assign table_entry[1][way] = u_locator.u_table.g_bank[HUB].g_way[way].u_ram.g_flop.memory_q[0];
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
        table_valid[bank][way] = table_entry[bank][way][TAG_W];
        table_line[bank][way]  = tag_line(table_entry[bank][way][TAG_W-1:0]);
      end
    end
    for (int unsigned line = 0; line < LINES; line++) begin
      copies[line]   = '0;
      entries[line]  = '0;
      settled[line]  = '0;
      evicting[line] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
          if (way_valid_q[bank][way] && !(way_locked_q[bank][way] && way_migration_q[bank][way]) &&
              way_line_q[bank][way] == line_t'(line)) begin
            copies[line] = copies[line] + 1'b1;
          end
          if (way_locked_q[bank][way] && !way_migration_q[bank][way] &&
              way_fill_line_q[bank][way] == line_t'(line)) begin
            copies[line] = copies[line] + 1'b1;
          end
          if (way_locked_q[bank][way] && !way_migration_q[bank][way] &&
              way_evicting_q[bank][way] && way_line_q[bank][way] == line_t'(line)) begin
            evicting[line] = 1'b1;
          end
          if (table_valid[bank][way] && table_line[bank][way] == line_t'(line)) begin
            entries[line] = entries[line] + 1'b1;
            settled[line] = settled[line] + count_t'(way_reported_q[bank][way]);
          end
        end
      end
      for (int unsigned index = 0; index < SLOTS; index++) begin
        if (moving_copy_q[index] && moving_buffer_q[index] == line_t'(line)) begin
          copies[line] = copies[line] + 1'b1;
        end
        if (victim_copy_q[index] && victim_buffer_q[index] == line_t'(line)) begin
          copies[line] = copies[line] + 1'b1;
        end
      end
    end
  end

  // A line named by the table has exactly one copy, unless a victim report for its way has yet to
  // reach the table, and no line has two. A copy counts in an
  // unlocked valid way, in a way allocated to its fill, in a victim way until its write-back ends
  // and in a line buffer of the engine.
  for (genvar line = 0; line < LINES; line++) begin : g_line
    line_one_entry :
    `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni) entries[line] <= 1);
    line_not_lost :
    `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        settled[line] == 0 || copies[line] == 1);
    line_not_duplicated :
    `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        copies[line] <= 1);
  end

  // a line is filled through one miss register at most
  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_miss
    for (genvar other = entry + 1; other < NUM_MSHRS; other++) begin : g_other
      line_one_miss :
      `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          !(u_locator.mshr_valid[entry] && u_locator.mshr_valid[other] &&
            u_locator.mshr_line[entry] == u_locator.mshr_line[other]));
    end
  end

  // an unlocked way and its table entry agree once its victim report has arrived
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < MODEL_WAYS; way++) begin : g_way
      table_matches_bank :
      `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          way_locked_q[bank][way] || !way_reported_q[bank][way] || (table_valid[bank][way] == way_valid_q[bank][way] &&
          (!way_valid_q[bank][way] || table_line[bank][way] == way_line_q[bank][way])));
    end
    answer_room :
    `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        32'(answer_count_q[bank]) + 32'(answer_push[bank]) <= ANSWER_DEPTH);
  end

  // commands name a modelled line, bank and way, and end only ways their slot locked
  command_known :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !accept || (cmd_known &&
      hdr.op inside {OP_REQ_FWD, OP_ALLOCATE, OP_LOCK, OP_LOCK_VICTIM, OP_INSTALL, OP_RELEASE,
                     OP_UNLOCK}));
  command_owned_way :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && (hdr.op == OP_INSTALL || hdr.op == OP_RELEASE || hdr.op == OP_UNLOCK)) ||
      cmd_owned);
  install_data :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && hdr.op == OP_INSTALL) ||
      tx_flit[CLASS_REQ].data == cm_data_t'({cmd_line, hdr.beat}));
  allocate_for_yard :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && hdr.op == OP_ALLOCATE) || (!cmd_bank && 32'(hdr.mshr) < NUM_MSHRS));
  read_for_yard :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !miss_read.valid || (miss_read.bank == '0 && addr_line(miss_read.addr) != NO_LINE &&
      32'(miss_read.mshr) < NUM_MSHRS && !read_pending_q[mshr_t'(miss_read.mshr)] &&
      !fill_here_q[miss_read.fill]));
  responses_known :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !response_take || (response.dst == ep_core('0) &&
      ((response.op == OP_CREDIT && response.credit == CREDIT_LOC_REQ) ||
       (response.op == OP_RSP_ACK && txn_busy_q[txn_t'(response.txn)] &&
        32'(response.txn) < TXNS))));
  served_known :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && (hdr.op == OP_REQ_FWD || hdr.op == OP_ALLOCATE)) ||
      (hdr.core == '0 && 32'(hdr.txn) < TXNS && txn_busy_q[txn_t'(hdr.txn)]));
  // The proof scripts tie the table entries outside the model to zero, which holds only while no
  // write reaches them.
  table_write_modelled :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !u_locator.table_write ||
      (u_locator.table_write_set == '0 && (u_locator.table_write_bank == '0 ||
       u_locator.table_write_bank == cm_bank_t'(HUB)) &&
       32'(u_locator.table_write_way) < MODEL_WAYS && (!u_locator.mig_commit ||
       ((u_locator.mig_commit_victim_bank == '0 || u_locator.mig_commit_victim_bank ==
         cm_bank_t'(HUB)) && 32'(u_locator.mig_commit_victim_way) < MODEL_WAYS))));
  no_parity_fatal :
  `CM_LOCATOR_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !parity_fatal_valid);

`ifndef CM_FORMAL_SAFETY
  // every request taken is answered within BOUND cycles
  for (genvar index = 0; index < TXNS; index++) begin : g_txn
    request_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(age_q[index]) < BOUND);
  end
`endif

  // reach
  swap_committed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid && done_committed);

  `CM_FORMAL_START_IN_RESET

  logic unused_harness;
  assign unused_harness = ^{stimulus_i, cancel, parity_fatal_addr, init_done, tx_flit[CLASS_SNP],
                            parked_fill_q[1]};

`ifndef FORMAL
  // event counts, so that a random run shows what it reached
  int unsigned fills;
  int unsigned swaps;
  int unsigned moves;
  int unsigned retries;
  int unsigned parks;
  int unsigned oldest;

  initial begin
    fills = 0;
    swaps = 0;
    moves = 0;
    retries = 0;
    parks = 0;
    oldest = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      fills <= fills + 32'(event_install);
      swaps <= swaps + 32'(u_locator.mig_commit && u_locator.mig_commit_victim_valid);
      moves <= moves + 32'(u_locator.mig_commit && !u_locator.mig_commit_victim_valid);
      retries <= retries + 32'(accept && hdr.op == OP_REQ_FWD && !forward_served);
      parks <= parks + 32'(accept && hdr.op == OP_ALLOCATE &&
                           !(choice_found[cmd_bank] && !parked_q[cmd_bank]));
      for (int unsigned index = 0; index < TXNS; index++) begin
        if (32'(age_q[index]) > oldest) begin
          oldest <= 32'(age_q[index]);
        end
      end
    end
  end

  final begin
    $display("%0d fills, %0d swaps, %0d moves, %0d retries, %0d parked, oldest request %0d cycles",
             fills, swaps, moves, retries, parks, oldest);
  end
`endif

endmodule
