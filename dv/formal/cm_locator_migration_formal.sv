`include "cm_formal.svh"

// The bound proof takes the safety properties as proved, and the safety proof leaves out the bound.
`ifdef CM_FORMAL_BOUND
`define CM_MIGRATION_CHECK assume
`else
`define CM_MIGRATION_CHECK assert
`endif

module cm_locator_migration_formal
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 4,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    parameter  int unsigned NUM_MSHRS    = 2,
    parameter  int unsigned FAIR         = 4,
    parameter  int unsigned BOUND        = 48,
    localparam int unsigned TARGETS      = loc_targets(NUM_CORES),
    localparam int unsigned SET_W        = set_w(BANK_KB),
    localparam int unsigned TAG_W        = tag_w(NUM_BANKSETS, BANK_KB),
    localparam int unsigned STIMULUS_W   = 28 + TARGETS
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  // Three lines share one set of two banks with two ways each. The engine uses two of the four
  // slots, so two migrations can meet in the same set.
  localparam int unsigned LINES = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned MODEL_WAYS = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ANSWER_DEPTH = 4;
  localparam int unsigned AGE_W = $clog2(BOUND + 2);
  localparam int unsigned FAIR_W = $clog2(FAIR + 1);
  localparam int unsigned COUNT_W = 3;

  typedef logic [1:0] line_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam line_t NO_LINE = 2'd3;

  typedef enum logic {
    ANSWER_VICTIM = 1'b0,
    ANSWER_DONE   = 1'b1
  } answer_e;

  typedef struct packed {
    answer_e kind;
    line_t   line;
    logic    way;
    logic    valid_line;
    logic    slot;
  } answer_t;

  typedef struct packed {
    logic start;
    line_t start_line;
    logic start_bank;
    logic start_way;
    logic start_slot;
    logic take;
    logic decide;
    logic ready;
    logic table_busy;
    logic answer;
    logic answer_bank;
    logic [SLOTS-1:0] source_arrive;
    logic [SLOTS-1:0] destination_arrive;
    logic report;
    logic [1:0] parity_nack;
    logic victim_way;
    logic [1:0] victim_nack;
    logic [1:0] cancel;
    logic cancel_slot;
    logic [2:0] fair;
    logic [TARGETS-1:0] available;
  } stimulus_t;

  stimulus_t stimulus;

  assign stimulus = stimulus_t'(stimulus_i[$bits(stimulus_t)-1:0]);

  // line and bank names
  function automatic cm_laddr_t line_addr(input line_t line);
    return (cm_laddr_t'(line) + 1'b1) << (bankset_field_w(NUM_BANKSETS) + SET_W);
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
    return bank ? cm_bank_t'(NUM_CORES) : '0;
  endfunction

  logic fair;
  logic [FAIR_W-1:0] patience_q;

  // engine and lookup ports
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
  logic op_valid;
  cm_loc_op_t op;
  logic op_take;
  logic decide_valid;
  cm_mig_slot_t decide_slot;
  logic decide_taken;
  cm_laddr_t decide_line;
  cm_bank_t decide_bank;
  cm_way_t decide_way;
  logic decide_held;
  cm_mig_mask_t migrating;
  cm_mig_mask_t moving_active;
  cm_laddr_t moving_line[MIGRATION_SLOTS];
  cm_mig_mask_t victim_active;
  cm_laddr_t victim_line[MIGRATION_SLOTS];
  cm_mig_mask_t end_event;
  logic access_cancel;
  cm_mig_slot_t access_cancel_slot;
  logic [NUM_MSHRS-1:0] mshr_blocked;
  cm_laddr_t mshr_line[NUM_MSHRS];
  cm_laddr_t mshr_victim[NUM_MSHRS];
  cm_bank_t mshr_bank[NUM_MSHRS];
  cm_laddr_t parity_line[PARITY_SLOTS];

  // bank answers, command port and table
  logic victim;
  logic cmd_done;
  cm_bank_t answer_bank;
  cm_laddr_t answer_addr;
  cm_way_t answer_way;
  logic answer_valid_line;
  cm_mshr_t answer_mshr;
  logic victim_own;
  logic cmd_done_own;
  logic table_busy;
  logic commit;
  logic [SET_W-1:0] commit_set;
  cm_bank_t commit_moving_bank;
  cm_way_t commit_moving_way;
  logic [TAG_W-1:0] commit_moving_tag;
  cm_bank_t commit_victim_bank;
  cm_way_t commit_victim_way;
  logic commit_victim_valid;
  logic [TAG_W-1:0] commit_victim_tag;
  logic [TARGETS-1:0] cmd_available;
  logic cmd_valid;
  cm_flit_t cmd_flit;
  cm_loc_target_t cmd_target;
  logic cmd_credit;
  logic cmd_ready;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_mshr
    assign mshr_line[entry]   = '0;
    assign mshr_victim[entry] = '0;
    assign mshr_bank[entry]   = '0;
  end

  for (genvar entry = 0; entry < PARITY_SLOTS; entry++) begin : g_parity
    assign parity_line[entry] = '0;
  end

  cm_locator_migration #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_migration (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bankset_i            ('0),
      .start_valid_i        (start_valid),
      .start_i              (start),
      .start_ready_o        (start_ready),
      .answer_valid_o       (answer_valid),
      .answer_slot_o        (answer_slot),
      .answer_taken_o       (answer_taken),
      .locked_valid_i       (locked_valid),
      .locked_slot_i        (locked_slot),
      .locked_source_i      (locked_source),
      .locked_victim_i      (locked_victim),
      .cancel_o             (cancel),
      .done_valid_o         (done_valid),
      .done_slot_o          (done_slot),
      .done_committed_o     (done_committed),
      .read_slot_o          (read_slot),
      .read_line_o          (read_line),
      .read_beat_o          (read_beat),
      .read_i               (read_word),
      .op_valid_o           (op_valid),
      .op_o                 (op),
      .op_take_i            (op_take),
      .decide_valid_i       (decide_valid),
      .decide_slot_i        (decide_slot),
      .decide_taken_i       (decide_taken),
      .decide_line_i        (decide_line),
      .decide_bank_i        (decide_bank),
      .decide_way_i         (decide_way),
      .decide_held_o        (decide_held),
      .migrating_o          (migrating),
      .moving_active_o      (moving_active),
      .moving_line_o        (moving_line),
      .victim_active_o      (victim_active),
      .victim_line_o        (victim_line),
      .end_event_o          (end_event),
      .access_cancel_i      (access_cancel),
      .access_cancel_slot_i (access_cancel_slot),
      .parity_busy_i        (1'b0),
      .mshr_valid_i         ('0),
      .mshr_line_i          (mshr_line),
      .mshr_victim_active_i ('0),
      .mshr_victim_i        (mshr_victim),
      .mshr_bank_i          (mshr_bank),
      .mshr_choice_pending_i('0),
      .mshr_blocked_o       (mshr_blocked),
      .parity_valid_i       ('0),
      .parity_line_i        (parity_line),
      .victim_i             (victim),
      .answer_bank_i        (answer_bank),
      .answer_addr_i        (answer_addr),
      .answer_way_i         (answer_way),
      .answer_valid_line_i  (answer_valid_line),
      .answer_mshr_i        (answer_mshr),
      .victim_own_o         (victim_own),
      .cmd_done_i           (cmd_done),
      .cmd_done_own_o       (cmd_done_own),
      .table_busy_i         (table_busy),
      .commit_o             (commit),
      .commit_set_o         (commit_set),
      .commit_moving_bank_o (commit_moving_bank),
      .commit_moving_way_o  (commit_moving_way),
      .commit_moving_tag_o  (commit_moving_tag),
      .commit_victim_bank_o (commit_victim_bank),
      .commit_victim_way_o  (commit_victim_way),
      .commit_victim_valid_o(commit_victim_valid),
      .commit_victim_tag_o  (commit_victim_tag),
      .cmd_available_i      (cmd_available),
      .cmd_valid_o          (cmd_valid),
      .cmd_flit_o           (cmd_flit),
      .cmd_target_o         (cmd_target),
      .cmd_credit_o         (cmd_credit),
      .cmd_ready_i          (cmd_ready)
  );

  // fairness: every neighbour serves at least once in FAIR cycles
  assign fair = &stimulus.fair || 32'(patience_q) == FAIR - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patience_q <= '0;
    end else begin
      patience_q <= fair ? '0 : patience_q + 1'b1;
    end
  end

  assign cmd_ready = stimulus.ready || fair;
  assign cmd_available = stimulus.available | {TARGETS{fair}};
  assign table_busy = stimulus.table_busy && !fair;

  // bank ways, table entries and the engine's line buffers
  logic way_valid_q[BANKS][MODEL_WAYS];
  line_t way_line_q[BANKS][MODEL_WAYS];
  logic way_locked_q[BANKS][MODEL_WAYS];
  logic way_owner_q[BANKS][MODEL_WAYS];
  logic entry_valid_q[BANKS][MODEL_WAYS];
  line_t entry_line_q[BANKS][MODEL_WAYS];

  logic slot_busy_q[SLOTS];
  logic slot_taken_q[SLOTS];
  age_t age_q[SLOTS];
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
  logic installed_q[SLOTS];
  logic cancel_asked_q[SLOTS];
  logic victim_held_q[SLOTS];

  // engine start register, the starts buffered in the locator and the one lookup in flight
  logic start_q;
  logic start_slot_q;
  line_t start_line_q;
  logic start_bank_q;
  logic start_way_q;
  logic [1:0] buffer_count_q;
  logic buffer_slot_q[2];
  line_t buffer_line_q[2];
  logic buffer_bank_q[2];
  logic buffer_way_q[2];
  logic buffer_push;
  logic buffer_tail;
  logic lookup_q;
  logic lookup_slot_q;
  line_t lookup_line_q;
  logic lookup_bank_q;
  logic lookup_way_q;
  logic load_start;

  // as in the engine, a new start is loaded in the cycle the locator takes the last one
  assign load_start = (!start_q || start_ready) && stimulus.start &&
      stimulus.start_line != NO_LINE && !slot_busy_q[stimulus.start_slot];

  function automatic cm_mig_start_t start_of(input logic slot, input line_t line, input logic bank,
                                              input logic way);
    cm_mig_start_t value;
    value = '0;
    value.slot = cm_mig_slot_t'(slot);
    value.line = line_addr(line);
    value.source = bank_number(bank);
    value.way = cm_way_t'(way);
    value.destination = bank_number(!bank);
    return value;
  endfunction

  assign start_valid = start_q;
  assign start = start_of(start_slot_q, start_line_q, start_bank_q, start_way_q);

  assign op_take = op_valid && !lookup_q && (stimulus.take || fair);
  assign buffer_push = start_valid && start_ready;
  assign buffer_tail = 1'(buffer_count_q - 2'(op_take));

  // the lookup takes a start only for a resident line that is not migrating or held
  logic lookup_migrating;
  logic lookup_resident;
  cm_laddr_t lookup_addr;

  assign lookup_addr = line_addr(lookup_line_q);

  always_comb begin
    lookup_migrating = victim && answer_valid_line && answer_addr == lookup_addr;
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      if ((moving_active[index] && moving_line[index] == lookup_addr) ||
          (victim_active[index] && victim_line[index] == lookup_addr)) begin
        lookup_migrating = 1'b1;
      end
    end
    lookup_resident = entry_valid_q[lookup_bank_q][lookup_way_q] &&
        entry_line_q[lookup_bank_q][lookup_way_q] == lookup_line_q;
  end

  assign decide_valid = lookup_q && (stimulus.decide || fair);
  assign decide_slot = cm_mig_slot_t'(lookup_slot_q);
  assign decide_taken = lookup_resident && !lookup_migrating && !decide_held;
  assign decide_line = lookup_addr;
  assign decide_bank = bank_number(lookup_bank_q);
  assign decide_way = cm_way_t'(lookup_way_q);

  assign access_cancel = &stimulus.cancel && migrating[access_cancel_slot];
  assign access_cancel_slot = cm_mig_slot_t'(stimulus.cancel_slot);

  // commands as the banks take them
  cm_hdr_t hdr;
  logic accept;
  logic cmd_bank;
  logic cmd_way;
  logic cmd_slot;
  line_t cmd_line;
  logic cmd_bank_known;
  logic cmd_owned;
  logic victim_pick;
  logic victim_found;

  assign hdr = cmd_flit.hdr;
  assign accept = cmd_valid && cmd_ready;
  assign cmd_bank = hdr.bank == cm_bank_t'(NUM_CORES);
  assign cmd_way = hdr.way[0];
  assign cmd_slot = hdr.mshr[0];
  assign cmd_line = addr_line(hdr.addr);
  assign cmd_bank_known = (hdr.bank == '0 || hdr.bank == cm_bank_t'(NUM_CORES)) &&
      32'(hdr.way) < MODEL_WAYS && 32'(hdr.mshr) < SLOTS;
  assign cmd_owned = way_locked_q[cmd_bank][cmd_way] && way_owner_q[cmd_bank][cmd_way] == cmd_slot;

  // a LockVictim takes the chosen way if it is free, else the other one
  always_comb begin
    victim_pick  = stimulus.victim_way;
    victim_found = !(&stimulus.victim_nack);
    if (way_locked_q[cmd_bank][victim_pick]) begin
      victim_pick = !victim_pick;
      if (way_locked_q[cmd_bank][victim_pick]) begin
        victim_found = 1'b0;
      end
    end
  end

  // commit port in the model's terms
  logic  commit_moving_hub;
  logic  commit_victim_hub;
  line_t commit_moving_line;
  line_t commit_victim_line;

  assign commit_moving_hub  = commit_moving_bank == cm_bank_t'(NUM_CORES);
  assign commit_victim_hub  = commit_victim_bank == cm_bank_t'(NUM_CORES);
  assign commit_moving_line = tag_line(commit_moving_tag);
  assign commit_victim_line = tag_line(commit_victim_tag);

  // the two flits of an Install leave back to back
  logic  install_open_q;
  logic  install_bank_q;
  logic  install_way_q;
  line_t install_line_q;
  logic  install_last;
  logic  install_buffered;

  assign install_last = accept && hdr.op == OP_INSTALL && hdr.beat;
  assign install_buffered = (moving_copy_q[cmd_slot] && moving_buffer_q[cmd_slot] == cmd_line) ||
      (victim_copy_q[cmd_slot] && victim_buffer_q[cmd_slot] == cmd_line);

  // answers to the locator, in order per bank
  answer_t answer_q[BANKS][ANSWER_DEPTH];
  logic [$clog2(ANSWER_DEPTH+1)-1:0] answer_count_q[BANKS];
  logic answer_turn_q;
  logic answer_pick;
  logic answer_pop;
  answer_t answer_head;
  logic answer_push[BANKS];
  answer_t answer_new;

  always_comb begin
    answer_pick = fair ? answer_turn_q : stimulus.answer_bank;
    if (fair && answer_count_q[answer_pick] == '0) begin
      answer_pick = !answer_pick;
    end
    answer_pop  = (stimulus.answer || fair) && answer_count_q[answer_pick] != '0;
    answer_head = answer_q[answer_pick][0];
  end

  assign victim = answer_pop && answer_head.kind == ANSWER_VICTIM;
  assign cmd_done = answer_pop && answer_head.kind == ANSWER_DONE;
  assign answer_bank = bank_number(answer_pick);
  assign answer_addr = line_addr(answer_head.line);
  assign answer_way = cm_way_t'(answer_head.way);
  assign answer_valid_line = answer_head.valid_line;
  assign answer_mshr = cm_mshr_t'(answer_head.slot);

  always_comb begin
    answer_new = '0;
    answer_new.slot = cmd_slot;
    answer_new.line = cmd_line;
    answer_new.way = cmd_way;
    answer_new.kind = ANSWER_DONE;
    if (hdr.op == OP_LOCK_VICTIM) begin
      answer_new.kind = ANSWER_VICTIM;
      answer_new.way = victim_pick;
      answer_new.valid_line = way_valid_q[cmd_bank][victim_pick];
      if (way_valid_q[cmd_bank][victim_pick]) begin
        answer_new.line = way_line_q[cmd_bank][victim_pick];
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      answer_push[bank] = accept && cmd_bank == 1'(bank) &&
          (install_last || hdr.op == OP_RELEASE || hdr.op == OP_UNLOCK ||
           (hdr.op == OP_LOCK_VICTIM && victim_found));
    end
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

  // harness state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
          way_valid_q[bank][way] <= !(bank == 1 && way == 1);
          way_line_q[bank][way] <= line_t'(2 * bank + way);
          way_locked_q[bank][way] <= 1'b0;
          way_owner_q[bank][way] <= 1'b0;
          entry_valid_q[bank][way] <= !(bank == 1 && way == 1);
          entry_line_q[bank][way] <= line_t'(2 * bank + way);
        end
        answer_count_q[bank] <= '0;
        for (int unsigned index = 0; index < ANSWER_DEPTH; index++) begin
          answer_q[bank][index] <= '0;
        end
      end
      for (int unsigned index = 0; index < SLOTS; index++) begin
        slot_busy_q[index] <= 1'b0;
        slot_taken_q[index] <= 1'b0;
        age_q[index] <= '0;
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
        installed_q[index] <= 1'b0;
        cancel_asked_q[index] <= 1'b0;
        victim_held_q[index] <= 1'b0;
      end
      start_q <= 1'b0;
      start_slot_q <= 1'b0;
      start_line_q <= '0;
      start_bank_q <= 1'b0;
      start_way_q <= 1'b0;
      buffer_count_q <= '0;
      for (int unsigned entry = 0; entry < 2; entry++) begin
        buffer_slot_q[entry] <= 1'b0;
        buffer_line_q[entry] <= '0;
        buffer_bank_q[entry] <= 1'b0;
        buffer_way_q[entry] <= 1'b0;
      end
      lookup_q <= 1'b0;
      lookup_slot_q <= 1'b0;
      lookup_line_q <= '0;
      lookup_bank_q <= 1'b0;
      lookup_way_q <= 1'b0;
      install_open_q <= 1'b0;
      install_bank_q <= 1'b0;
      install_way_q <= 1'b0;
      install_line_q <= '0;
      answer_turn_q <= 1'b0;
      read_slot_q <= 1'b0;
      read_line_q <= LINE_MOVING;
      read_beat_q <= 1'b0;
    end else begin
      read_slot_q <= read_slot[0];
      read_line_q <= read_line;
      read_beat_q <= read_beat;

      // engine starts, the locator's start buffer and the lookup
      if (start_ready) begin
        start_q <= 1'b0;
      end
      if (load_start) begin
        start_q <= 1'b1;
        start_slot_q <= stimulus.start_slot;
        start_line_q <= stimulus.start_line;
        start_bank_q <= stimulus.start_bank;
        start_way_q <= stimulus.start_way;
        slot_busy_q[stimulus.start_slot] <= 1'b1;
        moving_copy_q[stimulus.start_slot] <= 1'b0;
        victim_copy_q[stimulus.start_slot] <= 1'b0;
        installed_q[stimulus.start_slot] <= 1'b0;
        cancel_asked_q[stimulus.start_slot] <= 1'b0;
        victim_held_q[stimulus.start_slot] <= 1'b0;
      end

      // a demand request cancels unless it meets the commit
      if (access_cancel && !(commit && cmd_slot == access_cancel_slot[0])) begin
        cancel_asked_q[access_cancel_slot[0]] <= 1'b1;
      end
      buffer_count_q <= buffer_count_q + 2'(buffer_push) - 2'(op_take);
      if (op_take) begin
        buffer_slot_q[0] <= buffer_slot_q[1];
        buffer_line_q[0] <= buffer_line_q[1];
        buffer_bank_q[0] <= buffer_bank_q[1];
        buffer_way_q[0] <= buffer_way_q[1];
      end
      if (buffer_push) begin
        buffer_slot_q[buffer_tail] <= start_slot_q;
        buffer_line_q[buffer_tail] <= start_line_q;
        buffer_bank_q[buffer_tail] <= start_bank_q;
        buffer_way_q[buffer_tail] <= start_way_q;
      end
      if (op_take) begin
        lookup_q <= 1'b1;
        lookup_slot_q <= buffer_slot_q[0];
        lookup_line_q <= buffer_line_q[0];
        lookup_bank_q <= buffer_bank_q[0];
        lookup_way_q <= buffer_way_q[0];
        slot_taken_q[buffer_slot_q[0]] <= 1'b1;
      end
      if (decide_valid) begin
        lookup_q <= 1'b0;
      end
      if (answer_valid && !answer_taken && 32'(answer_slot) < SLOTS) begin
        slot_busy_q[answer_slot[0]]  <= 1'b0;
        slot_taken_q[answer_slot[0]] <= 1'b0;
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

      // the banks act on a command when they take it
      if (accept) begin
        install_open_q <= hdr.op == OP_INSTALL && !hdr.beat;
        install_bank_q <= cmd_bank;
        install_way_q  <= cmd_way;
        install_line_q <= cmd_line;
        case (hdr.op)
          OP_LOCK: begin
            source_wait_q[cmd_slot] <= 1'b1;
            source_data_q[cmd_slot] <= 1'b0;
            if (!(&stimulus.parity_nack) && way_valid_q[cmd_bank][cmd_way] &&
                !way_locked_q[cmd_bank][cmd_way] && way_line_q[cmd_bank][cmd_way] == cmd_line) begin
              source_data_q[cmd_slot] <= 1'b1;
              way_locked_q[cmd_bank][cmd_way] <= 1'b1;
              way_owner_q[cmd_bank][cmd_way] <= cmd_slot;
              moving_copy_q[cmd_slot] <= 1'b1;
              moving_buffer_q[cmd_slot] <= cmd_line;
            end
          end
          OP_LOCK_VICTIM: begin
            destination_wait_q[cmd_slot] <= 1'b1;
            destination_data_q[cmd_slot] <= victim_found;
            if (victim_found) begin
              victim_held_q[cmd_slot] <= 1'b1;
              way_locked_q[cmd_bank][victim_pick] <= 1'b1;
              way_owner_q[cmd_bank][victim_pick] <= cmd_slot;
              victim_copy_q[cmd_slot] <= way_valid_q[cmd_bank][victim_pick];
              victim_buffer_q[cmd_slot] <= answer_new.line;
            end
          end
          OP_INSTALL: begin
            if (hdr.beat) begin
              way_valid_q[cmd_bank][cmd_way] <= 1'b1;
              way_line_q[cmd_bank][cmd_way] <= cmd_line;
              way_locked_q[cmd_bank][cmd_way] <= 1'b0;
              installed_q[cmd_slot] <= 1'b1;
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
          default: begin
          end
        endcase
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
          if (answer_push[bank]) begin
            answer_q[bank][2'(answer_count_q[bank]-1'b1)] <= answer_new;
          end else begin
            answer_count_q[bank] <= answer_count_q[bank] - 1'b1;
          end
        end else if (answer_push[bank]) begin
          answer_q[bank][2'(answer_count_q[bank])] <= answer_new;
          answer_count_q[bank] <= answer_count_q[bank] + 1'b1;
        end
      end

      // table rewrite at the commit
      if (commit) begin
        entry_valid_q[commit_moving_hub][commit_moving_way[0]] <= 1'b1;
        entry_line_q[commit_moving_hub][commit_moving_way[0]]  <= commit_moving_line;
        entry_valid_q[commit_victim_hub][commit_victim_way[0]] <= commit_victim_valid;
        entry_line_q[commit_victim_hub][commit_victim_way[0]]  <= commit_victim_line;
      end

      // slots end
      for (int unsigned index = 0; index < SLOTS; index++) begin
        if (slot_taken_q[index]) begin
          age_q[index] <= age_q[index] + 1'b1;
        end else begin
          age_q[index] <= '0;
        end
      end
      if (done_valid && 32'(done_slot) < SLOTS) begin
        slot_busy_q[done_slot[0]]  <= 1'b0;
        slot_taken_q[done_slot[0]] <= 1'b0;
      end
    end
  end

  // copies and table entries of each line
  count_t copies [LINES];
  count_t entries[LINES];

  always_comb begin
    for (int unsigned line = 0; line < LINES; line++) begin
      copies[line]  = '0;
      entries[line] = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
          if (way_valid_q[bank][way] && !way_locked_q[bank][way] &&
              way_line_q[bank][way] == line_t'(line)) begin
            copies[line] = copies[line] + 1'b1;
          end
          if (entry_valid_q[bank][way] && entry_line_q[bank][way] == line_t'(line)) begin
            entries[line] = entries[line] + 1'b1;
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

  for (genvar line = 0; line < LINES; line++) begin : g_line
    line_one_copy :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) copies[line] == 1);
    line_one_entry :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) entries[line] == 1);
  end

  // an unlocked way and its table entry agree
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < MODEL_WAYS; way++) begin : g_way
      table_matches_bank :
      `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          way_locked_q[bank][way] || (entry_valid_q[bank][way] == way_valid_q[bank][way] &&
          (!way_valid_q[bank][way] || entry_line_q[bank][way] == way_line_q[bank][way])));
    end
    answer_room :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        32'(answer_count_q[bank]) < ANSWER_DEPTH || !answer_push[bank]);
  end

  // commands name a known bank, way and slot, and end only ways their slot locked
  command_known :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !accept || cmd_bank_known);
  command_owned_way :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && (hdr.op == OP_INSTALL || hdr.op == OP_RELEASE || hdr.op == OP_UNLOCK)) ||
      cmd_owned);
  install_pairs :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !accept || ((hdr.op == OP_INSTALL && hdr.beat) == install_open_q &&
      (!install_open_q || (cmd_bank == install_bank_q && cmd_way == install_way_q &&
      cmd_line == install_line_q))));
  install_data :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && hdr.op == OP_INSTALL) || (cmd_line != NO_LINE && install_buffered &&
      cmd_flit.data == cm_data_t'({cmd_line, hdr.beat})));
  commit_in_set :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !commit || (commit_set == '0 && (commit_moving_hub || commit_moving_bank == '0) &&
      (commit_victim_hub || commit_victim_bank == '0) && 32'(commit_moving_way) < MODEL_WAYS &&
      32'(commit_victim_way) < MODEL_WAYS && commit_moving_line != NO_LINE &&
      (!commit_victim_valid || commit_victim_line != NO_LINE)));

  cancel_honoured :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !commit || !cancel_asked_q[cmd_slot]);

  // every bank answer belongs to a slot
  victim_claimed :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !victim || victim_own);
  done_claimed :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !cmd_done || cmd_done_own);

  // a slot that ends holds no lock and no copy
  logic done_owns;

  always_comb begin
    done_owns = moving_copy_q[done_slot[0]] || victim_copy_q[done_slot[0]] ||
        source_wait_q[done_slot[0]] || source_in_q[done_slot[0]] ||
        destination_wait_q[done_slot[0]] || destination_in_q[done_slot[0]];
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
        if (way_locked_q[bank][way] && way_owner_q[bank][way] == done_slot[0]) begin
          done_owns = 1'b1;
        end
      end
    end
  end

  done_known :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid || (32'(done_slot) < SLOTS && slot_taken_q[done_slot[0]]));
  done_clean :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) !done_valid || !done_owns);
  done_commit_flag :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid || done_committed == installed_q[done_slot[0]]);

  // the engine hears only of its own slots
  answer_known :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !answer_valid || (32'(answer_slot) < SLOTS && slot_taken_q[answer_slot[0]]));
  cancel_known :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      (cancel & ~cm_mig_mask_t'({slot_taken_q[1], slot_taken_q[0]})) == '0);

  logic unused_harness;
  assign unused_harness = ^{stimulus_i, end_event, mshr_blocked, cmd_target, cmd_credit};

`ifndef CM_FORMAL_SAFETY
  // every start taken by the lookup ends within BOUND cycles
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    slot_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(age_q[index]) <= BOUND);
  end
`endif

  // reach
  commit_ended :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid && done_committed &&
      victim_held_q[done_slot[0]]);
  cancel_ended :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid && !done_committed &&
      cancel_asked_q[done_slot[0]]);

`ifndef FORMAL
  // event counts, so that a random run shows it reached swaps, moves and cancellations
  int unsigned swaps;
  int unsigned moves;
  int unsigned cancels;
  int unsigned unlocks;
  int unsigned refusals;
  int unsigned oldest;

  initial begin
    swaps = 0;
    moves = 0;
    cancels = 0;
    unlocks = 0;
    refusals = 0;
    oldest = 0;
  end

  always @(posedge clk_i) begin
    swaps <= swaps + 32'(commit && commit_victim_valid);
    moves <= moves + 32'(commit && !commit_victim_valid);
    cancels <= cancels + 32'($countones(cancel));
    unlocks <= unlocks + 32'(accept && hdr.op == OP_UNLOCK);
    refusals <= refusals + 32'(decide_valid && !decide_taken);
    for (int unsigned index = 0; index < SLOTS; index++) begin
      if (rst_ni && 32'(age_q[index]) > oldest) begin
        oldest <= 32'(age_q[index]);
      end
    end
  end

  final begin
    $display(
        "%0d swaps, %0d moves, %0d cancelled, %0d unlocks, %0d refused, oldest slot %0d cycles",
        swaps, moves, cancels, unlocks, refusals, oldest);
  end
`endif

  // slot registers against the model
  typedef logic [2:0] phase_t;

  localparam phase_t PHASE_IDLE = 3'd0;
  localparam phase_t PHASE_TAKEN = 3'd1;
  localparam phase_t PHASE_LOCKING = 3'd2;
  localparam phase_t PHASE_ENDING = 3'd3;

  cm_bank_t slot_source[MIGRATION_SLOTS];
  cm_bank_t slot_destination[MIGRATION_SLOTS];
  cm_way_t slot_source_way[MIGRATION_SLOTS];
  cm_way_t slot_destination_way[MIGRATION_SLOTS];
  cm_laddr_t slot_victim[MIGRATION_SLOTS];
  phase_t slot_phase[MIGRATION_SLOTS];

  always_comb begin
    for (int unsigned index = 0; index < MIGRATION_SLOTS; index++) begin
      slot_source[index] = u_migration.source_q[index];
      slot_destination[index] = u_migration.destination_q[index];
      slot_source_way[index] = u_migration.source_way_q[index];
      slot_destination_way[index] = u_migration.destination_way_q[index];
      slot_victim[index] = u_migration.victim_q[index];
      slot_phase[index] = phase_t'(u_migration.phase_q[index]);
    end
  end

  phase_t phase[SLOTS];
  logic in_start[SLOTS];
  logic in_buffer[SLOTS];
  logic [1:0] start_places[SLOTS];
  logic in_lookup[SLOTS];
  logic in_sequence[SLOTS];
  logic done_pending[SLOTS];
  logic lock_sent[SLOTS];
  logic victim_sent[SLOTS];
  logic source_pending[SLOTS];
  logic destination_pending[SLOTS];
  logic source_held[SLOTS];
  logic destination_held[SLOTS];
  logic source_claim[SLOTS];
  logic destination_claim[SLOTS];
  logic source_hub[SLOTS];
  logic source_way[SLOTS];
  logic destination_way[SLOTS];
  line_t moving_line_of[SLOTS];
  logic [2:0] victim_entries[SLOTS];
  logic victim_entry_way[SLOTS];
  logic victim_entry_bank[SLOTS];
  answer_t victim_entry[SLOTS];
  logic [2:0] source_done_at[SLOTS];
  logic [2:0] destination_done_at[SLOTS];
  logic [2:0] victim_at[SLOTS];
  logic [2:0] source_dones[SLOTS];
  logic [2:0] destination_dones[SLOTS];
  logic [2:0] bank_entries[BANKS][SLOTS];
  logic owns_way[SLOTS];
  logic queue_fits;
  logic dones_fit;

  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      phase[index] = phase_t'(u_migration.phase_q[index]);
      in_start[index] = start_q && start_slot_q == 1'(index);
      in_buffer[index] = (buffer_count_q != '0 && buffer_slot_q[0] == 1'(index)) ||
          (buffer_count_q == 2'd2 && buffer_slot_q[1] == 1'(index));
      start_places[index] = 2'(in_start[index]) +
          2'(buffer_count_q != '0 && buffer_slot_q[0] == 1'(index)) +
          2'(buffer_count_q == 2'd2 && buffer_slot_q[1] == 1'(index));
      in_lookup[index] = lookup_q && lookup_slot_q == 1'(index);
      in_sequence[index] = u_migration.sequence_q &&
          u_migration.sequence_slot_q == cm_mig_slot_t'(index);
      done_pending[index] = u_migration.done_valid_q &&
          u_migration.done_slot_q == cm_mig_slot_t'(index);
      lock_sent[index] = !(in_sequence[index] && u_migration.sequence_step_q == 2'd0);
      victim_sent[index] = !in_sequence[index];
      source_pending[index] = phase[index] == PHASE_ENDING && in_sequence[index] &&
          (u_migration.committed_q[index] || u_migration.source_locked_q[index]);
      destination_pending[index] = phase[index] == PHASE_ENDING && in_sequence[index] &&
          (u_migration.committed_q[index] ? u_migration.sequence_step_q < 2'd2 :
           u_migration.destination_locked_q[index] && u_migration.sequence_step_q == 2'd0);
      source_held[index] = (phase[index] == PHASE_LOCKING && lock_sent[index] &&
                            source_data_q[index]) || source_pending[index];
      destination_held[index] = (phase[index] == PHASE_LOCKING && victim_sent[index] &&
                                 destination_data_q[index]) || destination_pending[index];
      source_claim[index] = source_held[index] ||
          (phase[index] == PHASE_ENDING && u_migration.source_wait_q[index]);
      destination_claim[index] = destination_held[index] ||
          (phase[index] == PHASE_ENDING && u_migration.destination_wait_q[index]);
      source_hub[index] = u_migration.source_q[index] == bank_number(1'b1);
      source_way[index] = u_migration.source_way_q[index][0];
      moving_line_of[index] = addr_line(u_migration.moving_q[index]);
      victim_entries[index] = '0;
      victim_entry_way[index] = 1'b0;
      victim_entry_bank[index] = 1'b0;
      victim_entry[index] = '0;
      source_dones[index] = '0;
      destination_dones[index] = '0;
      source_done_at[index] = '0;
      destination_done_at[index] = '0;
      victim_at[index] = '0;
      owns_way[index] = 1'b0;
    end

    // answers still queued in the banks
    queue_fits = 1'b1;
    dones_fit = 1'b1;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned index = 0; index < SLOTS; index++) begin
        bank_entries[bank][index] = '0;
      end
      if (32'(answer_count_q[bank]) > 2) begin
        queue_fits = 1'b0;
      end
      for (int unsigned entry = 0; entry < ANSWER_DEPTH; entry++) begin
        if (entry < 32'(answer_count_q[bank])) begin
          bank_entries[bank][answer_q[bank][entry].slot] =
              bank_entries[bank][answer_q[bank][entry].slot] + 1'b1;
          if (answer_q[bank][entry].kind == ANSWER_VICTIM) begin
            victim_entries[answer_q[bank][entry].slot] =
                victim_entries[answer_q[bank][entry].slot] + 1'b1;
            victim_entry_way[answer_q[bank][entry].slot] = answer_q[bank][entry].way;
            victim_entry_bank[answer_q[bank][entry].slot] = 1'(bank);
            victim_entry[answer_q[bank][entry].slot] = answer_q[bank][entry];
            victim_at[answer_q[bank][entry].slot] = 3'(entry);
          end else if (1'(bank) == source_hub[answer_q[bank][entry].slot]) begin
            source_dones[answer_q[bank][entry].slot] =
                source_dones[answer_q[bank][entry].slot] + 1'b1;
            source_done_at[answer_q[bank][entry].slot] = 3'(entry);
            if (answer_q[bank][entry].way != source_way[answer_q[bank][entry].slot]) begin
              dones_fit = 1'b0;
            end
          end else begin
            destination_dones[answer_q[bank][entry].slot] =
                destination_dones[answer_q[bank][entry].slot] + 1'b1;
            destination_done_at[answer_q[bank][entry].slot] = 3'(entry);
            if (answer_q[bank][entry].way !=
                u_migration.destination_way_q[answer_q[bank][entry].slot][0]) begin
              dones_fit = 1'b0;
            end
          end
        end
      end
    end

    for (int unsigned index = 0; index < SLOTS; index++) begin
      destination_way[index] = u_migration.reported_q[index] ?
          u_migration.destination_way_q[index][0] : victim_entry_way[index];
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned way = 0; way < MODEL_WAYS; way++) begin
        if (way_locked_q[bank][way]) begin
          owns_way[way_owner_q[bank][way]] = 1'b1;
        end
      end
    end
  end

  // a slot that is not in use holds nothing
  logic clean[SLOTS];

  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      clean[index] = !u_migration.choice_q[index] && !u_migration.source_wait_q[index] &&
          !u_migration.destination_wait_q[index] && !u_migration.moving_active_q[index] &&
          !u_migration.victim_active_q[index] && !in_sequence[index] &&
          !moving_copy_q[index] && !victim_copy_q[index] && !source_wait_q[index] &&
          !source_in_q[index] && !destination_wait_q[index] && !destination_in_q[index] &&
          bank_entries[0][index] == '0 && bank_entries[1][index] == '0 && !owns_way[index];
    end
  end

  for (genvar index = 0; index < SLOTS; index++) begin : g_slot_state
    slot_phase_known :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) phase[index] <= PHASE_ENDING);
    slot_free_clean :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        slot_busy_q[index] || (phase[index] == PHASE_IDLE && clean[index] && !in_start[index] &&
        !in_buffer[index] && !in_lookup[index] && !done_pending[index] && !slot_taken_q[index]));
    slot_start_clean :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !(slot_busy_q[index] && !slot_taken_q[index]) ||
        ((in_start[index] || in_buffer[index]) && start_places[index] == 2'd1 &&
         phase[index] == PHASE_IDLE && clean[index] && !done_pending[index] &&
         !cancel_asked_q[index] && !installed_q[index] && !victim_held_q[index] &&
         !in_lookup[index]));
    slot_start_busy :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !(in_start[index] || in_buffer[index]) ||
        (slot_busy_q[index] && !slot_taken_q[index] &&
         (!in_start[index] || start_line_q != NO_LINE)));
    slot_lookup_clean :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !in_lookup[index] || (slot_taken_q[index] && phase[index] == PHASE_IDLE &&
        clean[index] && !done_pending[index] && lookup_line_q != NO_LINE &&
        !cancel_asked_q[index] && !installed_q[index] && !victim_held_q[index] &&
        slot_destination[index] == bank_number(!lookup_bank_q)));
    slot_taken_idle :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !(slot_taken_q[index] && phase[index] == PHASE_IDLE) ||
        in_lookup[index] || done_pending[index]);
    slot_done_pending :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !done_pending[index] || (slot_taken_q[index] && phase[index] == PHASE_IDLE &&
        clean[index] && installed_q[index] == u_migration.done_committed_q));
    slot_active :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] == PHASE_IDLE || (slot_taken_q[index] && !in_lookup[index] &&
        !done_pending[index] && moving_line_of[index] != NO_LINE &&
        (slot_source[index] == '0 || source_hub[index]) &&
        slot_destination[index] == bank_number(!source_hub[index]) &&
        32'(slot_source_way[index]) < MODEL_WAYS &&
        (!cancel_asked_q[index] || phase[index] == PHASE_ENDING ||
         u_migration.cancelled_q[index])));
    slot_taken_state :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_TAKEN || (u_migration.moving_active_q[index] &&
        !u_migration.victim_active_q[index] && !u_migration.choice_q[index] &&
        !u_migration.locked_q[index] && !u_migration.reported_q[index] &&
        !u_migration.committed_q[index] && clean[index] == !u_migration.moving_active_q[index] &&
        !u_migration.source_wait_q[index] && !u_migration.destination_wait_q[index] &&
        !in_sequence[index] && !moving_copy_q[index] && !victim_copy_q[index] &&
        !source_wait_q[index] && !source_in_q[index] && !destination_wait_q[index] &&
        !destination_in_q[index] && bank_entries[0][index] == '0 &&
        bank_entries[1][index] == '0 && !owns_way[index] && !installed_q[index] &&
        !victim_held_q[index]));
    slot_locking_state :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_LOCKING || (u_migration.moving_active_q[index] &&
        !u_migration.committed_q[index] && !u_migration.source_wait_q[index] &&
        !u_migration.destination_wait_q[index] && !installed_q[index] &&
        source_dones[index] == '0 && destination_dones[index] == '0 &&
        (!in_sequence[index] || (u_migration.sequence_kind_q == 2'd0 &&
                                 u_migration.sequence_step_q <= 2'd1))));
    slot_lock_answers :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_LOCKING ||
        ((lock_sent[index] || (!source_wait_q[index] && !source_in_q[index])) &&
         (victim_sent[index] || (!destination_wait_q[index] && !destination_in_q[index] &&
          u_migration.choice_q[index] && !u_migration.reported_q[index] &&
          !u_migration.victim_active_q[index] &&
          !u_migration.locked_q[index] && victim_entries[index] == '0 &&
          !victim_held_q[index] && !victim_copy_q[index])) &&
         (!u_migration.locked_q[index] || (lock_sent[index] && victim_sent[index] &&
          !source_wait_q[index] && !source_in_q[index] && !destination_wait_q[index] &&
          !destination_in_q[index] && u_migration.source_locked_q[index] == source_data_q[index] &&
          u_migration.destination_locked_q[index] == destination_data_q[index] &&
          (u_migration.cancelled_q[index] || (u_migration.source_locked_q[index] &&
                                              u_migration.destination_locked_q[index])))) &&
         (u_migration.locked_q[index] || !lock_sent[index] ||
          (source_wait_q[index] != source_in_q[index])) &&
         (u_migration.locked_q[index] || !victim_sent[index] ||
          (destination_wait_q[index] != destination_in_q[index]))));
    slot_lock_copies :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_LOCKING ||
        (moving_copy_q[index] == (lock_sent[index] && source_data_q[index]) &&
         (!moving_copy_q[index] || moving_buffer_q[index] == moving_line_of[index]) &&
         (!victim_sent[index] || victim_held_q[index] == destination_data_q[index]) &&
         (!destination_held[index] || (way_locked_q[destination_hub(index)][destination_way[index]] &&
          way_owner_q[destination_hub(index)][destination_way[index]] == 1'(index) &&
          way_valid_q[destination_hub(index)][destination_way[index]] == victim_copy_q[index] &&
          (!victim_copy_q[index] ||
           way_line_q[destination_hub(index)][destination_way[index]] == victim_buffer_q[index]))) &&
         (destination_held[index] || !victim_copy_q[index])));
    slot_victim_report :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_LOCKING || !victim_sent[index] ||
        (u_migration.reported_q[index] ?
         (!u_migration.choice_q[index] && victim_entries[index] == '0 &&
          (destination_data_q[index] ?
           (u_migration.victim_active_q[index] == u_migration.victim_valid_q[index] &&
            u_migration.victim_valid_q[index] == victim_copy_q[index] &&
            (!victim_copy_q[index] ||
             slot_victim[index] == line_addr(victim_buffer_q[index]))) :
           !u_migration.victim_active_q[index])) :
         (u_migration.choice_q[index] && !u_migration.victim_active_q[index] &&
          (destination_data_q[index] ?
           (victim_entries[index] == 3'd1 && victim_entry_bank[index] == !source_hub[index] &&
            victim_entry[index].valid_line == victim_copy_q[index] &&
            (!victim_copy_q[index] || victim_entry[index].line == victim_buffer_q[index])) :
           (victim_entries[index] == '0 && !u_migration.locked_q[index])))));
    slot_ending_state :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_ENDING || (!u_migration.moving_active_q[index] &&
        !u_migration.victim_active_q[index] && !u_migration.choice_q[index] &&
        u_migration.locked_q[index] && u_migration.reported_q[index] &&
        victim_entries[index] == '0 && !source_wait_q[index] && !source_in_q[index] &&
        !destination_wait_q[index] && !destination_in_q[index] &&
        (!in_sequence[index] || (u_migration.sequence_kind_q ==
                                 (u_migration.committed_q[index] ? 2'd1 : 2'd2))) &&
        (!u_migration.committed_q[index] || (u_migration.source_locked_q[index] &&
         u_migration.destination_locked_q[index] &&
         (!in_sequence[index] || u_migration.sequence_step_q != 2'd3 ||
          u_migration.victim_valid_q[index]))) &&
        (u_migration.committed_q[index] || !in_sequence[index] ||
         ((u_migration.source_locked_q[index] || u_migration.destination_locked_q[index]) &&
          ((u_migration.source_locked_q[index] && u_migration.destination_locked_q[index]) ?
           u_migration.sequence_step_q <= 2'd1 : u_migration.sequence_step_q == 2'd0)))));
    slot_ending_waits :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_ENDING ||
        (u_migration.source_wait_q[index] == (source_pending[index] || source_dones[index] != '0) &&
         source_dones[index] <= 3'd1 && !(source_pending[index] && source_dones[index] != '0) &&
         (u_migration.committed_q[index] || u_migration.source_locked_q[index] ||
          !u_migration.source_wait_q[index]) &&
         u_migration.destination_wait_q[index] ==
             (destination_pending[index] || destination_dones[index] != '0) &&
         destination_dones[index] <= 3'd1 &&
         !(destination_pending[index] && destination_dones[index] != '0) &&
         (u_migration.committed_q[index] || u_migration.destination_locked_q[index] ||
          !u_migration.destination_wait_q[index])));
    slot_ending_copies :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        phase[index] != PHASE_ENDING ||
        (installed_q[index] == (u_migration.committed_q[index] && !destination_pending[index]) &&
         moving_copy_q[index] == (u_migration.committed_q[index] ? destination_pending[index] :
                                  source_pending[index]) &&
         (!moving_copy_q[index] || moving_buffer_q[index] == moving_line_of[index]) &&
         victim_copy_q[index] == (u_migration.victim_valid_q[index] &&
             (u_migration.committed_q[index] ? source_pending[index] :
              destination_pending[index])) &&
         (!(u_migration.victim_valid_q[index] && (u_migration.committed_q[index] ||
            u_migration.destination_locked_q[index])) ||
          slot_victim[index] == line_addr(victim_buffer_q[index])) &&
         (!destination_pending[index] ||
          (way_locked_q[destination_hub(index)][destination_way[index]] &&
           way_owner_q[destination_hub(index)][destination_way[index]] == 1'(index) &&
           way_valid_q[destination_hub(index)][destination_way[index]] ==
               u_migration.victim_valid_q[index] &&
           (!u_migration.victim_valid_q[index] ||
            way_line_q[destination_hub(index)][destination_way[index]] ==
                victim_buffer_q[index])))));
    slot_source_held :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !source_held[index] || (way_locked_q[source_hub[index]][source_way[index]] &&
        way_owner_q[source_hub[index]][source_way[index]] == 1'(index) &&
        way_valid_q[source_hub[index]][source_way[index]] &&
        way_line_q[source_hub[index]][source_way[index]] == moving_line_of[index]));
    slot_destination_way_known :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !((phase[index] == PHASE_ENDING && (u_migration.committed_q[index] ||
           u_migration.destination_locked_q[index])) ||
          (phase[index] == PHASE_LOCKING && u_migration.reported_q[index] &&
           destination_data_q[index])) ||
        32'(slot_destination_way[index]) < MODEL_WAYS);
    slot_buffer_line :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        (!moving_copy_q[index] || moving_buffer_q[index] != NO_LINE) &&
        (!victim_copy_q[index] || victim_buffer_q[index] != NO_LINE));
    slot_not_committed :
    `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
        !(phase[index] == PHASE_TAKEN || phase[index] == PHASE_LOCKING) ||
        !u_migration.committed_q[index]);
  end

  function automatic logic destination_hub(input int unsigned index);
    return !source_hub[index];
  endfunction

  // every locked way belongs to one claim of its owner
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_way_state
    for (genvar way = 0; way < MODEL_WAYS; way++) begin : g_way
      way_line_known :
      `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          (!way_valid_q[bank][way] || way_line_q[bank][way] != NO_LINE) &&
          (!entry_valid_q[bank][way] || entry_line_q[bank][way] != NO_LINE));
      way_owner_claim :
      `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          !way_locked_q[bank][way] ||
          ((source_held[way_owner_q[bank][way]] &&
            source_hub[way_owner_q[bank][way]] == 1'(bank) &&
            source_way[way_owner_q[bank][way]] == 1'(way)) ||
           (destination_held[way_owner_q[bank][way]] &&
            !source_hub[way_owner_q[bank][way]] == 1'(bank) &&
            destination_way[way_owner_q[bank][way]] == 1'(way))));
      way_locked_table :
      `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
          !way_locked_q[bank][way] ||
          (!u_migration.committed_q[way_owner_q[bank][way]] ?
           (entry_valid_q[bank][way] == way_valid_q[bank][way] &&
            (!way_valid_q[bank][way] || entry_line_q[bank][way] == way_line_q[bank][way])) :
           (source_hub[way_owner_q[bank][way]] == 1'(bank) ?
            (entry_valid_q[bank][way] == u_migration.victim_valid_q[way_owner_q[bank][way]] &&
             (!entry_valid_q[bank][way] ||
              entry_line_q[bank][way] == victim_buffer_q[way_owner_q[bank][way]])) :
            (entry_valid_q[bank][way] &&
             entry_line_q[bank][way] == moving_line_of[way_owner_q[bank][way]]))));
    end
  end

  // claims of the two slots never share a way
  function automatic logic same_way(input logic bank_a, input logic way_a, input logic bank_b,
                                    input logic way_b);
    return bank_a == bank_b && way_a == way_b;
  endfunction

  // Two slots claim one way only when the first slot's answer to its end command waits in the
  // bank's queue ahead of the second slot's victim report.
  logic claims_apart;

  always_comb begin
    claims_apart = 1'b1;
    for (int unsigned first = 0; first < SLOTS; first++) begin
      automatic int unsigned second = 1 - first;
      automatic logic unreported = phase[second] == PHASE_LOCKING &&
          !u_migration.reported_q[second] && destination_held[second];
      if (source_claim[first] && source_claim[second] &&
          same_way(source_hub[first], source_way[first], source_hub[second], source_way[second])) begin
        claims_apart = 1'b0;
      end
      if (source_claim[first] && destination_claim[second] &&
          same_way(source_hub[first], source_way[first], !source_hub[second],
                   destination_way[second]) &&
          !(phase[first] == PHASE_ENDING && !source_pending[first] && unreported &&
            source_done_at[first] < victim_at[second])) begin
        claims_apart = 1'b0;
      end
      if (destination_claim[first] && destination_claim[second] &&
          same_way(!source_hub[first], destination_way[first], !source_hub[second],
                   destination_way[second]) &&
          !(phase[first] == PHASE_ENDING && !destination_pending[first] && unreported &&
            destination_done_at[first] < victim_at[second]) &&
          !(phase[second] == PHASE_ENDING && !destination_pending[second] &&
            phase[first] == PHASE_LOCKING && !u_migration.reported_q[first] &&
            destination_held[first] && destination_done_at[second] < victim_at[first])) begin
        claims_apart = 1'b0;
      end
    end
  end

  slot_claims_apart :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) claims_apart);

  // a start not yet locked meets another slot's claim only while that slot holds the way
  logic start_clear[SLOTS];

  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      automatic int unsigned other = 1 - index;
      start_clear[index] = 1'b1;
      if ((phase[index] == PHASE_TAKEN && !u_migration.cancelled_q[index]) ||
          (phase[index] == PHASE_LOCKING && !lock_sent[index])) begin
        if (source_claim[other] &&
            same_way(source_hub[index], source_way[index], source_hub[other], source_way[other])) begin
          start_clear[index] = 1'b0;
        end
        if (destination_claim[other] && same_way(source_hub[index], source_way[index],
                                                 !source_hub[other], destination_way[other])) begin
          if (phase[index] == PHASE_LOCKING) begin
            start_clear[index] = destination_held[other];
          end else begin
            start_clear[index] = phase[other] == PHASE_LOCKING &&
                !u_migration.reported_q[other] && destination_held[other];
          end
        end
      end
      if (phase[index] == PHASE_TAKEN && !u_migration.cancelled_q[index] &&
          !(way_valid_q[source_hub[index]][source_way[index]] &&
            way_line_q[source_hub[index]][source_way[index]] == moving_line_of[index])) begin
        start_clear[index] = 1'b0;
      end
    end
  end

  slot_start_clear :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni) start_clear[0] && start_clear[1]);
  slot_one_choice :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_migration.choice_q[0] && u_migration.choice_q[1]));
  slot_moving_apart :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_migration.moving_active_q[0] && u_migration.moving_active_q[1]) ||
      moving_line_of[0] != moving_line_of[1]);

  // sequencer, install pairs and the read register
  logic install_step;
  line_t install_line;

  always_comb begin
    install_step = u_migration.sequence_q && u_migration.sequence_kind_q == 2'd1 &&
        (u_migration.sequence_step_q < 2'd2 ||
         u_migration.victim_valid_q[u_migration.sequence_slot_q]);
    install_line = u_migration.sequence_step_q >= 2'd2 ?
        victim_buffer_q[u_migration.sequence_slot_q[0]] :
        moving_buffer_q[u_migration.sequence_slot_q[0]];
  end

  sequence_slot :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      !u_migration.sequence_q || (u_migration.sequence_slot_q < cm_mig_slot_t'(SLOTS) &&
      u_migration.sequence_kind_q != 2'd3 &&
      phase[u_migration.sequence_slot_q[0]] == (u_migration.sequence_kind_q == 2'd0 ?
                                                PHASE_LOCKING : PHASE_ENDING)));
  sequence_install_open :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      install_open_q == (u_migration.sequence_q && u_migration.sequence_kind_q == 2'd1 &&
                         u_migration.sequence_step_q[0]) &&
      (!install_open_q || (install_line_q == install_line &&
       (u_migration.sequence_step_q == 2'd1 ?
        (install_bank_q == !source_hub[u_migration.sequence_slot_q[0]] &&
         install_way_q == destination_way[u_migration.sequence_slot_q[0]]) :
        (install_bank_q == source_hub[u_migration.sequence_slot_q[0]] &&
         install_way_q == source_way[u_migration.sequence_slot_q[0]])))));
  sequence_read :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      read_slot_q == u_migration.read_slot_q[0] && u_migration.read_slot_q < 2'(SLOTS) &&
      read_line_q == u_migration.read_line_q && read_beat_q == u_migration.read_beat_q &&
      (!u_migration.holding_q || u_migration.sequence_q) &&
      (!install_step || (u_migration.holding_q ?
       (u_migration.hold_q.data == cm_data_t'({install_line, u_migration.sequence_step_q[0]}) &&
        u_migration.hold_q.lock.addr == line_addr(install_line)) :
       (read_slot_q == u_migration.sequence_slot_q[0] &&
        read_line_q == (u_migration.sequence_step_q >= 2'd2 ? LINE_VICTIM : LINE_MOVING) &&
        read_beat_q == u_migration.sequence_step_q[0]))));
  slot_unused_idle :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      slot_phase[2] == 0 && slot_phase[3] == 0 &&
      u_migration.choice_q[3:2] == '0 && u_migration.source_wait_q[3:2] == '0 &&
      u_migration.destination_wait_q[3:2] == '0 && u_migration.moving_active_q[3:2] == '0 &&
      u_migration.victim_active_q[3:2] == '0 &&
      (!u_migration.done_valid_q || u_migration.done_slot_q < cm_mig_slot_t'(SLOTS)));
  answer_queues :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      queue_fits && dones_fit && bank_entries[0][0] <= 3'd1 && bank_entries[0][1] <= 3'd1 &&
      bank_entries[1][0] <= 3'd1 && bank_entries[1][1] <= 3'd1);

  // the locator's start buffer holds at most two starts, hands them to the lookup in order, and
  // keeps the engine's fields of each
  start_buffer_room :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_count_q != 2'd3 && (!buffer_push || buffer_count_q != 2'd2 || op_take));
  start_buffer_order :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid == (buffer_count_q != '0) && (!op_valid ||
      (op.kind == LOC_OP_MIGRATE && op.txn == cm_txn_t'(buffer_slot_q[0]) &&
       op.addr == line_addr(buffer_line_q[0]) && op.bank == bank_number(buffer_bank_q[0]) &&
       op.way == cm_way_t'(buffer_way_q[0]))));
  start_buffer_lines :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      (buffer_count_q == '0 || buffer_line_q[0] != NO_LINE) &&
      (buffer_count_q != 2'd2 || buffer_line_q[1] != NO_LINE));
  start_buffer_state :
  `CM_MIGRATION_CHECK property (@(posedge clk_i) disable iff (!rst_ni)
      u_migration.head_valid_q == (buffer_count_q != '0) &&
      u_migration.spare_valid_q == (buffer_count_q == 2'd2) &&
      (buffer_count_q == '0 || u_migration.head_q == start_of(
          buffer_slot_q[0], buffer_line_q[0], buffer_bank_q[0], buffer_way_q[0])) &&
      (buffer_count_q != 2'd2 || u_migration.spare_q == start_of(
          buffer_slot_q[1], buffer_line_q[1], buffer_bank_q[1], buffer_way_q[1])));

  `CM_FORMAL_START_IN_RESET

endmodule

`undef CM_MIGRATION_CHECK
