// Adapters, banks and memory around one locator
class loc_env;
  loc_config       cfg;
  loc_scoreboard   scoreboard;
  longint          now;

  // bank contents
  loc_way          ways[int];
  int              location                [cm_laddr_t];
  loc_message      commands[int]                        [         $];
  loc_message      responses[int]                       [         $];
  loc_timer        timers                  [         $];
  loc_alloc        allocs                  [         $];
  cm_hdr_t         report_header[int];
  cm_laddr_t       force_victim[int];
  int              victim_delay_max;
  int              memory_delay_max;
  int              invalid_first_percent;
  int              process_percent;
  int              ready_percent;
  int              dirty_percent;
  int              parity_dirty_percent;
  int              parity_delay_min;
  int              parity_delay_max;
  bit              hold_report_for         [cm_laddr_t];
  bit              hold_done_for           [cm_laddr_t];
  int              fill_delay_for          [cm_laddr_t];
  bit              corrupt_at_install      [cm_laddr_t];
  int              victims;
  int              valid_victims;

  // migration commands in the order the locator sent them
  cm_hdr_t         mig_seen                [         $];

  // memory interface sidebands
  loc_alloc        fill_sent_queue         [         $];
  longint          fill_sent_due           [         $];
  longint          wb_return_due           [         $];
  bit              foreign_fill_sent;

  // adapters
  loc_request      send_queue[int]                      [         $];
  int              credits[int];
  bit              txn_busy[int][int];
  int              line_busy[int]                       [cm_laddr_t];
  int              outstanding[int];
  cm_laddr_t       pool                    [         $];
  int              next_id;
  bit              generate_on;
  int              max_outstanding;
  int              request_percent;
  int              writeback_percent;
  bit              first_access_pending;
  bit              requests_first;
  bit              parity_injection;
  int              corrupt_ways;

  // way location of the one report of each bank target whose eviction or repair has not ended
  int              report_outstanding[int];

  // locator copy parity check
  bit              trace;
  longint unsigned rng_state;
  bit              fatal_expected;
  cm_laddr_t       fatal_addr;
  int              fatal_seen;

  function new(loc_config cfg);
    this.cfg = cfg;
    begin
      string traced;
      trace = $value$plusargs("trace=%s", traced) && traced == cfg.name;
    end
    scoreboard = new(cfg, this);
    victim_delay_max = 20;
    memory_delay_max = 40;
    invalid_first_percent = 50;
    process_percent = 70;
    ready_percent = 75;
    dirty_percent = 40;
    parity_dirty_percent = 40;
    parity_delay_min = 2;
    parity_delay_max = 25;
    max_outstanding = 4;
    request_percent = 30;
    writeback_percent = 20;
    for (int core = 0; core < int'(cfg.num_cores); core++) begin
      credits[core] = LOC_REQ_CREDITS;
      outstanding[core] = 0;
    end
  endfunction

  function void fail(string message);
    scoreboard.fail(message);
  endfunction

  // xorshift64*, so that +seed alone decides a run
  function void seed(int unsigned value);
    rng_state = {32'h9e3779b9, value} ^ 64'h5851f42d4c957f2d;
    void'(random_tag());
  endfunction

  function longint unsigned random_tag();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545f4914f6cdd1d;
  endfunction

  function int random(int low, int high);
    return low + int'(random_tag() % (longint'(high) - longint'(low) + 1));
  endfunction

  function bit chance(int percent);
    return random(0, 99) < percent;
  endfunction

  function int way_index(int bank, int set, int way);
    return (bank * int'(cfg.sets) + set) * WAYS + way;
  endfunction

  function loc_way way_at(int index);
    if (!ways.exists(index)) ways[index] = new();
    return ways[index];
  endfunction

  function bit absent(cm_laddr_t line);
    return !location.exists(line);
  endfunction

  function void go_absent(cm_laddr_t line);
    location.delete(line);
    scoreboard.line_absent(line);
  endfunction

  function cm_hdr_t response(cm_op_e op, int bank, cm_laddr_t addr);
    cm_hdr_t hdr;
    hdr = '0;
    hdr.cls = CLASS_RSP;
    hdr.dst = ep_locator(cm_bankset_t'(cfg.bankset));
    hdr.src = cfg.bank_ep(bank);
    hdr.op = op;
    hdr.addr = addr;
    hdr.bank = cm_bank_t'(bank);
    hdr.last = 1'b1;
    return hdr;
  endfunction

  function loc_message push_response(int target, cm_hdr_t hdr, int delay);
    loc_message message;
    message = new(hdr, now + longint'(delay));
    responses[target].push_back(message);
    return message;
  endfunction

  function void add_timer(loc_timer timer);
    timers.push_back(timer);
  endfunction

  // lines of this bankset: a group that shares one bank and set, so that victims are forced,
  // and lines spread over a few sets
  function void build_pool(int crowded, int spread);
    int        set;
    int        bank;
    cm_laddr_t line;
    int        guard;
    pool.delete();
    set   = random(0, int'(cfg.sets) - 1);
    line  = cfg.make_line(random_tag(), set);
    bank  = cfg.static_bank_of(line);
    guard = 0;
    while (pool.size() < crowded && guard < 100000) begin
      line = cfg.make_line(random_tag(), set);
      guard++;
      if (cfg.static_bank_of(line) == bank && !in_pool(line)) pool.push_back(line);
    end
    while (pool.size() < crowded + spread) begin
      line = cfg.make_line(random_tag(), random(0, 3));
      if (!in_pool(line)) pool.push_back(line);
    end
  endfunction

  function bit in_pool(cm_laddr_t line);
    foreach (pool[index]) if (pool[index] == line) return 1'b1;
    return 1'b0;
  endfunction

  // adapters
  function loc_request send(int core, cm_req_e req, cm_laddr_t line);
    loc_request request;
    int         txn;
    txn = -1;
    for (int candidate = 0; candidate < ROB_DEPTH && txn < 0; candidate++) begin
      if (!txn_busy[core].exists(candidate) || !txn_busy[core][candidate]) txn = candidate;
    end
    if (txn < 0) fail("adapter out of transaction ids");
    if (line_busy[core].exists(line) && line_busy[core][line] != 0) begin
      fail($sformatf("test sends a second request of core %0d to line %h", core, line));
    end
    request = new(next_id, core, cm_txn_t'(txn), req, line);
    next_id++;
    request.ready_at = now;
    txn_busy[core][txn] = 1'b1;
    line_busy[core][line] = 1;
    outstanding[core]++;
    scoreboard.requests[request.id] = request;
    scoreboard.active[core*ROB_DEPTH+txn] = request;
    send_queue[core].push_back(request);
    return request;
  endfunction

  function void complete(loc_request request);
    if (request.done) fail($sformatf("request %0d completed twice", request.id));
    request.done = 1'b1;
    scoreboard.active.delete(request.core * ROB_DEPTH + int'(request.txn));
    txn_busy[request.core][int'(request.txn)] = 1'b0;
    line_busy[request.core][request.line] = 0;
    outstanding[request.core]--;
  endfunction

  function void generate_requests();
    int        core;
    cm_laddr_t line;
    cm_req_e   req;
    int        pick;
    if (!generate_on) return;
    for (core = 0; core < int'(cfg.num_cores); core++) begin
      if (outstanding[core] >= max_outstanding || !chance(request_percent)) continue;
      line = pool[random(0, pool.size()-1)];
      if (line_busy[core].exists(line) && line_busy[core][line] != 0) continue;
      pick = random(0, 99);
      if (pick < writeback_percent / 2) req = REQ_WRITEBACK;
      else if (pick < writeback_percent) req = REQ_EVICT;
      else if (pick < 60) req = REQ_READ_SHARED;
      else if (pick < 85) req = REQ_READ_UNIQUE;
      else req = REQ_UPGRADE;
      void'(send(core, req, line));
    end
  endfunction

  function bit idle();
    foreach (outstanding[core]) if (outstanding[core] != 0) return 1'b0;
    foreach (commands[target]) if (commands[target].size() != 0) return 1'b0;
    foreach (responses[target]) if (responses[target].size() != 0) return 1'b0;
    return timers.size() == 0 && fill_sent_queue.size() == 0 && wb_return_due.size() == 0 &&
           allocs.size() == 0 && scoreboard.live.num() == 0 && maint_idle();
  endfunction

  // directed holds, applied once when the miss first shows up
  function void apply_knobs(loc_alloc alloc);
    if (alloc.got_allocate && alloc.got_read) return;
    alloc.hold_report = hold_report_for.exists(alloc.line);
    alloc.hold_done   = hold_done_for.exists(alloc.line);
  endfunction

  // flip the tag of a resident line, and report it as a bank would on its next access
  function void corrupt(cm_laddr_t line, bit report);
    loc_way slot;
    int     index;
    int     bank;
    int     target;
    index = location[line];
    slot  = way_at(index);
    if (slot.state != WAY_VALID || slot.corrupt) fail("corrupt a line that is not resident");
    slot.corrupt = 1'b1;
    corrupt_ways++;
    if (report) begin
      bank   = index / (int'(cfg.sets) * WAYS);
      target = cfg.target_of(bank, line);
      void'(send_parity_report(target, bank, cfg.set_of(line), index % WAYS, random(1, 3)));
    end
  endfunction

  // A bank holds one report from the detection of its way until the eviction or repair of that
  // way has ended, and detects no other way meanwhile. A way found in error while the report is
  // outstanding is reported on a later access.
  function bit send_parity_report(int target, int bank, int set, int way_number, int delay);
    cm_hdr_t hdr;
    if (report_outstanding.exists(target)) return 1'b0;
    report_outstanding[target] = way_index(bank, set, way_number);
    hdr = response(OP_PARITY_ERR, bank, cfg.make_line(random_tag(), set));
    hdr.way = cm_way_t'(way_number);
    void'(push_response(target, hdr, delay));
    return 1'b1;
  endfunction

  function void parity_way_ended(int target, int index);
    if (report_outstanding.exists(target) && report_outstanding[target] == index) begin
      report_outstanding.delete(target);
    end
  endfunction

  // a flipped tag in an empty way, reported the way a bank reports it
  function void report_empty_way(cm_laddr_t line);
    int     bank;
    int     set;
    loc_way slot;
    bank = cfg.static_bank_of(line);
    set  = cfg.set_of(line);
    for (int way_number = 0; way_number < WAYS; way_number++) begin
      slot = way_at(way_index(bank, set, way_number));
      if (slot.state == WAY_INVALID && !slot.corrupt) begin
        slot.corrupt = 1'b1;
        corrupt_ways++;
        if (!send_parity_report(cfg.target_of(bank, line), bank, set, way_number, 1)) begin
          fail("empty way corrupted while its bank has a report outstanding");
        end
        return;
      end
    end
    fail("no empty way to report");
  endfunction

  // locator transmit side
  function void take_flit(cm_hdr_t hdr, cm_class_e cls);
    loc_request request;
    loc_alloc   alloc;
    int         target;
    scoreboard.check_common(hdr, cls);
    if (trace)
      $display(
          "[%s] %0d tx %s addr %h core %0d txn %0d mshr %0d fill %0d bank %0d way %0d",
          cfg.name,
          now,
          hdr.op.name(),
          hdr.addr,
          hdr.core,
          hdr.txn,
          hdr.mshr,
          hdr.fill,
          hdr.bank,
          hdr.way
      );
    if (maint_flit(hdr)) return;
    case (hdr.op)
      OP_REQ_FWD: begin
        request = scoreboard.find(int'(hdr.core), hdr.txn);
        scoreboard.forward(hdr, request);
        target = scoreboard.command_target(hdr);
        begin
          loc_message message;
          message = new(hdr, now);
          message.request = request;
          commands[target].push_back(message);
        end
      end
      OP_ALLOCATE: begin
        request = scoreboard.find(int'(hdr.core), hdr.txn);
        alloc   = scoreboard.miss_message(hdr);
        apply_knobs(alloc);
        scoreboard.allocate(hdr, request, alloc);
        target = scoreboard.command_target(hdr);
        if (target != alloc.target) fail("Allocate to the wrong bank queue");
        begin
          loc_message message;
          message = new(hdr, now);
          message.alloc = alloc;
          commands[target].push_back(message);
        end
        if (!alloc.got_read) allocs.push_back(alloc);
      end
      OP_MEM_READ: begin
        alloc = scoreboard.miss_message(hdr);
        scoreboard.mem_read(hdr, alloc);
        alloc.read_at = now;
        alloc.forwards_at_read = scoreboard.forwards;
        apply_knobs(alloc);
        if (!alloc.got_allocate) allocs.push_back(alloc);
        begin
          loc_timer timer;
          int       delay;
          delay = fill_delay_for.exists(alloc.line) ? fill_delay_for[alloc.line] :
              random(0, memory_delay_max);
          timer = new(now + longint'(delay), TIMER_FILL_ARRIVE);
          timer.alloc = alloc;
          add_timer(timer);
        end
      end
      OP_PARITY_EVICT: begin
        target = scoreboard.command_target(hdr);
        begin
          loc_message message;
          message = new(hdr, now);
          commands[target].push_back(message);
        end
        if (!hdr.valid_line) begin
          scoreboard.parity_repairs++;
        end else begin
          scoreboard.parity_evictions++;
          // the eviction holds a write-back credit whether or not the line turns out dirty
          scoreboard.wb_outstanding++;
          if (scoreboard.wb_outstanding > int'(cfg.wb_share)) fail("write-back share overrun");
        end
      end
      OP_LOCK, OP_LOCK_VICTIM, OP_INSTALL, OP_RELEASE, OP_UNLOCK: begin
        mig_seen.push_back(hdr);
        // the second flit of an Install belongs to the command of the first
        if (!hdr.beat) begin
          loc_message message;
          target  = scoreboard.command_target(hdr);
          message = new(hdr, now);
          commands[target].push_back(message);
        end
      end
      OP_RSP_ACK: begin
        request = scoreboard.find(int'(hdr.core), hdr.txn);
        scoreboard.ack(hdr, request);
        complete(request);
      end
      OP_CREDIT: begin
        if (hdr.credit != CREDIT_LOC_REQ || int'(hdr.core) >= int'(cfg.num_cores) ||
            hdr.dst != ep_core(
                hdr.core
            )) begin
          fail("malformed request credit");
        end
        credits[int'(hdr.core)]++;
        if (credits[int'(hdr.core)] > LOC_REQ_CREDITS) fail("request credit returned twice");
      end
      default: fail($sformatf("unexpected %s from the locator", hdr.op.name()));
    endcase
  endfunction

  // banks work through their command queues
  function void run_banks();
    foreach (commands[target]) begin
      loc_message message;
      if (commands[target].size() == 0 || !chance(process_percent)) continue;
      message = commands[target][0];
      case (message.hdr.op)
        OP_REQ_FWD: bank_forward(message);
        OP_ALLOCATE: if (!bank_allocate(message.alloc)) continue;
        OP_MAINT_WAY: bank_maint(message.hdr);
        // the migration tests answer these themselves
        OP_LOCK, OP_LOCK_VICTIM, OP_INSTALL, OP_RELEASE, OP_UNLOCK: begin
        end
        default: bank_parity_evict(message.hdr);
      endcase
      void'(commands[target].pop_front());
      begin
        cm_hdr_t hdr;
        hdr = response(OP_CREDIT, int'(message.hdr.bank), message.hdr.addr);
        hdr.credit = CREDIT_BANK_CMD;
        void'(push_response(target, hdr, random(1, 4)));
      end
    end
  endfunction

  function void retry(loc_request request, int target, int bank, int way_number, bit report);
    loc_timer timer;
    scoreboard.retries++;
    timer = new(now + longint'(random(1, 10)), TIMER_RETRY);
    timer.request = request;
    add_timer(timer);
    if (report) begin
      void'(send_parity_report(target, bank, cfg.set_of(request.line), way_number, random(1, 3)));
    end
  endfunction

  // A forwarded request is served, held behind the allocation of its way, or answered with
  // Retry. Retry is legal only if the locator could not yet know that the line left the way.
  function void bank_forward(loc_message message);
    loc_request request;
    loc_way     slot;
    int         bank;
    int         way_number;
    int         target;
    request = message.request;
    bank = int'(message.hdr.bank);
    way_number = int'(message.hdr.way);
    target = cfg.target_of(bank, request.line);
    slot = way_at(way_index(bank, cfg.set_of(request.line), way_number));
    if (slot.state == WAY_VALID && slot.line == request.line) begin
      if (slot.corrupt) retry(request, target, bank, way_number, 1'b1);
      else complete(request);
    end else if (slot.state == WAY_ALLOC && slot.line == request.line) begin
      slot.alloc.held.push_back(request);
    end else if (slot.evicting && slot.evict_line == request.line) begin
      if (slot.evict_alloc.victim_delivered_at >= 0 &&
          slot.evict_alloc.victim_delivered_at <= request.delivered_at) begin
        fail($sformatf(
             "forward of line %h after its victim report reached the locator", request.line));
      end
      retry(request, target, bank, way_number, 1'b0);
    end else begin
      // the line left this way as a victim, possibly a few generations ago
      loc_alloc evicted;
      evicted = null;
      foreach (slot.departed[index]) begin
        if (slot.departed[index].victim_line == request.line) evicted = slot.departed[index];
      end
      if (evicted == null) begin
        fail($sformatf(
             "forward of line %h to bank %0d way %0d, which holds %h in state %s",
             request.line,
             bank,
             way_number,
             slot.line,
             slot.state.name()
             ));
      end
      if (evicted.victim_delivered_at >= 0 && evicted.victim_delivered_at <= request.delivered_at) begin
        fail($sformatf("forward of line %h after it left the way", request.line));
      end
      retry(request, target, bank, way_number, 1'b0);
    end
  endfunction

  // victim choice: never a locked way, an invalid way first when the policy says so
  function bit bank_allocate(loc_alloc alloc);
    int      invalid[$];
    int      valid  [$];
    int      chosen;
    int      key;
    loc_way  slot;
    cm_hdr_t hdr;
    key = alloc.bank * int'(cfg.sets) + alloc.set;
    for (int way_number = 0; way_number < WAYS; way_number++) begin
      slot = way_at(way_index(alloc.bank, alloc.set, way_number));
      if (slot.state == WAY_INVALID && !slot.corrupt) invalid.push_back(way_number);
      else if (slot.state == WAY_VALID && !slot.corrupt) valid.push_back(way_number);
    end
    chosen = -1;
    if (force_victim.exists(key)) begin
      foreach (valid[index]) begin
        slot = way_at(way_index(alloc.bank, alloc.set, valid[index]));
        if (slot.line == force_victim[key]) chosen = valid[index];
      end
      if (chosen >= 0) force_victim.delete(key);
    end
    if (chosen < 0) begin
      if (invalid.size() != 0 && (valid.size() == 0 || chance(invalid_first_percent))) begin
        chosen = invalid[random(0, invalid.size()-1)];
      end else if (valid.size() != 0) begin
        chosen = valid[random(0, valid.size()-1)];
      end else begin
        return 1'b0;
      end
    end
    slot = way_at(way_index(alloc.bank, alloc.set, chosen));
    victims++;
    if (slot.state == WAY_VALID) valid_victims++;
    alloc.processed = 1'b1;
    alloc.way = chosen;
    alloc.victim_valid = (slot.state == WAY_VALID);
    hdr = response(OP_VICTIM, alloc.bank, cfg.make_line(random_tag(), alloc.set));
    if (alloc.victim_valid) begin
      alloc.victim_line = slot.line;
      slot.evicting = 1'b1;
      slot.evict_line = slot.line;
      slot.evict_alloc = alloc;
      hdr.addr = slot.line;
      // the bank's view of the victim, which decides whether a write-back can follow
      alloc.victim_dirty = chance(dirty_percent);
      alloc.victim_owned = chance(50);
      hdr.dirty = alloc.victim_dirty;
      if (alloc.victim_owned) hdr.state = alloc.victim_dirty && chance(50) ? MESI_M : MESI_E;
      else hdr.state = chance(50) ? MESI_S : MESI_I;
    end
    hdr.way = cm_way_t'(chosen);
    hdr.mshr = cm_mshr_t'(alloc.mshr);
    hdr.valid_line = alloc.victim_valid;
    slot.state = WAY_ALLOC;
    slot.line = alloc.line;
    slot.alloc = alloc;
    location[alloc.line] = way_index(alloc.bank, alloc.set, chosen);
    begin
      loc_timer timer;
      timer = new(now + longint'(random(1, 4)), TIMER_REPORT);
      timer.alloc = alloc;
      add_timer(timer);
      report_header[alloc.mshr] = hdr;
    end
    return 1'b1;
  endfunction

  function void send_report(loc_alloc alloc);
    loc_message message;
    message = push_response(alloc.target, report_header[alloc.mshr], 0);
    message.alloc = alloc;
    alloc.report_sent = 1'b1;
    if (alloc.victim_valid) begin
      loc_timer timer;
      timer = new(now + longint'(random(1, victim_delay_max)), TIMER_VICTIM_GONE);
      timer.alloc = alloc;
      add_timer(timer);
    end
  endfunction

  function void victim_gone(loc_alloc alloc);
    loc_way     slot;
    loc_message message;
    cm_hdr_t    hdr;
    bit         dirty;
    slot = way_at(way_index(alloc.bank, alloc.set, alloc.way));
    slot.evicting = 1'b0;
    slot.departed.push_back(alloc);
    if (slot.departed.size() > 8) void'(slot.departed.pop_front());
    go_absent(alloc.victim_line);
    // an owner may return dirty data, a victim that is clean and unowned never writes back
    dirty = alloc.victim_dirty || (alloc.victim_owned && chance(dirty_percent));
    hdr = response(OP_VICTIM_DONE, alloc.bank, alloc.victim_line);
    hdr.way = cm_way_t'(alloc.way);
    hdr.mshr = cm_mshr_t'(alloc.mshr);
    hdr.dirty = dirty;
    message = push_response(alloc.target, hdr, random(1, 3));
    message.alloc = alloc;
    alloc.done_sent = 1'b1;
    if (dirty) wb_return_due.push_back(now + longint'(random(2, 40)));
  endfunction

  function void bank_parity_evict(cm_hdr_t hdr);
    loc_way   slot;
    loc_timer timer;
    int       index;
    index = way_index(int'(hdr.bank), cfg.set_of(hdr.addr), int'(hdr.way));
    slot  = way_at(index);
    if (!hdr.valid_line) begin
      bank_parity_repair(hdr, index);
      return;
    end
    if (slot.state != WAY_VALID || slot.line != hdr.addr || !slot.corrupt) begin
      fail($sformatf(
           "parity eviction of line %h in bank %0d way %0d, which holds no flipped tag",
           hdr.addr,
           hdr.bank,
           hdr.way
           ));
    end
    slot.state = WAY_PARITY;
    timer = new(now + longint'(random(parity_delay_min, parity_delay_max)), TIMER_PARITY_DONE);
    timer.location = index;
    add_timer(timer);
  endfunction

  // The way is rewritten empty at once if it is still in error, and the answer carries no
  // write-back. A report held or queued behind an eviction of its way may be looked up after the
  // way was emptied or even filled again, and the bank leaves a sound way alone. A repair that
  // reaches a line in error would remove that line, so it fails.
  function void bank_parity_repair(cm_hdr_t hdr, int index);
    loc_way  slot;
    cm_hdr_t answer;
    int      bank;
    slot = way_at(index);
    bank = index / (int'(cfg.sets) * WAYS);
    if (slot.corrupt && slot.state != WAY_INVALID) begin
      fail($sformatf(
           "parity repair in bank %0d way %0d, which holds a line in error (state %s)",
           hdr.bank,
           hdr.way,
           slot.state.name()
           ));
    end
    if (slot.corrupt) begin
      slot.corrupt = 1'b0;
      corrupt_ways--;
    end else begin
      scoreboard.sound_repairs++;
    end
    parity_way_ended(cfg.target_of(bank, hdr.addr), index);
    answer = response(OP_CMD_DONE, bank, hdr.addr);
    answer.way = hdr.way;
    void'(push_response(cfg.target_of(bank, hdr.addr), answer, random(1, 3)));
  endfunction

  function void install(loc_alloc alloc);
    loc_way  slot;
    cm_hdr_t hdr;
    slot = way_at(way_index(alloc.bank, alloc.set, alloc.way));
    slot.state = WAY_VALID;
    slot.corrupt = 1'b0;
    slot.alloc = null;
    alloc.installed = 1'b1;
    if (corrupt_at_install.exists(alloc.line)) begin
      slot.corrupt = 1'b1;
      corrupt_ways++;
      corrupt_at_install.delete(alloc.line);
    end
    complete(alloc.owner);
    foreach (alloc.held[index]) complete(alloc.held[index]);
    hdr = response(OP_CREDIT, alloc.bank, alloc.line);
    hdr.credit = CREDIT_FILL;
    hdr.fill = cm_fill_t'(alloc.fill);
    void'(push_response(alloc.target, hdr, random(1, 6)));
  endfunction

  function void run_timers();
    loc_timer remaining[$];
    loc_timer due_now  [$];
    foreach (timers[index]) begin
      if (timers[index].due <= now) due_now.push_back(timers[index]);
      else remaining.push_back(timers[index]);
    end
    timers = remaining;
    foreach (due_now[index]) begin
      loc_timer timer;
      timer = due_now[index];
      case (timer.kind)
        TIMER_REPORT: begin
          if (timer.alloc.hold_report) add_timer(timer);
          else send_report(timer.alloc);
        end
        TIMER_VICTIM_GONE: begin
          if (timer.alloc.hold_done) add_timer(timer);
          else victim_gone(timer.alloc);
        end
        TIMER_FILL_ARRIVE: begin
          timer.alloc.fill_arrived = 1'b1;
          fill_sent_queue.push_back(timer.alloc);
          fill_sent_due.push_back(now + longint'(random(1, 2)));
        end
        TIMER_PARITY_DONE: begin
          loc_way     slot;
          loc_message message;
          cm_hdr_t    hdr;
          int         bank;
          slot = way_at(timer.location);
          bank = timer.location / (int'(cfg.sets) * WAYS);
          hdr = response(OP_CMD_DONE, bank, slot.line);
          hdr.way = cm_way_t'(timer.location % WAYS);
          slot.state = WAY_INVALID;
          slot.corrupt = 1'b0;
          corrupt_ways--;
          parity_way_ended(cfg.target_of(bank, slot.line), timer.location);
          go_absent(slot.line);
          // A dirty line or data returned by an L1 is written back, and its credit comes back on
          // the sideband. A clean line is not written, and the locator keeps the credit.
          hdr.dirty = chance(parity_dirty_percent);
          if (hdr.dirty) wb_return_due.push_back(now + longint'(random(2, 40)));
          message = push_response(cfg.target_of(bank, slot.line), hdr, random(1, 3));
          message.wb_home = !hdr.dirty;
        end
        default: begin
          send_queue[timer.request.core].push_back(timer.request);
          timer.request.ready_at = now;
        end
      endcase
    end
    // install once the fill data is in and the victim has left
    begin
      loc_alloc waiting[$];
      foreach (allocs[index]) begin
        loc_alloc alloc;
        alloc = allocs[index];
        if (alloc.got_allocate && alloc.fill_arrived && alloc.report_sent && alloc.victim_gone()) begin
          install(alloc);
        end else begin
          waiting.push_back(alloc);
        end
      end
      allocs = waiting;
    end
  endfunction

  // a flipped tag in a resident way, reported the way a bank reports it
  function void inject_parity();
    int     index;
    loc_way slot;
    int     bank;
    int     set;
    if (!parity_injection || corrupt_ways != 0 || location.num() == 0 || !chance(1)) return;
    foreach (location[line]) begin
      if (chance(20)) begin
        index = location[line];
        slot  = way_at(index);
        if (slot.state != WAY_VALID || slot.corrupt) continue;
        slot.corrupt = 1'b1;
        corrupt_ways++;
        bank = index / (int'(cfg.sets) * WAYS);
        set  = (index / WAYS) % int'(cfg.sets);
        void'(send_parity_report(cfg.target_of(bank, line), bank, set, index % WAYS, random(1, 3)));
        return;
      end
    end
  endfunction

  // locator receive side: one flit per cycle from any source whose class is ready
  function void deliver(logic [NUM_CLASSES-1:0] rx_ready, output logic rx_valid,
                        output cm_hdr_t rx_hdr);
    int         sources [$];
    int         pick;
    loc_message message;
    rx_valid = 1'b0;
    rx_hdr   = '0;
    if (maint_deliver(rx_ready, rx_valid, rx_hdr)) return;
    if (rx_ready[CLASS_REQ]) begin
      foreach (send_queue[core]) begin
        if (send_queue[core].size() != 0 && credits[core] > 0 &&
            send_queue[core][0].ready_at <= now) begin
          sources.push_back(core);
        end
      end
    end
    if (first_access_pending) begin
      if (sources.size() == 0 && rx_ready[CLASS_REQ]) fail("no request ready for the first cycle");
      if (sources.size() != 0) first_access_pending = 1'b0;
    end else if (rx_ready[CLASS_RSP] && !(requests_first && sources.size() != 0)) begin
      foreach (responses[target]) begin
        if (responses[target].size() != 0 && responses[target][0].due <= now) begin
          sources.push_back(1000 + target);
        end
      end
    end
    if (sources.size() == 0) return;
    pick = sources[random(0, sources.size()-1)];
    rx_valid = 1'b1;
    if (pick < 1000) begin
      loc_request request;
      request = send_queue[pick].pop_front();
      credits[pick]--;
      rx_hdr = '0;
      rx_hdr.cls = CLASS_REQ;
      rx_hdr.dst = ep_locator(cm_bankset_t'(cfg.bankset));
      rx_hdr.src = ep_core(cm_core_t'(request.core));
      rx_hdr.op = OP_REQ_FAR;
      rx_hdr.addr = request.line;
      rx_hdr.req = request.req;
      rx_hdr.core = cm_core_t'(request.core);
      rx_hdr.txn = request.txn;
      rx_hdr.last = 1'b1;
      scoreboard.request_delivered(request);
      if (trace)
        $display(
            "[%s] %0d rx REQ_FAR %s addr %h core %0d txn %0d id %0d",
            cfg.name,
            now,
            request.req.name(),
            request.line,
            request.core,
            request.txn,
            request.id
        );
      return;
    end
    message = responses[pick-1000].pop_front();
    rx_hdr  = message.hdr;
    if (trace)
      $display(
          "[%s] %0d rx %s addr %h mshr %0d way %0d bank %0d valid %0d dirty %0d credit %0d",
          cfg.name,
          now,
          rx_hdr.op.name(),
          rx_hdr.addr,
          rx_hdr.mshr,
          rx_hdr.way,
          rx_hdr.bank,
          rx_hdr.valid_line,
          rx_hdr.dirty,
          rx_hdr.credit
      );
    case (rx_hdr.op)
      OP_VICTIM: if (message.alloc != null) scoreboard.victim_delivered(message.alloc, rx_hdr);
      OP_VICTIM_DONE: scoreboard.victim_done_delivered(message.alloc, rx_hdr);
      OP_CMD_DONE: if (message.wb_home) scoreboard.parity_clean_delivered();
      OP_CREDIT: begin
        if (rx_hdr.credit == CREDIT_BANK_CMD) scoreboard.cmd_outstanding[pick-1000]--;
        else scoreboard.fill_in_use[pick-1000][int'(rx_hdr.fill)] = 1'b0;
      end
      default: begin
      end
    endcase
  endfunction

  function void sidebands(output cm_fill_sent_t fill_sent, output logic [1:0] wb_credit);
    int returned;
    longint kept[$];
    fill_sent = '0;
    if (fill_sent_queue.size() != 0 && fill_sent_due[0] <= now) begin
      loc_alloc alloc;
      alloc = fill_sent_queue.pop_front();
      void'(fill_sent_due.pop_front());
      fill_sent.valid = 1'b1;
      fill_sent.bankset = cm_bankset_t'(cfg.bankset);
      fill_sent.mshr = cm_mshr_t'(alloc.mshr);
      scoreboard.fill_sent_delivered(alloc);
    end else if (foreign_fill_sent && chance(10)) begin
      fill_sent.valid = 1'b1;
      fill_sent.bankset = cm_bankset_t'(cfg.bankset + 1);
      fill_sent.mshr = cm_mshr_t'(random(0, MAX_MSHRS - 1));
    end
    returned = 0;
    foreach (wb_return_due[index]) begin
      if (wb_return_due[index] <= now && returned < 3) returned++;
      else kept.push_back(wb_return_due[index]);
    end
    wb_return_due = kept;
    wb_credit = 2'(returned);
    scoreboard.wb_outstanding -= returned;
    scoreboard.wb_returned += returned;
  endfunction

  // one cycle, sampled at the falling edge before the rising edge that transfers
  function void step(input logic [NUM_CLASSES-1:0] tx_valid, input cm_hdr_t tx_hdr[NUM_CLASSES],
                     input logic [NUM_CLASSES-1:0] rx_ready, input logic fatal_valid,
                     input cm_laddr_t fatal_address, output logic [NUM_CLASSES-1:0] tx_ready,
                     output logic rx_valid, output cm_hdr_t rx_hdr, output cm_fill_sent_t fill_sent,
                     output logic [1:0] wb_credit);
    now++;
    if (fatal_valid) begin
      if (!fatal_expected || fatal_address != fatal_addr) begin
        fail($sformatf("copy parity error reported for line %h", fatal_address));
      end
      fatal_seen++;
    end
    if (tx_valid[CLASS_SNP]) fail("snoop from the locator");
    tx_ready = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      tx_ready[cls] = chance(ready_percent);
      if (tx_valid[cls] && tx_ready[cls]) take_flit(tx_hdr[cls], cm_class_e'(cls));
    end
    run_timers();
    run_banks();
    generate_requests();
    inject_parity();
    deliver(rx_ready, rx_valid, rx_hdr);
    sidebands(fill_sent, wb_credit);
  endfunction

  // Maintenance unit and the banks' side of maintenance by address. The unit sends one request
  // at a time. The locator returns its credit first and reports the end with MaintDone.
  cm_hdr_t maint_waiting     [$];
  cm_hdr_t maint_request;
  bit      maint_active;
  bit      maint_credit_owed;
  int      maint_commands;
  longint  maint_command_at;
  int      maint_dones;

  function void maint_send(cm_maint_e maint, cm_laddr_t line);
    cm_hdr_t hdr;
    hdr = '0;
    hdr.cls = CLASS_REQ;
    hdr.dst = ep_locator(cm_bankset_t'(cfg.bankset));
    hdr.src = EP_MAINT;
    hdr.op = OP_MAINT_REQ;
    hdr.addr = line;
    hdr.maint = maint;
    hdr.last = 1'b1;
    maint_waiting.push_back(hdr);
  endfunction

  function bit maint_idle();
    return maint_waiting.size() == 0 && !maint_active;
  endfunction

  function bit maint_deliver(logic [NUM_CLASSES-1:0] rx_ready, output logic rx_valid,
                             output cm_hdr_t rx_hdr);
    rx_valid = 1'b0;
    rx_hdr   = '0;
    if (maint_waiting.size() == 0 || maint_active || !rx_ready[CLASS_REQ]) return 1'b0;
    maint_request = maint_waiting.pop_front();
    maint_active = 1'b1;
    maint_credit_owed = 1'b1;
    rx_valid = 1'b1;
    rx_hdr = maint_request;
    return 1'b1;
  endfunction

  function bit maint_flit(cm_hdr_t hdr);
    int target;
    case (hdr.op)
      OP_CREDIT: begin
        if (hdr.credit != CREDIT_MAINT) return 1'b0;
        if (hdr.dst != EP_MAINT || !maint_credit_owed) fail("maintenance credit not owed");
        maint_credit_owed = 1'b0;
      end
      OP_MAINT_DONE: begin
        if (hdr.dst != EP_MAINT || !maint_active || maint_credit_owed) begin
          fail("MaintDone without a request whose credit has returned");
        end
        if (hdr.addr != maint_request.addr) fail($sformatf("MaintDone for line %h", hdr.addr));
        maint_active = 1'b0;
        maint_dones++;
      end
      OP_MAINT_WAY: begin
        loc_message message;
        if (!maint_active || hdr.addr != maint_request.addr || hdr.maint != maint_request.maint) begin
          fail($sformatf("maintenance command for line %h that no request names", hdr.addr));
        end
        target  = scoreboard.command_target(hdr);
        message = new(hdr, now);
        commands[target].push_back(message);
        maint_commands++;
        maint_command_at = now;
        scoreboard.wb_outstanding++;
        if (scoreboard.wb_outstanding > int'(cfg.wb_share)) fail("write-back share overrun");
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // A clean leaves the line in its way. The bank writes the line back, so the write-back credit
  // returns from the memory side.
  function void bank_maint(cm_hdr_t hdr);
    loc_way  slot;
    cm_hdr_t answer;
    int      bank;
    bank = int'(hdr.bank);
    slot = way_at(way_index(bank, cfg.set_of(hdr.addr), int'(hdr.way)));
    if (slot.state != WAY_VALID || slot.line != hdr.addr) begin
      fail($sformatf(
           "maintenance of line %h in bank %0d way %0d, which does not hold it",
           hdr.addr,
           bank,
           hdr.way
           ));
    end
    if (hdr.maint != MAINT_CLEAN) fail("the bank model cleans only");
    answer = response(OP_CMD_DONE, bank, hdr.addr);
    answer.way = hdr.way;
    answer.dirty = 1'b1;
    wb_return_due.push_back(now + longint'(random(2, 40)));
    void'(push_response(cfg.target_of(bank, hdr.addr), answer, random(1, 3)));
  endfunction
endclass
