module tb_migration;

  import cm_pkg::*;
  import cm_reg_pkg::*;
  import cm_migration_pkg::*;

  localparam int unsigned NUM_CORES = 8;
  localparam int unsigned NUM_BANKSETS = 4;
  localparam cm_bankset_t BANKSET = 2'd1;
  localparam int unsigned HUB = NUM_CORES;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  // how the locator and the banks answer one start
  typedef enum int {
    PLAN_REFUSE,
    PLAN_SOURCE_FIRST,
    PLAN_VICTIM_FIRST,
    PLAN_INTERLEAVED,
    PLAN_NACK,
    PLAN_EMPTY_WAY,
    PLAN_CANCEL,
    PLAN_VICTIM_NACK
  } plan_e;

  typedef struct {
    cm_laddr_t line;
    cm_bank_t  source;
    cm_way_t   way;
    cm_bank_t  destination;
  } candidate_t;

  typedef struct {
    bit victim;
    int beat;
    bit nack;
  } answer_step_t;

  typedef struct {
    cm_mig_lock_t lock;
    cm_data_t     data[BEATS];
    logic         poison[BEATS];
  } line_t;

  logic                            clk;
  logic                            rst_n;
  cm_config_t                      config_in;
  logic                            rx_valid;
  cm_flit_t                        rx_flit;
  logic          [NUM_CLASSES-1:0] rx_ready;
  logic          [NUM_CLASSES-1:0] tx_valid;
  cm_flit_t                        tx_flit            [    NUM_CLASSES];
  logic                            start_valid;
  cm_mig_start_t                   start;
  logic                            start_ready;
  logic                            answer_valid;
  cm_mig_slot_t                    answer_slot;
  logic                            answer_taken;
  logic                            locked_valid;
  cm_mig_slot_t                    locked_slot;
  logic                            locked_source;
  logic                            locked_victim;
  cm_mig_mask_t                    cancel;
  logic                            done_valid;
  cm_mig_slot_t                    done_slot;
  logic                            done_committed;
  cm_mig_slot_t                    read_slot;
  cm_mig_line_e                    read_line;
  logic                            read_beat;
  cm_mig_beat_t                    read_data;
  logic                            drop;

  int unsigned                     cycle;
  int unsigned                     errors;
  int unsigned                     drops;
  int unsigned                     starts;
  int unsigned                     model_tokens;
  int unsigned                     model_period_count;
  int unsigned                     model_accepted;
  bit                              model_running;
  candidate_t                      sent               [              $];
  cm_mig_start_t                   start_log          [              $];
  plan_e                           plans              [              $];
  bit                              slot_open          [MIGRATION_SLOTS];
  bit                              slot_locked_seen   [MIGRATION_SLOTS];
  int unsigned                     max_open;
  int unsigned                     completed;

  cm_migration_engine #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .bankset_i       (BANKSET),
      .config_i        (config_in),
      .ep_tx_valid_o   (tx_valid),
      .ep_tx_flit_o    (tx_flit),
      .ep_tx_ready_i   ('1),
      .ep_rx_valid_i   (rx_valid),
      .ep_rx_flit_i    (rx_flit),
      .ep_rx_ready_o   (rx_ready),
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
      .read_o          (read_data),
      .drop_o          (drop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // the token bucket as the Registers chapter describes it
  function automatic void model_reset();
    model_tokens = (config_in.rate_period == 0) ? 0 : int'(config_in.rate_tokens);
    model_period_count = 0;
    model_accepted = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (drop) begin
        drops <= drops + 1;
      end
      if (rx_valid && rx_flit.hdr.op == OP_CANDIDATE && model_running) begin
        if (config_in.migration_enable && model_tokens > 0) begin
          model_tokens--;
          model_accepted++;
        end
      end
      if (config_in.rate_period != 0) begin
        model_period_count++;
        if (model_period_count == int'(config_in.rate_period)) begin
          model_period_count = 0;
          if (model_tokens < int'(config_in.rate_tokens)) begin
            model_tokens++;
          end
        end
      end
      if (start_valid && start_ready) begin
        starts <= starts + 1;
        start_log.push_back(start);
        if (slot_open[start.slot]) begin
          fail($sformatf("start on open slot %0d", start.slot));
        end
        slot_open[start.slot] = 1'b1;
      end
      if (tx_valid != '0) begin
        fail("engine sent a flit on the mesh");
      end
      if (rx_valid && rx_ready != '1) begin
        fail("engine not ready to receive");
      end
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $finish;
      end
    end
  end

  task automatic clocks(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input logic enable, input int unsigned tokens,
                             input int unsigned period);
    rst_n = 1'b0;
    config_in = '0;
    config_in.migration_enable = enable;
    config_in.yard_threshold = 2'd2;
    config_in.hub_threshold = 2'd2;
    config_in.rate_tokens = RATE_TOKENS_W'(tokens);
    config_in.rate_period = RATE_PERIOD_W'(period);
    rx_valid = 1'b0;
    rx_flit = '0;
    start_ready = 1'b0;
    answer_valid = 1'b0;
    answer_slot = '0;
    answer_taken = 1'b0;
    cancel = '0;
    done_valid = 1'b0;
    done_slot = '0;
    done_committed = 1'b0;
    read_slot = '0;
    read_line = LINE_MOVING;
    read_beat = 1'b0;
    sent.delete();
    start_log.delete();
    plans.delete();
    last_candidate = -1;
    for (int slot = 0; slot < MIGRATION_SLOTS; slot++) begin
      slot_open[slot] = 1'b0;
      slot_locked_seen[slot] = 1'b0;
    end
    drops = 0;
    starts = 0;
    max_open = 0;
    completed = 0;
    model_running = 1'b0;
    clocks(3);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    model_running = 1'b1;
  endtask

  // Concurrent migrations share the receive port, the answer and done pulses and the buffer
  // read port.
  semaphore rx_port = new(1);
  semaphore control_port = new(1);
  semaphore read_port = new(1);

  // one flit into the engine, at most one per cycle
  task automatic send_flit(input cm_flit_t flit);
    rx_port.get(1);
    @(negedge clk);
    rx_valid = 1'b1;
    rx_flit  = flit;
    @(posedge clk);
    #1;
    rx_valid = 1'b0;
    rx_port.put(1);
  endtask

  function automatic cm_laddr_t line_in_bankset(input int unsigned index);
    return cm_laddr_t'({index[27:0], BANKSET});
  endfunction

  task automatic send_candidate(input int unsigned index, input plan_e plan);
    cm_flit_t   flit;
    candidate_t candidate;
    candidate.line = line_in_bankset(index + 16);
    candidate.source = cm_bank_t'(index % NUM_CORES);
    candidate.way = cm_way_t'(index % WAYS);
    candidate.destination = (index % 3 == 0) ? cm_bank_t'(HUB) :
        cm_bank_t'((index + 1) % NUM_CORES);
    flit = '0;
    flit.hdr.cls = CLASS_RSP;
    flit.hdr.op = OP_CANDIDATE;
    flit.hdr.dst = ep_migration(BANKSET);
    flit.hdr.src = ep_bank(candidate.source, BANKSET, NUM_CORES);
    flit.hdr.addr = candidate.line;
    flit.hdr.way = candidate.way;
    flit.hdr.bank = candidate.destination;
    flit.hdr.last = 1'b1;
    send_flit(flit);
    sent.push_back(candidate);
    plans.push_back(plan);
  endtask

  function automatic line_t make_line(input cm_laddr_t addr, input cm_way_t way,
                                      input logic valid_line);
    line_t line;
    line.lock.addr = addr;
    line.lock.way = way;
    line.lock.valid_line = valid_line;
    line.lock.state = valid_line ? cm_mesi_e'($urandom_range(3, 0)) : MESI_I;
    line.lock.sharers = valid_line ? cm_sharers_t'($urandom) : '0;
    line.lock.dirty = valid_line && $urandom_range(1, 0) == 1;
    for (int beat = 0; beat < BEATS; beat++) begin
      line.data[beat]   = valid_line ? {8{$urandom}} : '0;
      line.poison[beat] = valid_line && $urandom_range(7, 0) == 0;
    end
    return line;
  endfunction

  function automatic cm_flit_t lock_flit(input line_t line, input cm_mig_slot_t slot,
                                         input cm_bank_t bank, input int beat);
    cm_flit_t flit;
    flit = '0;
    flit.hdr.cls = CLASS_RSP;
    flit.hdr.op = OP_LOCK_DATA;
    flit.hdr.dst = ep_migration(BANKSET);
    flit.hdr.src = ep_bank(bank, BANKSET, NUM_CORES);
    flit.hdr.addr = line.lock.addr;
    flit.hdr.way = line.lock.way;
    flit.hdr.bank = bank;
    flit.hdr.mshr = cm_mshr_t'(slot);
    flit.hdr.valid_line = line.lock.valid_line;
    flit.hdr.state = line.lock.state;
    flit.hdr.sharers = line.lock.sharers;
    flit.hdr.dirty = line.lock.dirty;
    flit.hdr.beat = beat[0];
    flit.hdr.last = beat == 1;
    flit.hdr.poison = line.poison[beat];
    flit.data = line.data[beat];
    return flit;
  endfunction

  function automatic cm_flit_t nack_flit(input cm_mig_start_t request, input bit victim);
    cm_flit_t flit;
    cm_bank_t bank;
    bank = victim ? request.destination : request.source;
    flit = '0;
    flit.hdr.cls = CLASS_RSP;
    flit.hdr.op = OP_NACK;
    flit.hdr.dst = ep_migration(BANKSET);
    flit.hdr.src = ep_bank(bank, BANKSET, NUM_CORES);
    flit.hdr.addr = request.line;
    flit.hdr.way = victim ? '0 : request.way;
    flit.hdr.bank = bank;
    flit.hdr.mshr = cm_mshr_t'(request.slot);
    flit.hdr.last = 1'b1;
    return flit;
  endfunction

  // the buffer must hand back exactly what the banks sent
  // candidates that the locator will refuse, sent gap cycles apart
  task automatic send_refused(input int unsigned first, input int unsigned count,
                              input int unsigned gap);
    for (int unsigned index = first; index < first + count; index++) begin
      send_candidate(index, PLAN_REFUSE);
      clocks(gap);
    end
  endtask

  // a limiter run whose starts are taken at once
  task automatic limit_run(input int unsigned tokens, input int unsigned period);
    apply_reset(1'b1, tokens, period);
    start_ready = 1'b1;
  endtask

  task automatic check_buffer(input cm_mig_slot_t slot, input cm_mig_line_e which,
                              input line_t expected);
    cm_mig_beat_t held;
    read_port.get(1);
    // the word of an address comes out of a register after the next clock edge
    for (int beat = 0; beat < BEATS; beat++) begin
      @(negedge clk);
      held = read_data;
      read_slot = slot;
      read_line = which;
      read_beat = beat[0];
      #1;
      if (read_data !== held) begin
        fail($sformatf(
             "slot %0d line %0d beat %0d read word follows its address before the clock",
             slot,
             which,
             beat
             ));
      end
      @(posedge clk);
      #1;
      if (read_data.lock != expected.lock) begin
        fail($sformatf(
             "slot %0d line %0d lock fields %p, expected %p",
             slot,
             which,
             read_data.lock,
             expected.lock
             ));
      end
      if (read_data.data != expected.data[beat] || read_data.poison != expected.poison[beat]) begin
        fail($sformatf("slot %0d line %0d beat %0d data or poison differ", slot, which, beat));
      end
    end
    read_port.put(1);
  endtask

  task automatic pulse_answer(input cm_mig_slot_t slot, input logic taken);
    control_port.get(1);
    @(negedge clk);
    answer_valid = 1'b1;
    answer_slot  = slot;
    answer_taken = taken;
    @(negedge clk);
    answer_valid = 1'b0;
    control_port.put(1);
  endtask

  task automatic pulse_done(input cm_mig_slot_t slot, input logic committed);
    control_port.get(1);
    @(negedge clk);
    done_valid = 1'b1;
    done_slot = slot;
    done_committed = committed;
    slot_open[slot] = 1'b0;
    slot_locked_seen[slot] = 1'b0;
    @(negedge clk);
    done_valid = 1'b0;
    control_port.put(1);
  endtask

  task automatic wait_locked(input cm_mig_slot_t slot);
    int unsigned waited;
    waited = 0;
    while (!slot_locked_seen[slot]) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > 200) begin
        fail($sformatf("slot %0d never reported locked", slot));
        return;
      end
    end
  endtask

  // locked reports
  logic expected_source_q[MIGRATION_SLOTS];
  logic expected_victim_q[MIGRATION_SLOTS];
  bit   answers_complete [MIGRATION_SLOTS];

  always @(posedge clk) begin
    if (rst_n && locked_valid) begin
      if (!slot_open[locked_slot]) begin
        fail($sformatf("locked report for closed slot %0d", locked_slot));
      end
      if (!answers_complete[locked_slot]) begin
        fail($sformatf("slot %0d reported locked before both answers", locked_slot));
      end
      if (locked_source != expected_source_q[locked_slot]) begin
        fail($sformatf(
             "slot %0d locked source %0b, expected %0b",
             locked_slot,
             locked_source,
             expected_source_q[locked_slot]
             ));
      end
      if (locked_victim != expected_victim_q[locked_slot]) begin
        fail($sformatf(
             "slot %0d locked victim %0b, expected %0b",
             locked_slot,
             locked_victim,
             expected_victim_q[locked_slot]
             ));
      end
      slot_locked_seen[locked_slot] = 1'b1;
    end
  end

  // the locator and the banks for one taken start
  task automatic serve(input cm_mig_start_t request, input plan_e plan);
    line_t        moving;
    line_t        victim;
    logic         source_locked;
    answer_step_t order         [$];
    moving = make_line(request.line, request.way, 1'b1);
    victim = (plan == PLAN_EMPTY_WAY) ? make_line(request.line, cm_way_t'($urandom), 1'b0) :
        make_line(request.line ^ cm_laddr_t'(34'h400), cm_way_t'($urandom), 1'b1);
    source_locked = plan != PLAN_NACK;
    expected_source_q[request.slot] = source_locked;
    expected_victim_q[request.slot] = plan != PLAN_VICTIM_NACK;
    answers_complete[request.slot] = 1'b0;
    pulse_answer(request.slot, 1'b1);
    if (plan == PLAN_CANCEL) begin
      control_port.get(1);
      @(negedge clk);
      cancel[request.slot] = 1'b1;
      @(negedge clk);
      cancel = '0;
      control_port.put(1);
    end
    // order of the answer flits, the last one completes the pair
    case (plan)
      PLAN_VICTIM_FIRST: order = '{'{1, 0, 0}, '{1, 1, 0}, '{0, 0, 0}, '{0, 1, 0}};
      PLAN_INTERLEAVED:  order = '{'{0, 0, 0}, '{1, 0, 0}, '{1, 1, 0}, '{0, 1, 0}};
      PLAN_NACK:         order = '{'{1, 0, 0}, '{1, 1, 0}, '{0, 0, 1}};
      PLAN_VICTIM_NACK:  order = '{'{0, 0, 0}, '{1, 0, 1}, '{0, 1, 0}};
      default:           order = '{'{0, 0, 0}, '{0, 1, 0}, '{1, 0, 0}, '{1, 1, 0}};
    endcase
    foreach (order[step]) begin
      if (step == order.size() - 1) begin
        answers_complete[request.slot] = 1'b1;
      end
      if (order[step].nack) begin
        send_flit(nack_flit(request, order[step].victim));
      end else if (order[step].victim) begin
        send_flit(lock_flit(victim, request.slot, request.destination, order[step].beat));
      end else begin
        send_flit(lock_flit(moving, request.slot, request.source, order[step].beat));
      end
    end
    wait_locked(request.slot);
    if (source_locked) begin
      check_buffer(request.slot, LINE_MOVING, moving);
    end
    if (plan != PLAN_VICTIM_NACK) begin
      check_buffer(request.slot, LINE_VICTIM, victim);
    end
    pulse_done(request.slot, plan != PLAN_CANCEL && plan != PLAN_NACK && plan != PLAN_VICTIM_NACK);
    completed++;
  endtask

  // Starts follow the accepted candidates in order. Lines are unique, so the line finds the
  // candidate, and the return value is its index.
  int last_candidate;

  function automatic int check_start(input int unsigned index);
    cm_mig_start_t request;
    request = start_log[index];
    for (int candidate = 0; candidate < sent.size(); candidate++) begin
      if (sent[candidate].line == request.line) begin
        if (request.source != sent[candidate].source || request.way != sent[candidate].way ||
            request.destination != sent[candidate].destination) begin
          fail($sformatf("start %0d is %p, candidate was %p", index, request, sent[candidate]));
        end
        if (candidate <= last_candidate) begin
          fail($sformatf("start %0d overtook an earlier candidate", index));
        end
        last_candidate = candidate;
        return candidate;
      end
    end
    fail($sformatf("start %0d names no candidate", index));
    return 0;
  endfunction

  function automatic int unsigned open_count();
    int unsigned count;
    count = 0;
    for (int slot = 0; slot < MIGRATION_SLOTS; slot++) begin
      count += slot_open[slot];
    end
    return count;
  endfunction

  // serve every start in order
  task automatic serve_all(input int unsigned total);
    int unsigned index;
    index = 0;
    while (index < total) begin
      if (index < start_log.size()) begin
        automatic cm_mig_start_t request = start_log[index];
        automatic plan_e plan = plans[check_start(index)];
        if (open_count() > max_open) begin
          max_open = open_count();
        end
        if (plan == PLAN_REFUSE) begin
          pulse_answer(request.slot, 1'b0);
          slot_open[request.slot] = 1'b0;
          completed++;
        end else begin
          fork
            serve(request, plan);
          join_none
        end
        index++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic wait_completed(input int unsigned total);
    int unsigned waited;
    waited = 0;
    while (completed < total && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (completed < total) begin
      fail($sformatf("%0d of %0d migrations completed", completed, total));
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    for (int slot = 0; slot < MIGRATION_SLOTS; slot++) begin
      expected_source_q[slot] = 1'b0;
      expected_victim_q[slot] = 1'b0;
      answers_complete[slot]  = 1'b0;
    end

    // disabled: every candidate is dropped
    apply_reset(1'b0, 4, 16);
    start_ready = 1'b1;
    for (int index = 0; index < 3; index++) begin
      send_candidate(index, PLAN_REFUSE);
      clocks(2);
    end
    clocks(20);
    if (starts != 0 || drops != 3) begin
      fail($sformatf("disabled: %0d starts and %0d drops, expected 0 and 3", starts, drops));
    end

    // zero tokens or zero period: nothing starts
    apply_reset(1'b1, 0, 16);
    start_ready = 1'b1;
    send_candidate(0, PLAN_REFUSE);
    clocks(40);
    apply_reset(1'b1, 4, 0);
    start_ready = 1'b1;
    send_candidate(0, PLAN_REFUSE);
    clocks(40);
    if (starts != 0 || drops != 1) begin
      fail($sformatf("empty limiter: %0d starts and %0d drops", starts, drops));
    end

    // bucket of two without refill: two starts, then drops
    limit_run(2, 65535);
    fork
      serve_all(2);
    join_none
    send_refused(0, 4, 4);
    clocks(20);
    if (starts != 2 || drops != 2 || model_accepted != 2) begin
      fail($sformatf("no token: %0d starts, %0d drops, model %0d", starts, drops, model_accepted));
    end
    disable fork;

    // rate limiting: one token every 40 cycles
    limit_run(1, 40);
    fork
      serve_all(1000);
    join_none
    send_refused(0, 100, 3);
    clocks(20);
    if (starts + 1 < model_accepted || starts > model_accepted + 1 || starts + drops != 100) begin
      fail($sformatf(
           "rate: %0d starts, %0d drops, model %0d accepted", starts, drops, model_accepted));
    end
    $display("rate limiter: %0d of 100 candidates started, model %0d", starts, model_accepted);
    disable fork;

    // a period adds one token to an empty bucket of four, never more
    limit_run(4, 40);
    fork
      serve_all(1000);
    join_none
    send_refused(0, 5, 1);
    clocks(45);
    send_refused(5, 3, 1);
    clocks(20);
    if (starts != 5 || drops != 3 || model_accepted != 5) begin
      fail($sformatf(
           "refill: %0d starts, %0d drops, model %0d, expected 5, 3 and 5",
           starts,
           drops,
           model_accepted
           ));
    end
    disable fork;

    // queue full: the locator takes no start
    apply_reset(1'b1, 15, 1);
    for (int index = 0; index < 10; index++) begin
      send_candidate(index, PLAN_REFUSE);
      clocks(1);
    end
    clocks(5);
    if (drops != 10 - (CANDIDATE_DEPTH + 1)) begin
      fail($sformatf("queue full: %0d drops, expected %0d", drops, 10 - (CANDIDATE_DEPTH + 1)));
    end
    fork
      serve_all(CANDIDATE_DEPTH + 1);
    join_none
    start_ready = 1'b1;
    clocks(60);
    if (starts != CANDIDATE_DEPTH + 1) begin
      fail($sformatf("queue full: %0d starts after release", starts));
    end
    disable fork;

    // every lock-answer order, Nacks from either bank, empty way and cancellation, with slot reuse
    apply_reset(1'b1, 15, 1);
    start_ready = 1'b1;
    fork
      serve_all(14);
    join_none
    for (int index = 0; index < 14; index++) begin
      send_candidate(index, plan_e'(1 + index % 7));
      clocks(10);
    end
    wait_completed(14);
    if (starts != 14 || drops != 0) begin
      fail($sformatf("migrations: %0d starts, %0d drops", starts, drops));
    end
    if (max_open > MIGRATION_SLOTS) begin
      fail($sformatf("%0d slots open at once", max_open));
    end
    disable fork;

    // four slots held open: a fifth candidate waits for a free slot
    apply_reset(1'b1, 15, 1);
    start_ready = 1'b1;
    for (int index = 0; index < 5; index++) begin
      send_candidate(index, PLAN_SOURCE_FIRST);
      clocks(1);
    end
    clocks(20);
    if (starts != MIGRATION_SLOTS) begin
      fail($sformatf("slots: %0d starts with no slot freed, expected %0d", starts, MIGRATION_SLOTS
           ));
    end
    pulse_answer(start_log[0].slot, 1'b0);
    slot_open[start_log[0].slot] = 1'b0;
    clocks(10);
    if (starts != MIGRATION_SLOTS + 1 || start_log[MIGRATION_SLOTS].slot != start_log[0].slot) begin
      fail("slots: the freed slot was not reused");
    end

    clocks(10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
