module tb_locator_env
  import cm_pkg::*;
  import cm_locator_pkg::*;
  import tb_locator_pkg::*;
  import cm_migration_pkg::*;
#(
    parameter int unsigned NUM_CORES       = 8,
    parameter int unsigned NUM_BANKSETS    = 4,
    parameter int unsigned BANK_KB         = 256,
    parameter int unsigned NUM_MSHRS       = 16,
    parameter int unsigned BANKSET         = 0,
    parameter string       NAME            = "default",
    parameter int unsigned RANDOM_CYCLES   = 4000,
    parameter int unsigned WATCHDOG_CYCLES = 200000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned TARGETS = NUM_CORES + HUB_SUBBANKS;

  logic                             rst_n;
  logic          [ NUM_CLASSES-1:0] tx_valid;
  cm_flit_t                         tx_flit       [NUM_CLASSES];
  logic          [ NUM_CLASSES-1:0] tx_ready;
  logic                             rx_valid;
  cm_flit_t                         rx_flit;
  logic          [ NUM_CLASSES-1:0] rx_ready;
  cm_fill_sent_t                    fill_sent;
  logic          [             1:0] wb_credit;
  logic                             init_done;
  logic                             fatal_valid;
  cm_laddr_t                        fatal_addr;
  int unsigned                      cmd_pool      [    TARGETS];
  logic          [FILL_BUFFERS-1:0] fill_pool     [    TARGETS];
  int unsigned                      wb_pool;
  int unsigned                      mshr_busy;
  int unsigned                      conflict_busy;

  int unsigned                      seed;
  int unsigned                      resets;

  // the migration engine's side of the locator
  logic                             mig_start_valid;
  cm_mig_start_t                    mig_start;
  logic                             mig_start_ready;
  logic                             mig_answer_valid;
  cm_mig_slot_t                     mig_answer_slot;
  logic                             mig_answer_taken;
  logic                             mig_locked_valid;
  cm_mig_slot_t                     mig_locked_slot;
  logic                             mig_locked_source;
  logic                             mig_locked_victim;
  cm_mig_mask_t                     mig_cancel;
  logic                             mig_done_valid;
  cm_mig_slot_t                     mig_done_slot;
  logic                             mig_done_committed;
  cm_mig_slot_t                     mig_read_slot;
  cm_mig_line_e                     mig_read_line;
  logic                             mig_read_beat;
  cm_mig_beat_t                     mig_read;
  cm_mig_lock_t                     mig_lock_fields [MIGRATION_SLOTS][SWAP_LINES];
  cm_data_t                         mig_data        [MIGRATION_SLOTS][SWAP_LINES][BEATS];
  int                               mig_answers     [$];
  int                               mig_dones       [$];
  cm_mig_mask_t                     mig_cancelled;
  cm_flit_t                         mig_installs    [$];
  cm_miss_read_t                    miss_read;
  loc_config                        cfg;
  loc_env                           env;
  logic                             placement_static;
  bit                               running;
  longint                           cycle;

  cm_locator #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .bankset_i           (cm_bankset_t'(BANKSET)),
      .ep_tx_valid_o       (tx_valid),
      .ep_tx_flit_o        (tx_flit),
      .ep_tx_ready_i       (tx_ready),
      .ep_rx_valid_i       (rx_valid),
      .ep_rx_flit_i        (rx_flit),
      .ep_rx_ready_o       (rx_ready),
      .miss_read_o         (miss_read),
      .migration_enable_i  (1'b1),
      .placement_static_i  (placement_static),
      .mig_start_valid_i   (mig_start_valid),
      .mig_start_i         (mig_start),
      .mig_start_ready_o   (mig_start_ready),
      .mig_answer_valid_o  (mig_answer_valid),
      .mig_answer_slot_o   (mig_answer_slot),
      .mig_answer_taken_o  (mig_answer_taken),
      .mig_locked_valid_i  (mig_locked_valid),
      .mig_locked_slot_i   (mig_locked_slot),
      .mig_locked_source_i (mig_locked_source),
      .mig_locked_victim_i (mig_locked_victim),
      .mig_cancel_o        (mig_cancel),
      .mig_done_valid_o    (mig_done_valid),
      .mig_done_slot_o     (mig_done_slot),
      .mig_done_committed_o(mig_done_committed),
      .mig_read_slot_o     (mig_read_slot),
      .mig_read_line_o     (mig_read_line),
      .mig_read_beat_o     (mig_read_beat),
      .mig_read_i          (mig_read),
      .fill_sent_i         (fill_sent),
      .wb_credit_i         (wb_credit),
      .init_done_o         (init_done),
      .parity_fatal_valid_o(fatal_valid),
      .parity_fatal_addr_o (fatal_addr)
  );

  // engine buffer, read through the engine's word register, and the engine's view of the
  // migration ports
  always_ff @(posedge clk_i) begin
    mig_read.lock <= mig_lock_fields[mig_read_slot][mig_read_line];
    mig_read.data <= mig_data[mig_read_slot][mig_read_line][mig_read_beat];
    mig_read.poison <= mig_read_beat;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // answer: slot in bits 1:0, taken in bit 2
      if (mig_answer_valid) mig_answers.push_back({mig_answer_taken, 2'(mig_answer_slot)});
      if (mig_done_valid) mig_dones.push_back({mig_done_committed, 2'(mig_done_slot)});
      mig_cancelled <= mig_cancelled | mig_cancel;
      if (tx_valid[CLASS_REQ] && tx_ready[CLASS_REQ] && tx_flit[CLASS_REQ].hdr.op == OP_INSTALL) begin
        mig_installs.push_back(tx_flit[CLASS_REQ]);
      end
    end
  end

  // credit pools inside the locator, read only by the idle check
  for (genvar target = 0; target < TARGETS; target++) begin : g_pool
    assign cmd_pool[target]  = 32'(dut.u_credits.g_cmd[target].count);
    assign fill_pool[target] = dut.u_credits.fill_free_q[target];
  end
  assign wb_pool = 32'(dut.u_credits.wb_count);
  assign mshr_busy = $countones(dut.u_mshr.valid_q);
  assign conflict_busy = $countones(dut.u_conflict.valid_q);

  // pipeline cases, counted so that a run shows it reached them
  int unsigned cover_ahead_alloc;
  int unsigned cover_held;
  int unsigned cover_write_block;
  int unsigned cover_stay;
  int unsigned cover_pool_wait;
  int unsigned cover_join;
  int unsigned cover_victim_event;
  int unsigned cover_victim_compare;
  int unsigned cover_full_holds;

  always @(posedge clk_i) begin
    if (rst_n && init_done) begin
      if (dut.u_lookup.s1_advance && dut.u_lookup.s2_alloc &&
          dut.u_lookup.s2_op_q.addr == dut.u_lookup.s1_line) begin
        cover_ahead_alloc++;
      end
      if (dut.u_lookup.s1_valid_q && !dut.u_lookup.s1_advance) cover_held++;
      if (dut.u_lookup.table_write_i && (dut.replay_valid || dut.request_valid))
        cover_write_block++;
      if (dut.u_lookup.conflict_stay_o) cover_stay++;
      if (dut.u_lookup.s2_done && dut.u_lookup.s2_result_q == RESULT_MISS && !dut.u_lookup.s2_alloc) begin
        cover_pool_wait++;
      end
      if (dut.u_lookup.s2_join) cover_join++;
      if (dut.u_parity.op_take_i && dut.u_parity.held_ready && dut.u_parity.held_q == '1) begin
        cover_full_holds++;
      end
      if (dut.u_lookup.s1_advance && dut.u_lookup.victim_event_i &&
          dut.u_lookup.victim_event_addr_i == dut.u_lookup.s1_line) begin
        cover_victim_event++;
      end
      if (dut.u_lookup.s1_advance && dut.u_lookup.victim_event_i &&
          dut.u_lookup.victim_event_addr_i == dut.u_lookup.s1_line && dut.u_table.write_i &&
          dut.u_table.write_set_i == dut.u_lookup.s1_set) begin
        cover_victim_compare++;
      end
    end
  end

  // flips tag bit 0 of one entry of the copy, through the array model
  int unsigned flip_bank;
  int unsigned flip_way;
  int unsigned flip_set;
  bit          table_flip;
  event        flip_now;

  for (genvar bank = 0; bank < NUM_CORES + 1; bank++) begin : g_flip_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_flip_way
      always @(flip_now) begin
        if (flip_bank == bank && flip_way == way) begin
          dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.memory_q[flip_set][0] =
              !dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.memory_q[flip_set][0];
        end
      end
    end
  end

  task automatic flip_copy(input int bank, input int way, input int set);
    @(posedge clk_i);
    #1;
    flip_bank = bank;
    flip_way  = way;
    flip_set  = set;
    table_flip = 1'b1;
    ->flip_now;
    #1;
  endtask

  // Tag array copy, kept from the array's write ports and compared with its output in the cycle
  // after every read. A write in that cycle to the set that was read must show through.
  localparam int unsigned TABLE_BANKS = NUM_CORES + 1;
  localparam int unsigned TABLE_TAG_W = tag_w(NUM_BANKSETS, BANK_KB);

  typedef struct packed {
    logic valid;
    logic [TABLE_TAG_W-1:0] tag;
  } table_entry_t;

  table_entry_t table_copy      [BANK_KB][TABLE_BANKS][WAYS];
  bit           table_copy_clear;
  bit           table_read_q;
  int unsigned  table_read_set_q;
  int unsigned  table_checks;
  int unsigned  table_write_checks;

  function automatic void table_apply(inout table_entry_t entry, input bit write,
                                      input int unsigned set, input int unsigned bank,
                                      input int unsigned way, input int unsigned write_set,
                                      input int unsigned write_bank, input int unsigned write_way,
                                      input table_entry_t data);
    if (write && write_set == set && write_bank == bank && write_way == way) entry = data;
  endfunction

  always @(posedge clk_i) begin
    table_entry_t expected;
    table_entry_t seen;
    table_entry_t write_data;
    table_entry_t pair_data;
    int unsigned  write_set;
    bit           write_in_set;
    if (!rst_n || !init_done) begin
      // the tag sweep leaves every entry invalid with a zero tag
      if (!table_copy_clear) begin
        foreach (table_copy[set, bank, way]) table_copy[set][bank][way] = '0;
        table_copy_clear = 1'b1;
      end
      table_read_q = 1'b0;
    end else begin
      table_copy_clear = 1'b0;
      write_set = 32'(dut.u_table.write_set_i);
      write_data = '{valid: dut.u_table.write_valid_i, tag: dut.u_table.write_tag_i};
      pair_data = '{valid: dut.u_table.pair_valid_i, tag: dut.u_table.pair_tag_i};

      // compare stage view of the set read last cycle
      if (table_read_q) begin
        table_checks++;
        write_in_set = dut.u_table.write_i && write_set == table_read_set_q;
        if (write_in_set) table_write_checks++;
        for (int unsigned bank = 0; bank < TABLE_BANKS; bank++) begin
          for (int unsigned way = 0; way < WAYS; way++) begin
            expected = table_copy[table_read_set_q][bank][way];
            table_apply(expected, dut.u_table.write_i, table_read_set_q, bank, way, write_set,
                        32'(dut.u_table.write_bank_i), 32'(dut.u_table.write_way_i), write_data);
            table_apply(expected, dut.u_table.pair_i, table_read_set_q, bank, way, write_set,
                        32'(dut.u_table.pair_bank_i), 32'(dut.u_table.pair_way_i), pair_data);
            seen = '{valid: dut.u_table.valid_o[bank][way], tag: dut.u_table.tag_o[bank][way]};
            if (seen != expected) begin
              fail($sformatf(
                   "tag array set %0d bank %0d way %0d reads valid %0b tag %h, expected valid %0b tag %h%s",
                   table_read_set_q,
                   bank,
                   way,
                   seen.valid,
                   seen.tag,
                   expected.valid,
                   expected.tag,
                   write_in_set ? " (written in the compare cycle)" : ""
                   ));
            end
          end
        end
      end

      // A flip lands just after a rising edge, so the array output of the cycle still shows the
      // entry as it was read.
      if (table_flip) begin
        table_copy[flip_set][flip_bank][flip_way].tag[0] =
            !table_copy[flip_set][flip_bank][flip_way].tag[0];
        table_flip = 1'b0;
      end

      // writes
      if (dut.u_table.write_i) begin
        table_copy[write_set][dut.u_table.write_bank_i][dut.u_table.write_way_i] = write_data;
      end
      if (dut.u_table.pair_i) begin
        table_copy[write_set][dut.u_table.pair_bank_i][dut.u_table.pair_way_i] = pair_data;
      end
      table_read_q = dut.u_table.read_i;
      table_read_set_q = 32'(dut.u_table.read_set_i);
    end
  end

  // With random initial values the clock can fall at time zero, before the reset has reached any
  // flop, so the ports are checked in reset only after the first rising edge.
  bit clock_started;

  always @(posedge clk_i) clock_started <= 1'b1;

  // write-back pool against the model
  bit wb_compare;
  int wb_returns_last;
  int wb_taken;

  initial begin
    wb_compare = 1'b0;
    wb_taken = 0;
  end

  always @(posedge clk_i) begin
    if (running && rst_n && dut.u_credits.wb_take_i) wb_taken++;
  end

  // the models act at the falling edge, so every transfer happens at the next rising edge
  always @(negedge clk_i) begin
    cm_hdr_t hdr[NUM_CLASSES];
    cm_hdr_t rx_hdr;
    cycle++;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "[%s] watchdog expired", NAME);
    if (!rst_n && clock_started) begin
      if (tx_valid != '0 || rx_ready != '0 || miss_read.valid) begin
        $fatal(1, "[%s] port active in reset", NAME);
      end
    end
    if (running && rst_n) begin
      // The locator takes a credit when it queues a command, so its takes are counted at its
      // pool. A credit that a victim report or VictimDone returns reaches the pool one cycle after
      // the model counts it, and a sideband return in the same cycle.
      if (wb_compare && int'(cfg.wb_share) - int'(wb_pool) !=
          wb_taken - (env.scoreboard.wb_returned - wb_returns_last)) begin
        fail($sformatf("write-back credits in use %0d, expected %0d",
                       int'(cfg.wb_share) - int'(wb_pool),
                       wb_taken - (env.scoreboard.wb_returned - wb_returns_last)));
      end
      wb_returns_last = env.scoreboard.wb_message_returns;
      for (int cls = 0; cls < NUM_CLASSES; cls++) hdr[cls] = tx_flit[cls].hdr;
      env.step(tx_valid, hdr, rx_ready, fatal_valid, fatal_addr, tx_ready, rx_valid, rx_hdr,
               fill_sent, wb_credit);
      wb_returns_last = env.scoreboard.wb_message_returns - wb_returns_last;
      wb_compare = 1'b1;
      rx_flit = '{hdr: rx_hdr, data: '0};
      // the memory read travels on its own wires and is checked as the message it stands for
      if (miss_read.valid) begin
        cm_hdr_t read_hdr;
        read_hdr = '0;
        read_hdr.cls = CLASS_REQ;
        read_hdr.dst = ep_mem(bankset_mem_port(cm_bankset_t'(BANKSET)));
        read_hdr.src = ep_locator(cm_bankset_t'(BANKSET));
        read_hdr.op = OP_MEM_READ;
        read_hdr.addr = miss_read.addr;
        read_hdr.mshr = miss_read.mshr;
        read_hdr.fill = miss_read.fill;
        read_hdr.bank = miss_read.bank;
        read_hdr.last = 1'b1;
        env.take_flit(read_hdr, CLASS_REQ);
      end
    end else begin
      tx_ready  = '0;
      rx_valid  = 1'b0;
      rx_flit   = '0;
      fill_sent = '0;
      wb_credit = '0;
      wb_compare = 1'b0;
      wb_taken = 0;
    end
  end

  function automatic void fail(input string message);
    $display("ERROR [%s] cycle %0d: %s", NAME, cycle, message);
    $fatal(1, "locator testbench check failed");
  endfunction

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // reset, then a far request in the first cycle the locator can take one
  task automatic start(input bit in_traffic);
    int        waited;
    cm_laddr_t line;
    if (in_traffic) begin
      @(posedge clk_i);
      #2;
    end
    rst_n   = 1'b0;
    running = 1'b0;
    wait_cycles(3);
    cfg = new(NAME, NUM_CORES, NUM_BANKSETS, BANK_KB, NUM_MSHRS, BANKSET);
    cfg.placement_static = placement_static;
    env = new(cfg);
    env.seed(seed + resets * 7919 + (NUM_CORES * 131 + NUM_BANKSETS * 17 + BANK_KB) * 104729);
    resets++;
    env.build_pool(24, 24);
    env.invalid_first_percent = 100;
    line = cfg.make_line(env.random_tag(), 0);
    void'(env.send(0, REQ_READ_SHARED, line));
    env.first_access_pending = 1'b1;
    @(posedge clk_i);
    #2;
    rst_n   = 1'b1;
    running = 1'b1;
    waited  = 0;
    while (!init_done) begin
      @(negedge clk_i);
      if (!init_done && rx_ready[CLASS_REQ]) fail("request class ready before the tag sweep ended");
      waited++;
    end
    if (waited + 1 < int'(BANK_KB) || waited > int'(BANK_KB) + 2) begin
      fail($sformatf("tag sweep took %0d cycles for %0d sets", waited, BANK_KB));
    end
    wait_quiet(2000);
  endtask

  // every request answered, every model queue empty and every credit home
  task automatic wait_quiet(input int limit);
    int waited;
    waited = 0;
    while (!(env.idle() && credits_home())) begin
      @(negedge clk_i);
      waited++;
      if (waited > limit) fail("traffic did not drain");
    end
    wait_cycles(4);
    check_pools();
  endtask

  function automatic bit credits_home();
    foreach (env.credits[core]) if (env.credits[core] != LOC_REQ_CREDITS) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_pools();
    for (int target = 0; target < int'(TARGETS); target++) begin
      if (cmd_pool[target] != BANK_CMD_CREDITS)
        fail($sformatf("bank queue %0d pool at %0d", target, cmd_pool[target]));
      if (fill_pool[target] != '1)
        fail($sformatf("bank queue %0d fill ids %b", target, fill_pool[target]));
    end
    if (wb_pool != cfg.wb_share)
      fail($sformatf("write-back pool at %0d of %0d", wb_pool, cfg.wb_share));
    if (mshr_busy != 0 || conflict_busy != 0)
      fail("miss registers or conflict queue busy when idle");
    if (env.scoreboard.wb_outstanding != 0) fail("write-back credits outstanding when idle");
  endtask

  function automatic loc_alloc alloc_of(input cm_laddr_t line);
    foreach (env.scoreboard.live[mshr]) begin
      if (env.scoreboard.live[mshr].line == line) return env.scoreboard.live[mshr];
    end
    return null;
  endfunction

  task automatic wait_alloc(input cm_laddr_t line, output loc_alloc alloc);
    int waited;
    waited = 0;
    alloc  = alloc_of(line);
    while (alloc == null || !alloc.got_allocate) begin
      @(negedge clk_i);
      alloc = alloc_of(line);
      waited++;
      if (waited > 2000) fail($sformatf("no Allocate for line %h", line));
    end
  endtask

  // lines that share one static bank and set
  function automatic void crowded_lines(input int count, input int set, output cm_laddr_t lines[$]);
    cm_laddr_t line;
    int        bank;
    int        tries;
    lines.delete();
    line = cfg.make_line(env.random_tag(), set);
    bank = cfg.static_bank_of(line);
    lines.push_back(line);
    tries = 0;
    while (lines.size() < count) begin
      tries++;
      if (tries > 10000) fail("no crowded lines");
      line = cfg.make_line(env.random_tag(), set);
      if (cfg.static_bank_of(line) == bank && line != lines[0]) lines.push_back(line);
    end
  endfunction

  function automatic cm_laddr_t fresh_line(input int set);
    cm_laddr_t line;
    int        tries;
    tries = 0;
    do begin
      line = cfg.make_line(env.random_tag(), set);
      tries++;
      if (tries > 1000) fail($sformatf("no fresh line in set %0d", set));
    end while (!env.absent(
        line
    ) || env.in_pool(
        line
    ));
    return line;
  endfunction

  // the policy input changes just after a falling edge, as a register write would
  task automatic set_placement(input bit static_policy);
    @(negedge clk_i);
    #1;
    if (static_policy != placement_static) cfg.placement_changed_at = cycle;
    placement_static = static_policy;
    cfg.placement_static = static_policy;
  endtask

  function automatic void expect_outcome(input loc_request request, input string outcome);
    if (request.outcome != outcome || !request.done) begin
      fail($sformatf(
           "request %0d for line %h ended in '%s', expected '%s'",
           request.id,
           request.line,
           request.outcome,
           outcome
           ));
    end
  endfunction

  // misses, then hits of every request type, then stale write-backs and evictions
  task automatic directed_basic();
    cm_laddr_t lines[$];
    loc_request requests[$];
    for (int index = 0; index < 6; index++) lines.push_back(fresh_line(index % 4));
    foreach (lines[index])
      requests.push_back(env.send(index % NUM_CORES, REQ_READ_SHARED, lines[index]));
    wait_quiet(3000);
    foreach (requests[index]) expect_outcome(requests[index], "allocate");
    requests.delete();
    requests.push_back(env.send(1, REQ_READ_UNIQUE, lines[0]));
    requests.push_back(env.send(2, REQ_UPGRADE, lines[1]));
    requests.push_back(env.send(3, REQ_WRITEBACK, lines[2]));
    requests.push_back(env.send(0, REQ_EVICT, lines[3]));
    requests.push_back(env.send(2, REQ_READ_SHARED, lines[4]));
    wait_quiet(3000);
    foreach (requests[index]) expect_outcome(requests[index], "forward");
    requests.delete();
    requests.push_back(env.send(1, REQ_WRITEBACK, fresh_line(1)));
    requests.push_back(env.send(2, REQ_EVICT, fresh_line(2)));
    requests.push_back(env.send(0, REQ_UPGRADE, fresh_line(3)));
    wait_quiet(3000);
    expect_outcome(requests[0], "ack");
    expect_outcome(requests[1], "ack");
    expect_outcome(requests[2], "allocate");
  endtask

  // Under local placement the misses of every core to one set fill their own yard banks, so
  // none waits for another core's victim report, while a second miss of one core to the set
  // waits for the first. Every read leaves no later than its Allocate. Each held report keeps a
  // write-back credit, one credit of the share is kept for parity evictions and one is left for
  // the second miss, so the reports of only that many cores are held.
  task automatic directed_local();
    cm_laddr_t  lines [$];
    loc_request misses[$];
    loc_request second;
    loc_alloc   alloc;
    int         set;
    int         held;
    set  = 9 % int'(cfg.sets);
    held = int'(cfg.wb_share) - PARITY_WB_RESERVE - 1;
    if (held > int'(NUM_CORES)) held = NUM_CORES;
    while (lines.size() < NUM_CORES + 1) begin
      cm_laddr_t line;
      line = fresh_line(set);
      if (!(line inside {lines})) lines.push_back(line);
    end
    for (int core = 0; core < held; core++) env.hold_report_for[lines[core]] = 1'b1;
    for (int core = 0; core < NUM_CORES; core++) begin
      misses.push_back(env.send(core, (core % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE,
                                lines[core]));
    end
    // the scoreboard checks the bank of every Allocate, and an unheld miss may already be over
    for (int core = 0; core < held; core++) begin
      wait_alloc(lines[core], alloc);
      if (alloc.bank != core) fail($sformatf("miss of core %0d fills bank %0d", core, alloc.bank));
    end
    second = env.send(0, REQ_READ_SHARED, lines[NUM_CORES]);
    wait_cycles(80);
    if (second.outcome != "") fail("second miss of a core to a set left before its victim report");
    for (int core = 0; core < held; core++) begin
      alloc = alloc_of(lines[core]);
      alloc.hold_report = 1'b0;
      env.hold_report_for.delete(lines[core]);
    end
    wait_quiet(3000);
    foreach (misses[index]) expect_outcome(misses[index], "allocate");
    expect_outcome(second, "allocate");
  endtask

  // the second miss to one bank and set waits for the first victim report
  task automatic directed_same_set();
    cm_laddr_t  lines  [$];
    loc_request first;
    loc_request second;
    loc_alloc   alloc;
    crowded_lines(2, 5 % int'(cfg.sets), lines);
    env.hold_report_for[lines[0]] = 1'b1;
    first = env.send(0, REQ_READ_SHARED, lines[0]);
    wait_alloc(lines[0], alloc);
    second = env.send(1, REQ_READ_UNIQUE, lines[1]);
    wait_cycles(80);
    if (second.outcome != "") fail("second miss to a set left before the first victim report");
    alloc.hold_report = 1'b0;
    env.hold_report_for.delete(lines[0]);
    wait_quiet(3000);
    expect_outcome(first, "allocate");
    expect_outcome(second, "allocate");
    if (second.outcome_at <= alloc.victim_delivered_at)
      fail("second Allocate ahead of the victim report");
  endtask

  // two lines of one bank and set, the first resident and forced as the victim of the next miss
  task automatic victim_pair(input int set, output cm_laddr_t lines[$]);
    int key;
    crowded_lines(2, set, lines);
    void'(env.send(0, REQ_READ_SHARED, lines[0]));
    wait_quiet(3000);
    key = cfg.static_bank_of(lines[0]) * int'(cfg.sets) + cfg.set_of(lines[0]);
    env.force_victim[key] = lines[0];
  endtask

  // a request to a line between its victim report and VictimDone waits, then misses
  task automatic directed_victim_line();
    cm_laddr_t  lines  [$];
    loc_request waiters[$];
    loc_request late;
    loc_alloc   alloc;
    victim_pair(6 % int'(cfg.sets), lines);
    env.hold_done_for[lines[1]] = 1'b1;
    void'(env.send(1, REQ_READ_SHARED, lines[1]));
    wait_alloc(lines[1], alloc);
    while (alloc.victim_delivered_at < 0) @(negedge clk_i);
    if (!alloc.victim_valid || alloc.victim_line != lines[0]) fail("forced victim not taken");
    // every other core asks for the victim line, so the queue holds a few of them
    late = env.send(2 % NUM_CORES, REQ_READ_UNIQUE, lines[0]);
    while (late.delivered_at < 0) @(negedge clk_i);
    for (int core = 3; core < NUM_CORES; core++)
      waiters.push_back(env.send(core, REQ_READ_SHARED, lines[0]));
    wait_cycles(80);
    if (late.outcome != "") fail("request to a victim line left before VictimDone");
    alloc.hold_done = 1'b0;
    env.hold_done_for.delete(lines[1]);
    wait_quiet(3000);
    expect_outcome(late, "allocate");
    if (late.outcome_at <= alloc.done_delivered_at) fail("victim line allocated before VictimDone");
    foreach (waiters[index]) expect_outcome(waiters[index], "forward");
  endtask

  // The victim report of a miss reaches the table in the compare cycle of a lookup of the victim
  // line. A lookup that arrives on the port compares before the report's write or two cycles
  // after it, so the lookups of the victim line are first queued behind a forward that the fabric
  // does not take. The fabric then becomes ready at a delay swept around the report, and the
  // queue drains one lookup per cycle while the report writes the set.
  cm_laddr_t watch_line = '1;
  longint    watch_report;
  longint    watch_compares[$];

  always @(posedge clk_i) begin
    if (rst_n && init_done) begin
      if (dut.u_lookup.s1_advance && dut.u_lookup.s1_line == watch_line) begin
        watch_compares.push_back(cycle);
      end
      if (dut.u_lookup.victim_event_i && dut.u_lookup.victim_event_addr_i == watch_line) begin
        watch_report = cycle;
      end
    end
  end

  task automatic directed_victim_compare();
    int unsigned reached;
    string       timing;
    reached = cover_victim_compare;
    timing  = "";
    for (int offset = -6; offset <= 6; offset++) begin
      cm_laddr_t lines[$];
      loc_alloc  alloc;
      victim_pair((40 + offset) % int'(cfg.sets), lines);
      env.hold_report_for[lines[1]] = 1'b1;
      void'(env.send(0, REQ_READ_SHARED, lines[1]));
      wait_alloc(lines[1], alloc);
      wait_cycles(10);
      watch_line = lines[0];
      watch_report = -1;
      watch_compares.delete();
      env.ready_percent = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        void'(env.send(core, (core % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, lines[0]));
      end
      wait_cycles(NUM_CORES + 6);
      if (offset < 0) begin
        env.ready_percent = 100;
        wait_cycles(-offset);
        alloc.hold_report = 1'b0;
      end else begin
        alloc.hold_report = 1'b0;
        wait_cycles(offset);
        env.ready_percent = 100;
      end
      env.hold_report_for.delete(lines[1]);
      wait_quiet(3000);
      if (!alloc.victim_valid || alloc.victim_line != lines[0]) fail("forced victim not taken");
      timing = {timing, $sformatf(" [%0d: report %0d, lookups %p]", offset, watch_report,
                                  watch_compares)};
    end
    env.ready_percent = 75;
    watch_line = '1;
    $display("[%s] victim report in the compare cycle of a lookup of its line: %0d", NAME,
             cover_victim_compare - reached);
    if (cover_victim_compare == reached) begin
      fail({"no victim report reached the table in the compare cycle of a lookup of its line:",
            timing});
    end
  endtask

  // a request to a line between FillSent and VictimDone waits, then goes to the new way
  task automatic directed_fill_sent();
    cm_laddr_t  lines [$];
    loc_request late;
    loc_alloc   alloc;
    victim_pair(7 % int'(cfg.sets), lines);
    env.hold_done_for[lines[1]] = 1'b1;
    env.fill_delay_for[lines[1]] = 0;
    void'(env.send(1, REQ_READ_SHARED, lines[1]));
    wait_alloc(lines[1], alloc);
    while (!alloc.fill_sent_delivered || alloc.victim_delivered_at < 0) @(negedge clk_i);
    late = env.send(3 % NUM_CORES, REQ_READ_SHARED, lines[1]);
    wait_cycles(80);
    if (late.outcome != "") fail("request to a filled line left before VictimDone");
    alloc.hold_done = 1'b0;
    env.hold_done_for.delete(lines[1]);
    env.fill_delay_for.delete(lines[1]);
    wait_quiet(3000);
    expect_outcome(late, "forward");
    if (late.forward_bank != alloc.bank || late.forward_way != alloc.way)
      fail("forward to the wrong way");
    if (late.outcome_at <= alloc.done_delivered_at) fail("filled line forwarded before VictimDone");
  endtask

  // every core asks for one absent line at once: one miss, the rest forwarded in order
  task automatic directed_burst();
    cm_laddr_t  line;
    loc_request requests[$];
    int         misses;
    line = fresh_line(3);
    for (int core = 0; core < NUM_CORES; core++) begin
      requests.push_back(env.send(core, (core % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, line));
    end
    wait_quiet(3000);
    misses = 0;
    foreach (requests[index]) begin
      if (requests[index].outcome == "allocate") misses++;
      else expect_outcome(requests[index], "forward");
    end
    if (misses != 1) fail($sformatf("burst to one line made %0d misses", misses));
  endtask

  // A miss is issued within a few cycles while the lookup forwards a request in every cycle.
  // The command port lets at most one lookup command go ahead of an Allocate that holds its
  // credits, so besides that one only the two forwards of the request queue may leave between
  // the miss read and the Allocate. The stream avoids the miss's bank queue to keep its credits
  // free.
  task automatic directed_issue_under_stream();
    localparam int AHEAD_BOUND = 3;
    cm_laddr_t  hits      [$];
    int         per_target[int];
    int         target;
    int         miss_target;
    cm_laddr_t  miss_line;
    loc_request miss;
    loc_alloc   alloc;
    int         core;
    int         ahead;
    int         waited;
    miss_line = fresh_line(2);
    miss_target = cfg.target_of(cfg.fill_bank_of(miss_line, 0, cfg.placement_static), miss_line);
    foreach (env.location[line]) begin
      target = cfg.target_of(env.location[line] / (int'(cfg.sets) * WAYS), line);
      if (hits.size() < 16 && target != miss_target &&
          (!per_target.exists(target) || per_target[target] < 3)) begin
        per_target[target] = per_target.exists(target) ? per_target[target] + 1 : 1;
        hits.push_back(line);
      end
    end
    if (hits.size() < 12) fail("too few resident lines for a forward stream");
    env.ready_percent = 100;
    env.process_percent = 100;
    env.requests_first = 1'b1;
    miss = env.send(0, REQ_READ_SHARED, miss_line);
    core = 1;
    foreach (hits[index]) begin
      loc_request hit;
      while (env.line_busy[core%NUM_CORES].exists(
          hits[index]
      ) && env.line_busy[core%NUM_CORES][hits[index]] != 0) begin
        core++;
      end
      hit = env.send(core % NUM_CORES, REQ_READ_SHARED, hits[index]);
      hit.ready_at = env.now + 1;
      core++;
    end
    wait_alloc(miss.line, alloc);
    waited = 0;
    while (alloc.read_at < 0) begin
      @(negedge clk_i);
      waited++;
      if (waited > 2000) fail($sformatf("no MEM_READ for line %h", miss.line));
    end
    $display("[%s] MEM_READ %0d cycles after its request behind a forward stream", NAME,
             alloc.read_at - miss.delivered_at);
    if (alloc.read_at - miss.delivered_at > 6) begin
      fail($sformatf(
           "MEM_READ %0d cycles after its request behind a forward stream",
           alloc.read_at - miss.delivered_at
           ));
    end
    ahead = alloc.forwards_at_allocate - alloc.forwards_at_read;
    $display("[%s] Allocate %0d cycles after its MEM_READ, behind %0d of %0d forwards", NAME,
             alloc.allocate_at - alloc.read_at, ahead, hits.size());
    if (ahead > AHEAD_BOUND) begin
      fail($sformatf(
           "%0d forwards left between the MEM_READ and the Allocate of line %h, bound %0d",
           ahead,
           miss.line,
           AHEAD_BOUND
           ));
    end
    env.requests_first  = 1'b0;
    env.ready_percent   = 75;
    env.process_percent = 70;
    wait_quiet(3000);
    expect_outcome(miss, "allocate");
  endtask

  // more misses than miss registers
  task automatic directed_exhaust();
    loc_request requests  [$];
    cm_laddr_t  line;
    int         peak;
    int         per_target[int];
    int         target;
    int         attempt;
    // at most two misses per bank queue, so that fill buffers never run out first
    attempt = 0;
    while (requests.size() < int'(NUM_MSHRS) + 4) begin
      attempt++;
      line   = fresh_line(attempt % int'(cfg.sets));
      target = cfg.target_of(cfg.static_bank_of(line), line);
      if (per_target.exists(target) && per_target[target] >= 2) continue;
      per_target[target] = per_target.exists(target) ? per_target[target] + 1 : 1;
      env.fill_delay_for[line] = 150;
      requests.push_back(env.send(requests.size() % NUM_CORES, REQ_READ_SHARED, line));
    end
    wait_cycles(100);
    if (env.scoreboard.live.num() != int'(NUM_MSHRS)) begin
      fail($sformatf("%0d misses live with %0d registers", env.scoreboard.live.num(), NUM_MSHRS));
    end
    peak = 0;
    foreach (requests[index]) if (requests[index].outcome == "") peak++;
    if (peak != 4) fail($sformatf("%0d misses waiting for a register, expected 4", peak));
    wait_quiet(5000);
    foreach (requests[index]) begin
      expect_outcome(requests[index], "allocate");
      env.fill_delay_for.delete(requests[index].line);
    end
  endtask

  // parity eviction through a report, through a forward, and a report of an empty way
  task automatic directed_parity();
    cm_laddr_t  line;
    cm_laddr_t  second_line;
    loc_request late;
    loc_request probe;
    int         evictions;
    int         clean;
    int         repairs;
    line = fresh_line(2);
    second_line = fresh_line(3);
    void'(env.send(0, REQ_READ_SHARED, line));
    void'(env.send(1, REQ_READ_SHARED, second_line));
    wait_quiet(3000);
    env.parity_delay_min = 150;
    env.parity_delay_max = 150;
    env.parity_dirty_percent = 0;
    evictions = env.scoreboard.parity_evictions;
    clean = env.scoreboard.parity_clean_evictions;
    env.corrupt(line, 1'b1);
    while (env.scoreboard.parity_evictions == evictions) @(negedge clk_i);
    late = env.send(2 % NUM_CORES, REQ_READ_SHARED, line);
    wait_cycles(60);
    if (late.outcome != "") fail("request left during a parity eviction");
    wait_quiet(3000);
    expect_outcome(late, "allocate");
    env.parity_delay_min = 2;
    env.parity_delay_max = 25;
    env.parity_dirty_percent = 100;
    env.corrupt(second_line, 1'b0);
    probe = env.send(3 % NUM_CORES, REQ_READ_UNIQUE, second_line);
    wait_quiet(3000);
    expect_outcome(probe, "allocate");
    env.parity_dirty_percent = 40;
    if (env.scoreboard.parity_evictions != evictions + 2) fail("parity eviction count");
    if (env.scoreboard.parity_clean_evictions != clean + 1) fail("clean parity eviction count");
    repairs = env.scoreboard.parity_repairs;
    env.report_empty_way(fresh_line(1));
    begin
      int waited;
      waited = 0;
      while (env.scoreboard.parity_repairs == repairs) begin
        @(negedge clk_i);
        waited++;
        if (waited > 500) fail("report of an empty way started no repair");
      end
    end
    wait_quiet(3000);
    if (env.scoreboard.parity_evictions != evictions + 2) fail("report of an empty way evicted");
    if (env.scoreboard.parity_repairs != repairs + 1) fail("empty way in error not repaired");
    if (env.corrupt_ways != 0) fail("empty way still in error after its repair");
  endtask

  // Two banks report ways whose fills are still in flight, so both reports are held until the
  // fills end, and a third bank reports a resident line meanwhile. Requests to all three lines
  // follow. A held report must be taken while every hold is full.
  task automatic directed_parity_holds();
    cm_laddr_t  lines   [3];
    int         targets [3];
    loc_alloc   allocs  [2];
    loc_request requests[$];
    int         evictions;
    int         full_takes;
    int         waited;
    int         set;
    set = 5 % int'(cfg.sets);

    // three lines of three bank queues, the last one resident
    targets = '{-1, -1, -1};
    foreach (lines[index]) begin
      do begin
        lines[index] = fresh_line(set);
        targets[index] = cfg.target_of(cfg.static_bank_of(lines[index]), lines[index]);
      end while ((index > 0 && targets[index] == targets[0]) ||
                 (index > 1 && targets[index] == targets[1]));
    end
    void'(env.send(2 % NUM_CORES, REQ_READ_SHARED, lines[2]));
    wait_quiet(3000);

    // the fills of the first two lines install with a flipped tag and end late
    evictions  = env.scoreboard.parity_evictions;
    full_takes = cover_full_holds;
    for (int index = 0; index < 2; index++) begin
      env.fill_delay_for[lines[index]] = 200;
      env.corrupt_at_install[lines[index]] = 1'b1;
      void'(env.send(index, REQ_READ_SHARED, lines[index]));
    end
    for (int index = 0; index < 2; index++) begin
      wait_alloc(lines[index], allocs[index]);
      waited = 0;
      while (allocs[index].victim_delivered_at < 0) begin
        @(negedge clk_i);
        waited++;
        if (waited > 500) fail($sformatf("victim report for line %h not delivered", lines[index]));
      end
    end

    // both reports name a way whose new line is still transient
    for (int index = 0; index < 2; index++) begin
      if (!env.send_parity_report(allocs[index].target, allocs[index].bank, allocs[index].set,
                                  allocs[index].way, 1)) begin
        fail($sformatf("bank queue %0d already has a report outstanding", allocs[index].target));
      end
    end
    waited = 0;
    while (dut.u_parity.held_q != '1) begin
      @(negedge clk_i);
      waited++;
      if (waited > 100) fail("reports of two transient lines not both held");
    end
    env.corrupt(lines[2], 1'b1);
    for (int index = 0; index < 3; index++) begin
      requests.push_back(env.send((index + 2) % NUM_CORES, REQ_READ_SHARED, lines[index]));
    end

    waited = 0;
    while (env.scoreboard.parity_evictions < evictions + 3) begin
      @(negedge clk_i);
      waited++;
      if (waited > 3000) begin
        fail($sformatf("%0d of three parity reports evicted, holds %b",
                       env.scoreboard.parity_evictions - evictions, dut.u_parity.held_q));
      end
    end
    wait_quiet(5000);
    foreach (requests[index]) expect_outcome(requests[index], "allocate");
    if (env.scoreboard.parity_evictions != evictions + 3) begin
      fail($sformatf("%0d parity evictions after three reports",
                     env.scoreboard.parity_evictions - evictions));
    end
    if (cover_full_holds == full_takes) fail("no held report taken while every hold was full");
    if (env.corrupt_ways != 0) fail("a way still in error after the held reports");
    for (int index = 0; index < 2; index++) env.fill_delay_for.delete(lines[index]);
  endtask

  // a flipped bit in the locator's own copy is reported with the line it now names
  task automatic directed_copy_parity();
    cm_laddr_t  line;
    loc_request request;
    int         index;
    int         bank;
    int         way;
    int         set;
    line = fresh_line(1);
    void'(env.send(0, REQ_READ_SHARED, line));
    wait_quiet(3000);
    index = env.location[line];
    bank = index / (int'(cfg.sets) * WAYS);
    way = index % WAYS;
    set = cfg.set_of(line);
    env.fatal_expected = 1'b1;
    env.fatal_addr = addr_join(
        addr_tag(
            line, NUM_BANKSETS, BANK_KB
        ) ^ MAX_TAG_W'(1),
        MAX_SET_W'(set),
        cm_bankset_t'(BANKSET),
        NUM_BANKSETS,
        BANK_KB
    );
    flip_copy(bank, way, set);
    request = env.send(1, REQ_WRITEBACK, fresh_line(set));
    while (env.fatal_seen == 0) @(negedge clk_i);
    flip_copy(bank, way, set);
    env.fatal_expected = 1'b0;
    wait_quiet(3000);
    expect_outcome(request, "ack");
  endtask

  // migration: the testbench plays the engine and answers for the banks
  function automatic void place_of(input cm_laddr_t line, output int bank, output int way);
    if (!env.location.exists(line)) fail($sformatf("line %h is not resident", line));
    bank = env.location[line] / (int'(cfg.sets) * WAYS);
    way  = env.location[line] % WAYS;
  endfunction

  function automatic int empty_way(input int bank, input int set);
    for (int way = 0; way < WAYS; way++) begin
      if (env.way_at(env.way_index(bank, set, way)).state == WAY_INVALID) return way;
    end
    fail($sformatf("no empty way in bank %0d set %0d", bank, set));
    return 0;
  endfunction

  function automatic cm_laddr_t resident_line(input int set);
    loc_request request;
    request = env.send(0, REQ_READ_SHARED, fresh_line(set));
    return request.line;
  endfunction

  task automatic start_migration(input int slot, input cm_laddr_t line, input int source,
                                 input int way, input int destination, output bit taken);
    int waited;
    @(negedge clk_i);
    #1;
    mig_start_valid = 1'b1;
    mig_start.slot = cm_mig_slot_t'(slot);
    mig_start.line = line;
    mig_start.source = cm_bank_t'(source);
    mig_start.way = cm_way_t'(way);
    mig_start.destination = cm_bank_t'(destination);
    while (!mig_start_ready) begin
      @(negedge clk_i);
      #1;
    end
    @(posedge clk_i);
    #1;
    mig_start_valid = 1'b0;
    waited = 0;
    while (mig_answers.size() == 0) begin
      @(negedge clk_i);
      waited++;
      if (waited > 100) fail("no answer to a migration start");
    end
    if (mig_answers[0][1:0] != 2'(slot)) begin
      fail($sformatf("start answer %b for slot %0d", mig_answers[0], slot));
    end
    taken = mig_answers[0][2];
    void'(mig_answers.pop_front());
  endtask

  task automatic wait_commands(input int count);
    int waited;
    waited = 0;
    while (env.mig_seen.size() < count) begin
      @(negedge clk_i);
      waited++;
      if (waited > 300) begin
        fail($sformatf("%0d of %0d migration commands sent", env.mig_seen.size(), count));
      end
    end
  endtask

  function automatic void expect_command(input int index, input cm_op_e op, input int bank,
                                         input cm_laddr_t line, input int way, input int slot);
    cm_hdr_t hdr;
    hdr = env.mig_seen[index];
    if (hdr.op != op || int'(hdr.bank) != bank || hdr.addr != line || int'(hdr.mshr) != slot ||
        (op != OP_LOCK_VICTIM && int'(hdr.way) != way)) begin
      fail($sformatf("migration command %0d is %s bank %0d line %h way %0d slot %0d, expected %s bank %0d line %h way %0d slot %0d",
                     index, hdr.op.name(), hdr.bank, hdr.addr, hdr.way, hdr.mshr, op.name(), bank,
                     line, way, slot));
    end
  endfunction

  task automatic bank_answer(input cm_op_e op, input int bank, input cm_laddr_t line,
                             input int way, input int slot, input bit valid_line);
    cm_hdr_t hdr;
    @(negedge clk_i);
    hdr = env.response(op, bank, line);
    hdr.way = cm_way_t'(way);
    hdr.mshr = cm_mshr_t'(slot);
    hdr.valid_line = valid_line;
    void'(env.push_response(cfg.target_of(bank, line), hdr, 1));
  endtask

  task automatic report_locked(input int slot, input bit source_locked,
                               input bit victim_locked = 1'b1);
    @(negedge clk_i);
    mig_locked_valid = 1'b1;
    mig_locked_slot = cm_mig_slot_t'(slot);
    mig_locked_source = source_locked;
    mig_locked_victim = victim_locked;
    @(negedge clk_i);
    mig_locked_valid = 1'b0;
  endtask

  task automatic wait_done(input int slot, input bit committed);
    int waited;
    waited = 0;
    while (mig_dones.size() == 0) begin
      @(negedge clk_i);
      waited++;
      if (waited > 300) fail("migration slot never done");
    end
    if (mig_dones[0] != {committed, 2'(slot)}) begin
      fail($sformatf("done %b, expected slot %0d committed %0b", mig_dones[0], slot, committed));
    end
    void'(mig_dones.pop_front());
  endtask

  function automatic void fill_buffer(input int slot, input cm_mig_line_e which,
                                      input cm_laddr_t line, input int way, input bit valid_line);
    mig_lock_fields[slot][which] = '{addr: line, way: cm_way_t'(way), valid_line: valid_line,
                                     state: cm_mesi_e'(env.random(0, 3)),
                                     sharers: cm_sharers_t'(env.random_tag()),
                                     dirty: env.chance(50)};
    for (int beat = 0; beat < BEATS; beat++) begin
      mig_data[slot][which][beat] = {4{env.random_tag()}};
    end
  endfunction

  // an Install carries the buffered fields and data, beat 0 first, poison from the beat
  function automatic void expect_install(input int slot, input cm_mig_line_e which,
                                         input int bank, input int way);
    for (int beat = 0; beat < BEATS; beat++) begin
      cm_flit_t flit;
      if (mig_installs.size() == 0) fail("Install flit missing");
      flit = mig_installs.pop_front();
      if (flit.hdr.addr != mig_lock_fields[slot][which].addr || int'(flit.hdr.bank) != bank ||
          int'(flit.hdr.way) != way || flit.hdr.beat != beat[0] ||
          flit.hdr.poison != beat[0] || flit.data != mig_data[slot][which][beat] ||
          flit.hdr.state != mig_lock_fields[slot][which].state ||
          flit.hdr.sharers != mig_lock_fields[slot][which].sharers ||
          flit.hdr.dirty != mig_lock_fields[slot][which].dirty) begin
        fail($sformatf("Install beat %0d of slot %0d line %0d differs from the buffer", beat, slot,
                       which));
      end
    end
  endfunction

  function automatic void move_in_model(input cm_laddr_t line, input int bank, input int set,
                                        input int way);
    loc_way slot;
    slot = env.way_at(env.way_index(bank, set, way));
    slot.state = WAY_VALID;
    slot.line = line;
    env.location[line] = env.way_index(bank, set, way);
  endfunction

  task automatic expect_forward(input cm_laddr_t line, input int bank, input int way);
    loc_request request;
    request = env.send(1 % NUM_CORES, REQ_READ_SHARED, line);
    wait_quiet(3000);
    expect_outcome(request, "forward");
    if (request.forward_bank != bank || request.forward_way != way) begin
      fail($sformatf("line %h forwarded to bank %0d way %0d, expected bank %0d way %0d", line,
                     request.forward_bank, request.forward_way, bank, way));
    end
  endtask

  // one migration from lock to commit or cancellation
  typedef enum int {
    MIGRATE_MOVE,
    MIGRATE_SWAP,
    MIGRATE_CANCEL,
    MIGRATE_NACK,
    MIGRATE_VICTIM_NACK,
    MIGRATE_PARITY
  } migrate_case_e;

  task automatic migrate(input migrate_case_e kind, input int slot);
    cm_laddr_t  moving;
    cm_laddr_t  victim;
    loc_request demand;
    bit         taken;
    bit         victim_valid;
    bit         commit;
    bit         victim_nack;
    int         evictions;
    int         waited;
    int         source;
    int         source_way;
    int         destination;
    int         destination_way;
    int         set;
    set = env.random(0, int'(cfg.sets) - 1);
    moving = resident_line(set);
    wait_quiet(3000);
    place_of(moving, source, source_way);
    destination = (source + 1) % int'(cfg.banks);
    victim_valid = kind == MIGRATE_SWAP;
    victim_nack = kind == MIGRATE_VICTIM_NACK;
    if (victim_valid) begin
      // a line whose static bank is the destination, in the same set
      int tries;
      tries = 0;
      do begin
        victim = fresh_line(set);
        tries++;
        if (tries > 5000) fail("no victim line for the destination bank");
      end while (cfg.static_bank_of(victim) != destination);
      void'(env.send(2 % NUM_CORES, REQ_READ_SHARED, victim));
      wait_quiet(3000);
      place_of(victim, destination, destination_way);
    end else begin
      victim = moving;
      destination_way = empty_way(destination, set);
    end
    env.mig_seen.delete();
    mig_installs.delete();
    mig_cancelled = '0;

    start_migration(slot, moving, source, source_way, destination, taken);
    if (!taken) fail($sformatf("start of resident line %h refused", moving));
    wait_commands(2);
    expect_command(0, OP_LOCK, source, moving, source_way, slot);
    expect_command(1, OP_LOCK_VICTIM, destination, moving, 0, slot);

    if (kind == MIGRATE_CANCEL) begin
      demand = env.send(3 % NUM_CORES, REQ_READ_UNIQUE, moving);
      while (mig_cancelled[slot] == 1'b0) begin
        @(negedge clk_i);
        if (demand.outcome != "") fail("demand request left before the migration ended");
      end
    end

    // a tag parity report of the moving line cancels the migration, and the eviction follows it
    evictions = env.scoreboard.parity_evictions;
    if (kind == MIGRATE_PARITY) begin
      env.corrupt(moving, 1'b1);
      waited = 0;
      while (mig_cancelled[slot] == 1'b0) begin
        @(negedge clk_i);
        waited++;
        if (waited > 300) fail("parity report of a migrating line did not cancel the migration");
      end
    end

    // Z answers a LockVictim that finds no way with a Nack, so no victim report comes
    if (!victim_nack) begin
      bank_answer(OP_VICTIM, destination, victim, destination_way, slot, victim_valid);
    end
    fill_buffer(slot, LINE_MOVING, moving, source_way, 1'b1);
    fill_buffer(slot, LINE_VICTIM, victim, destination_way, victim_valid);
    wait_cycles(10);
    if (env.mig_seen.size() != 2) fail("migration command before both lock answers");
    if (kind == MIGRATE_PARITY && env.scoreboard.parity_evictions != evictions) begin
      fail("parity eviction of a locked line");
    end
    report_locked(slot, kind != MIGRATE_NACK, !victim_nack);

    commit = kind == MIGRATE_MOVE || kind == MIGRATE_SWAP;
    if (commit) begin
      wait_commands(victim_valid ? 6 : 5);
      expect_command(2, OP_INSTALL, destination, moving, destination_way, slot);
      expect_command(3, OP_INSTALL, destination, moving, destination_way, slot);
      expect_install(slot, LINE_MOVING, destination, destination_way);
      if (victim_valid) begin
        expect_command(4, OP_INSTALL, source, victim, source_way, slot);
        expect_install(slot, LINE_VICTIM, source, source_way);
      end else begin
        expect_command(4, OP_RELEASE, source, moving, source_way, slot);
        env.way_at(env.way_index(source, set, source_way)).state = WAY_INVALID;
      end
      move_in_model(moving, destination, set, destination_way);
      if (victim_valid) move_in_model(victim, source, set, source_way);
      bank_answer(OP_CMD_DONE, destination, moving, destination_way, slot, 1'b0);
      bank_answer(OP_CMD_DONE, source, victim_valid ? victim : moving, source_way, slot, 1'b0);
    end else if (victim_nack) begin
      wait_commands(3);
      expect_command(2, OP_UNLOCK, source, moving, source_way, slot);
      bank_answer(OP_CMD_DONE, source, moving, source_way, slot, 1'b0);
    end else begin
      wait_commands(kind == MIGRATE_NACK ? 3 : 4);
      expect_command(2, OP_UNLOCK, destination, victim, destination_way, slot);
      bank_answer(OP_CMD_DONE, destination, victim, destination_way, slot, 1'b0);
      if (kind != MIGRATE_NACK) begin
        expect_command(3, OP_UNLOCK, source, moving, source_way, slot);
        bank_answer(OP_CMD_DONE, source, moving, source_way, slot, 1'b0);
      end
    end
    wait_done(slot, commit);
    wait_cycles(10);
    if (mig_cancelled[slot] == commit) begin
      fail($sformatf("migration that %s reported %s cancellation",
                     commit ? "committed" : "ended without a commit", commit ? "a" : "no"));
    end
    if (env.mig_seen.size() != (commit ? (victim_valid ? 6 : 5) :
                                (kind == MIGRATE_NACK || victim_nack) ? 3 : 4))
      fail("extra migration command");
    if (kind == MIGRATE_PARITY) begin
      wait_quiet(3000);
      if (env.scoreboard.parity_evictions != evictions + 1) begin
        fail("parity report of a cancelled migration did not evict the line");
      end
    end

    if (kind == MIGRATE_CANCEL) begin
      wait_quiet(3000);
      expect_outcome(demand, "forward");
      if (demand.forward_bank != source || demand.forward_way != source_way)
        fail("request after a cancelled migration not sent to the line's own way");
    end else if (commit) begin
      expect_forward(moving, destination, destination_way);
      if (victim_valid) expect_forward(victim, source, source_way);
    end
    wait_quiet(3000);
  endtask

  // One slot ends after its commit while another ends on two Nacks. The done port names one slot
  // a cycle, so both must be answered whatever the offset between the two ends.
  task automatic end_together(input int offset);
    cm_laddr_t first;
    cm_laddr_t second;
    bit        taken;
    int        first_source;
    int        first_way;
    int        first_destination;
    int        first_destination_way;
    int        second_source;
    int        second_way;
    int        set;
    int        dones;
    bit        seen         [2];
    set = env.random(0, int'(cfg.sets) - 1);
    first = resident_line(set);
    second = resident_line((set + 1) % int'(cfg.sets));
    wait_quiet(3000);
    place_of(first, first_source, first_way);
    place_of(second, second_source, second_way);
    first_destination = (first_source + 1) % int'(cfg.banks);
    first_destination_way = empty_way(first_destination, set);
    env.mig_seen.delete();
    mig_installs.delete();
    start_migration(0, first, first_source, first_way, first_destination, taken);
    if (!taken) fail("start of the first line refused");
    start_migration(1, second, second_source, second_way, (second_source + 1) % int'(cfg.banks),
                    taken);
    if (!taken) fail("start of the second line refused");
    wait_commands(4);
    bank_answer(OP_VICTIM, first_destination, first, first_destination_way, 0, 1'b0);
    fill_buffer(0, LINE_MOVING, first, first_way, 1'b1);
    fill_buffer(0, LINE_VICTIM, first, first_destination_way, 1'b0);
    report_locked(0, 1'b1, 1'b1);
    wait_commands(7);
    bank_answer(OP_CMD_DONE, first_destination, first, first_destination_way, 0, 1'b0);
    fork
      bank_answer(OP_CMD_DONE, first_source, first, first_way, 0, 1'b0);
      begin
        repeat (offset) @(negedge clk_i);
        report_locked(1, 1'b0, 1'b0);
      end
    join
    dones = 0;
    seen = '{default: 1'b0};
    wait_cycles(20);
    while (mig_dones.size() != 0) begin
      int done;
      done = mig_dones.pop_front();
      if (done[1:0] > 1 || seen[done[1:0]] || done[2] != (done[1:0] == 0)) begin
        fail($sformatf("done %b when slots 0 and 1 end together", done));
      end
      seen[done[1:0]] = 1'b1;
      dones++;
    end
    if (dones != 2) fail($sformatf("%0d of two slots done at offset %0d", dones, offset));
    env.way_at(env.way_index(first_source, set, first_way)).state = WAY_INVALID;
    move_in_model(first, first_destination, set, first_destination_way);
    wait_quiet(3000);
  endtask

  task automatic directed_migration();
    bit        taken;
    cm_laddr_t line;
    int        bank;
    int        way;
    // refusals: an absent line, and a resident line named at the wrong way
    start_migration(1, fresh_line(2), 0, 0, int'(cfg.banks) - 1, taken);
    if (taken) fail("start of an absent line taken");
    line = resident_line(3);
    wait_quiet(3000);
    place_of(line, bank, way);
    start_migration(2, line, bank, (way + 1) % WAYS, (bank + 1) % int'(cfg.banks), taken);
    if (taken) fail("start at the wrong way taken");
    if (env.mig_seen.size() != 0) fail("command sent for a refused start");
    migrate(MIGRATE_MOVE, 0);
    migrate(MIGRATE_SWAP, 1);
    migrate(MIGRATE_CANCEL, 2);
    migrate(MIGRATE_NACK, 3);
    migrate(MIGRATE_SWAP, 0);
    migrate(MIGRATE_VICTIM_NACK, 1);
    migrate(MIGRATE_PARITY, 2);
    for (int offset = 0; offset < 6; offset++) end_together(offset);
    $display(
        "[%s] migrations: move, swap, cancelled by a request, Nack from each bank, parity report, two refusals and slots ending together",
        NAME);
  endtask

  // A maintenance operation behind the victim choice of a miss register waits until the register
  // is freed. The report ends the choice first, and FillSent then frees the register. A new miss
  // of the same bank and set takes the lowest free register, which is the same one, and its
  // Allocate can make a new choice pending before the operation replays, which then stays on the
  // tag it waited on. The new miss must enter the lookup in the cycle before the register is
  // freed, so FillSent is let go at a delay swept after the new miss reaches the locator.
  localparam int MAINT_FILL_HOLD = 5000;

  int unsigned cover_maint_queued;
  int unsigned cover_retaken_stay;

  always @(posedge clk_i) begin
    if (rst_n && init_done) begin
      if (dut.u_lookup.conflict_enqueue_o && dut.u_lookup.s2_maint) cover_maint_queued++;
      if (dut.u_conflict.stay_i && dut.u_conflict.stay_wait_i.kind != WAIT_MSHR_FREE &&
          dut.u_conflict.stay_wait_i == dut.u_conflict.wait_q[dut.u_conflict.result_index_i]) begin
        cover_retaken_stay++;
      end
    end
  end

  // the held fill data arrives now, and FillSent follows in this cycle
  function automatic void fill_now(input loc_alloc alloc);
    loc_timer kept[$];
    foreach (env.timers[index]) begin
      if (env.timers[index].kind != TIMER_FILL_ARRIVE || env.timers[index].alloc != alloc) begin
        kept.push_back(env.timers[index]);
      end
    end
    if (kept.size() != env.timers.size() - 1) fail("no held fill");
    env.timers = kept;
    alloc.fill_arrived = 1'b1;
    env.fill_sent_queue.push_back(alloc);
    env.fill_sent_due.push_back(env.now);
  endfunction

  task automatic directed_maint_retaken();
    int unsigned reached;
    string       timing;
    reached = cover_retaken_stay;
    timing = "";
    env.ready_percent = 100;
    for (int delay = 0; delay <= 8; delay++) begin
      cm_laddr_t   lines   [$];
      loc_alloc    first;
      loc_alloc    second;
      loc_request  request;
      int unsigned queued;
      int unsigned stays;
      int          commands;
      int          dones;
      crowded_lines(3, (60 + delay) % int'(cfg.sets), lines);
      void'(env.send(0, REQ_READ_SHARED, lines[0]));
      wait_quiet(3000);
      env.hold_report_for[lines[1]] = 1'b1;
      env.fill_delay_for[lines[1]] = MAINT_FILL_HOLD;
      void'(env.send(1, REQ_READ_SHARED, lines[1]));
      wait_alloc(lines[1], first);
      while (first.read_at < 0) @(negedge clk_i);
      env.fill_delay_for.delete(lines[1]);
      queued = cover_maint_queued;
      stays = cover_retaken_stay;
      commands = env.maint_commands;
      dones = env.maint_dones;
      env.maint_send(MAINT_CLEAN, lines[0]);
      wait_cycles(40);
      if (cover_maint_queued != queued + 1) fail("clean did not wait for the victim choice");
      if (env.maint_commands != commands) fail("clean sent while a victim choice was pending");
      first.hold_report = 1'b0;
      env.hold_report_for.delete(lines[1]);
      wait_cycles(40);
      if (first.victim_delivered_at < 0) fail("victim report not delivered");
      if (env.maint_commands != commands) fail("clean sent before its miss register was freed");
      // the second report is held so that the second miss is still live when it is looked up
      env.hold_report_for[lines[2]] = 1'b1;
      request = env.send(2, REQ_READ_SHARED, lines[2]);
      while (request.delivered_at < 0) @(negedge clk_i);
      wait_cycles(delay);
      fill_now(first);
      wait_alloc(lines[2], second);
      second.hold_report = 1'b0;
      env.hold_report_for.delete(lines[2]);
      wait_quiet(3000);
      expect_outcome(request, "allocate");
      if (env.maint_commands != commands + 1 || env.maint_dones != dones + 1) begin
        fail("clean not done once");
      end
      if (cover_retaken_stay != stays && (second.mshr != first.mshr ||
                                          env.maint_command_at <= second.victim_delivered_at)) begin
        fail("clean sent before the victim report of the miss that took the register again");
      end
      timing = {timing, $sformatf(" [%0d: registers %0d %0d, Allocate %0d, clean %0d]", delay,
                                  first.mshr, second.mshr, second.allocate_at,
                                  env.maint_command_at)};
    end
    env.ready_percent = 75;
    $display("[%s] replays that stayed on a register taken again: %0d", NAME,
             cover_retaken_stay - reached);
    if (cover_retaken_stay == reached) fail({"no replay stayed on a register taken again:", timing});
  endtask

  task automatic random_phase(input int cycles);
    env.invalid_first_percent = 50;
    env.generate_on = 1'b1;
    env.parity_injection = 1'b1;
    env.foreign_fill_sent = 1'b1;
    wait_cycles(cycles);
    env.generate_on = 1'b0;
    env.parity_injection = 1'b0;
    wait_quiet(20000);
    env.invalid_first_percent = 100;
  endtask

  task automatic report();
    $display("[%s] forwards %0d allocations %0d stale acks %0d retries %0d parity evictions %0d",
             NAME, env.scoreboard.forwards, env.scoreboard.allocations, env.scoreboard.acks,
             env.scoreboard.retries, env.scoreboard.parity_evictions);
    $display("[%s] parity repairs %0d, of them of a way already sound %0d, clean evictions %0d",
             NAME, env.scoreboard.parity_repairs, env.scoreboard.sound_repairs,
             env.scoreboard.parity_clean_evictions);
    $display(
        "[%s] requests behind another of their line %0d, peak live miss registers %0d, victims %0d valid %0d",
        NAME, env.scoreboard.ordered_behind, env.scoreboard.live_peak, env.victims,
        env.valid_victims);
    $display(
        "[%s] fastest forward %0d cycles and MEM_READ %0d cycles after the request cycle on the port",
        NAME, env.scoreboard.forward_latency, env.scoreboard.read_latency);
    $display(
        "[%s] pipeline: held %0d, read blocked by a write %0d, behind an allocation %0d, joined a queue %0d, replay waits again %0d, waits for a register %0d, victim report in the compare cycle %0d",
        NAME, cover_held, cover_write_block, cover_ahead_alloc, cover_join, cover_stay,
        cover_pool_wait, cover_victim_event);
    $display("[%s] tag array reads checked %0d, with a write to the same set in the compare cycle %0d",
             NAME, table_checks, table_write_checks);
    $display("[%s] held parity reports taken while every hold was full %0d", NAME,
             cover_full_holds);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    resets = 0;
    done_o = 1'b0;
    running = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    tx_ready = '0;
    mig_start_valid = 1'b0;
    mig_start = '0;
    mig_locked_valid = 1'b0;
    mig_locked_slot = '0;
    mig_locked_source = 1'b0;
    mig_locked_victim = 1'b0;
    mig_cancelled = '0;
    rx_valid = 1'b0;
    rx_flit = '0;
    fill_sent = '0;
    wb_credit = '0;

    // the directed cases choose lines by their static bank
    placement_static = 1'b1;
    start(1'b0);
    directed_basic();
    directed_burst();
    directed_same_set();
    directed_victim_line();
    directed_victim_compare();
    directed_fill_sent();
    directed_exhaust();
    directed_issue_under_stream();
    directed_parity();
    directed_parity_holds();
    directed_migration();
    directed_maint_retaken();
    report();

    random_phase(int'(RANDOM_CYCLES));

    // local placement, the reset value of the register
    set_placement(1'b0);
    directed_basic();
    directed_burst();
    directed_local();
    env.ready_percent   = 30;
    env.process_percent = 30;
    env.max_outstanding = 8;
    random_phase(int'(RANDOM_CYCLES) / 2);
    report();

    // reset in the middle of traffic, then traffic again from a clean locator, with the policy
    // changed under traffic
    env.generate_on = 1'b1;
    wait_cycles(int'(RANDOM_CYCLES) / 4 + env.random(0, 50));
    start(1'b1);
    env.generate_on = 1'b1;
    wait_cycles(int'(RANDOM_CYCLES) / 4);
    set_placement(1'b1);
    random_phase(int'(RANDOM_CYCLES) / 4);
    directed_copy_parity();
    report();

    done_o = 1'b1;
  end

endmodule
