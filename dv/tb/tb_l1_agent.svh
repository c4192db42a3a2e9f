typedef struct {
  cm_mesi_e state;
  bit silent;
  tb_line_t value;
} tb_l1_line_t;

typedef struct {
  bit dirty;
  bit keep;
  int unsigned tag;
} tb_snoop_answer_t;

typedef struct {
  cm_core_wdata_t beat;
  bit eligible;
  int unsigned tag;
} tb_upstream_beat_t;

// a small MESI cache in front of one core port
class tb_l1_agent;
  int unsigned core;
  tb_config cfg;
  tb_geometry geometry;
  tb_ref_model ref_model;
  tb_scoreboard scoreboard;
  tb_coverage coverage;
  tb_rng rng;
  virtual tb_core_if vif;

  // contents
  tb_l1_line_t lines[tb_addr_t];
  tb_line_t writebacks[tb_addr_t];
  bit writeback_given[tb_addr_t];
  int unsigned line_requests[tb_addr_t];
  int unsigned line_reads[tb_addr_t];
  int unsigned new_line_reads;
  tb_addr_t pool[$];
  bit random_enable;
  // directed stalls of the snoop and response channels
  bit hold_snoops;
  bit hold_responses;

  // operations and requests
  tb_op op_queue[$];
  tb_op waiting_ops[tb_addr_t];
  tb_request request_queue[$];
  bit request_presented;
  tb_request response_request;
  tb_addr_t last_response_addr;
  longint unsigned last_response_cycle;

  // snoop answers and upstream data
  tb_snoop_answer_t answer_queue[$];
  bit answer_presented;
  int unsigned answer_tag;
  tb_upstream_beat_t writeback_beats[$];
  tb_upstream_beat_t snoop_beats[$];
  bit held_valid;
  cm_wdata_e held_kind;
  int unsigned store_sequence;

  // sampled before the clock edge
  bit sample_req_fire;
  bit sample_snp_fire;
  bit sample_answer_fire;
  bit sample_rsp_fire;
  bit sample_wdata_fire;
  cm_core_snp_t sample_snp;
  cm_core_rsp_t sample_rsp;
  cm_core_wdata_t sample_wdata;

  // completed requests, kept when the test asks for them
  tb_request history[$];

  // statistics
  longint unsigned loads;
  longint unsigned load_hits;
  longint unsigned stores;
  longint unsigned retries;
  longint unsigned snoops;
  longint unsigned lowered_grants;

  function new(int unsigned core, tb_config cfg, tb_geometry geometry, tb_ref_model ref_model,
               tb_scoreboard scoreboard, tb_coverage coverage, virtual tb_core_if vif);
    this.core = core;
    this.cfg = cfg;
    this.geometry = geometry;
    this.ref_model = ref_model;
    this.scoreboard = scoreboard;
    this.coverage = coverage;
    this.vif = vif;
    rng = new(cfg.seed, 64'h100 + 64'(core));
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.snp_ready = 1'b0;
    vif.snp_rsp_valid = 1'b0;
    vif.snp_rsp = '0;
    vif.rsp_ready = 1'b0;
    vif.held_valid = 1'b0;
    vif.held_beat = '0;
  endfunction

  // directed operations, started in order
  function tb_op load(tb_addr_t addr);
    tb_op op = new(TB_LOAD, addr);
    op_queue.push_back(op);
    return op;
  endfunction

  function tb_op store(tb_addr_t addr, tb_prefer_e prefer = TB_PREFER_ANY);
    tb_op op = new(TB_STORE, addr, prefer);
    op_queue.push_back(op);
    return op;
  endfunction

  function tb_op evict(tb_addr_t addr, tb_prefer_e prefer = TB_PREFER_ANY);
    tb_op op = new(TB_EVICT, addr, prefer);
    op_queue.push_back(op);
    return op;
  endfunction

  function void evict_all();
    foreach (lines[addr]) void'(evict(addr));
  endfunction

  function cm_mesi_e state(tb_addr_t addr);
    if (!lines.exists(addr)) return MESI_I;
    return lines[addr].state;
  endfunction

  function bit idle();
    return op_queue.size() == 0 && waiting_ops.size() == 0 && request_queue.size() == 0 &&
        scoreboard.pending(core) == 0 && answer_queue.size() == 0 && writeback_beats.size() == 0 &&
        snoop_beats.size() == 0;
  endfunction

  function int unsigned in_flight();
    return request_queue.size() + scoreboard.pending(core);
  endfunction

  local function tb_request send(cm_req_e op, tb_addr_t addr, tb_op cause, bit new_line);
    tb_request request = new(core, op, addr, cause);
    request.state_at_issue = state(addr);
    request_queue.push_back(request);
    if (!line_requests.exists(addr)) line_requests[addr] = 0;
    if (!line_reads.exists(addr)) line_reads[addr] = 0;
    line_requests[addr]++;
    if (request.is_read()) line_reads[addr]++;
    request.new_line = new_line;
    if (new_line) new_line_reads++;
    if (cause != null) cause.requests.push_back(request);
    return request;
  endfunction

  local function void set_state(tb_addr_t addr, cm_mesi_e state, tb_line_t value, bit silent);
    if (state == MESI_I) begin
      lines.delete(addr);
    end else begin
      lines[addr].state  = state;
      lines[addr].value  = value;
      lines[addr].silent = silent;
    end
    ref_model.l1_state(core, addr, state);
  endfunction

  local function void evict_line(tb_addr_t addr, tb_prefer_e prefer, tb_op cause);
    tb_l1_line_t line;
    tb_request request;
    cm_req_e op;
    line = lines[addr];
    case (line.state)
      MESI_S: begin
        op = REQ_EVICT;
        coverage.eviction_cg.sample(TB_EVICT_FROM_S);
      end
      MESI_E: begin
        if (prefer == TB_PREFER_WRITEBACK || (prefer == TB_PREFER_ANY && rng.chance(
                cfg.writeback_from_e_percent
            ))) begin
          op = REQ_WRITEBACK;
          coverage.eviction_cg.sample(TB_WRITEBACK_FROM_E);
        end else begin
          op = REQ_EVICT;
          coverage.eviction_cg.sample(TB_EVICT_FROM_E);
        end
      end
      default: begin
        op = REQ_WRITEBACK;
        coverage.eviction_cg.sample(line.silent ? TB_WRITEBACK_SILENT_M : TB_WRITEBACK_GRANTED_M);
      end
    endcase
    request = send(op, addr, cause, 1'b0);
    request.state_at_issue = line.state;
    set_state(addr, MESI_I, line.value, 1'b0);
    if (op == REQ_WRITEBACK) begin
      tb_upstream_beat_t upstream;
      ref_model.dirtied(addr);
      writebacks[addr] = line.value;
      writeback_given[addr] = 1'b0;
      request.writeback_value = line.value;
      for (int beat = 0; beat < 2; beat++) begin
        upstream.beat.kind = WDATA_WRITEBACK;
        upstream.beat.data = tb_beat(line.value, beat);
        upstream.beat.poison = line.value.poison[beat];
        upstream.beat.last = beat == 1;
        upstream.eligible = 1'b0;
        upstream.tag = request.id;
        writeback_beats.push_back(upstream);
      end
    end
  endfunction

  // an eviction makes room before a line is requested
  local function bit make_room();
    tb_addr_t candidates[$];
    if (lines.size() + new_line_reads < cfg.l1_lines) return 1;
    foreach (lines[addr]) begin
      if (line_reads[addr] == 0) candidates.push_back(addr);
    end
    if (candidates.size() == 0) return 0;
    evict_line(candidates[rng.range(0, candidates.size()-1)], TB_PREFER_ANY, null);
    return 1;
  endfunction

  local function void do_store(tb_addr_t addr, tb_op op);
    bit [63:0] value;
    int unsigned word;
    store_sequence++;
    value = {4'hc, 1'b0, 3'(core), 24'(store_sequence), 32'(addr)};
    word = rng.range(0, 7);
    lines[addr].value.data[64*word+:64] = value;
    ref_model.store(core, addr, word, value);
    if (cfg.trace)
      tb_note($sformatf("core %0d store line %h word %0d %h", core, addr, word, value));
    stores++;
    if (op != null) begin
      op.stored = value;
      op.value  = lines[addr].value;
      op.done   = 1'b1;
    end
  endfunction

  local function bit try_start(tb_op op);
    tb_addr_t addr;
    addr = op.addr;
    if (!line_reads.exists(addr)) line_reads[addr] = 0;
    if (!line_requests.exists(addr)) line_requests[addr] = 0;
    if (line_reads[addr] != 0) return 0;
    if (in_flight() >= cfg.max_outstanding) return 0;
    case (op.kind)
      TB_LOAD: begin
        loads++;
        if (lines.exists(addr)) begin
          ref_model.check_copy(core, addr, lines[addr].value, "load hit");
          op.value = lines[addr].value;
          op.hit   = 1'b1;
          op.done  = 1'b1;
          load_hits++;
          return 1;
        end
        if (!make_room()) return 0;
        void'(send(REQ_READ_SHARED, addr, op, 1'b1));
        waiting_ops[addr] = op;
      end
      TB_STORE: begin
        if (lines.exists(addr)) begin
          case (lines[addr].state)
            MESI_M: do_store(addr, op);
            MESI_E: begin
              set_state(addr, MESI_M, lines[addr].value, 1'b1);
              do_store(addr, op);
            end
            default: begin
              bit upgrade;
              upgrade = op.prefer == TB_PREFER_UPGRADE ||
                  (op.prefer != TB_PREFER_READ_UNIQUE && rng.chance(cfg.upgrade_percent));
              void'(send(upgrade ? REQ_UPGRADE : REQ_READ_UNIQUE, addr, op, 1'b0));
              waiting_ops[addr] = op;
            end
          endcase
          return 1;
        end
        if (!make_room()) return 0;
        void'(send(REQ_READ_UNIQUE, addr, op, 1'b1));
        waiting_ops[addr] = op;
      end
      default: begin
        if (!lines.exists(addr)) begin
          op.done = 1'b1;
          return 1;
        end
        evict_line(addr, op.prefer, op);
      end
    endcase
    return 1;
  endfunction

  local function void random_op();
    tb_addr_t addr;
    int unsigned draw;
    tb_op op;
    if (pool.size() == 0 || !rng.chance(cfg.issue_percent)) return;
    addr = pool[rng.range(0, pool.size()-1)];
    // held lines are picked often, so that hits, upgrades and silent writes are frequent
    if (lines.size() != 0 && rng.chance(cfg.held_percent)) begin
      int unsigned pick;
      pick = rng.range(0, lines.size() - 1);
      foreach (lines[held]) begin
        if (pick == 0) begin
          addr = held;
          break;
        end
        pick--;
      end
    end
    if (line_reads.exists(addr) && line_reads[addr] != 0) return;
    if (!lines.exists(
            addr
        ) && line_requests.exists(
            addr
        ) && line_requests[addr] != 0 && !rng.chance(
            cfg.reissue_after_evict_percent
        )) begin
      return;
    end
    draw = rng.range(0, 99);
    if (draw < cfg.load_percent) op = new(TB_LOAD, addr);
    else if (draw < cfg.load_percent + cfg.store_percent) op = new(TB_STORE, addr);
    else op = new(TB_EVICT, addr);
    void'(try_start(op));
  endfunction

  // a ReadUnique or Upgrade completed below M is sent again
  local function void retry(tb_request request);
    tb_request again;
    bit upgrade;
    retries++;
    coverage.retried++;
    upgrade = lines.exists(request.addr) && rng.chance(cfg.upgrade_percent);
    again = send(
        upgrade ? REQ_UPGRADE : REQ_READ_UNIQUE,
        request.addr,
        request.cause,
        !lines.exists(
            request.addr)
    );
    again.retry = 1'b1;
  endfunction

  local function void complete(tb_request request);
    tb_addr_t addr;
    tb_op op;
    tb_line_t value;
    string text;
    addr = request.addr;
    op   = request.cause;
    text = request.describe();
    line_requests[addr]--;
    if (request.is_read()) line_reads[addr]--;
    if (request.new_line) new_line_reads--;
    last_response_addr  = addr;
    last_response_cycle = tb_cycle;
    if (cfg.keep_history) history.push_back(request);
    coverage.served_cg.sample(core, int'(request.served));
    if (request.is_read() && request.served == SERVED_MEMORY && coverage.read_count(
            addr
        ) == request.reads_at_accept) begin
      coverage.hit("transient.read_from_writeback_buffer");
    end
    if (request.is_read() && request.grant == MESI_S && request.op != REQ_READ_SHARED) begin
      coverage.hit("transient.grant_lowered_to_s");
    end
    if (request.is_read() && request.grant == MESI_I) coverage.hit("transient.grant_lowered_to_i");
    if (request.retry) coverage.hit("transient.sent_again_below_m");
    if (request.has_data && request.value.poison != 0) begin
      coverage.error_cg.sample(TB_ERR_POISON_DELIVERED);
    end
    if (request.is_read()) begin
      coverage.grant_cg.sample(coverage.grant_case(request.op, request.grant, request.has_data),
                               request.retry);
    end
    if (request.is_read() && (request.grant == MESI_E || request.grant == MESI_M)) begin
      ref_model.write_granted(addr);
    end
    case (request.op)
      REQ_READ_SHARED: begin
        ref_model.check_delivery(core, addr, request.value, request.grant, request.accept_cycle,
                                 text);
        if (request.grant == MESI_I) lowered_grants++;
        set_state(addr, request.grant, request.value, 1'b0);
        waiting_ops.delete(addr);
        if (op != null) begin
          op.value = request.value;
          op.done  = 1'b1;
        end
      end
      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        if (request.has_data) begin
          ref_model.check_delivery(core, addr, request.value, request.grant, request.accept_cycle,
                                   text);
          value = request.value;
        end else if (request.grant != MESI_I) begin
          if (!lines.exists(addr) || lines[addr].state != MESI_S) begin
            tb_fail($sformatf(
                    "%s granted %s without data while the core holds %s",
                    text,
                    tb_mesi_name(
                        request.grant
                    ),
                    tb_mesi_name(
                        state(addr)
                    )
                    ));
          end
          value = lines[addr].value;
        end
        if (request.grant != MESI_M) begin
          lowered_grants++;
          coverage.lowered++;
        end
        case (request.grant)
          MESI_M: begin
            set_state(addr, MESI_M, value, 1'b0);
            waiting_ops.delete(addr);
            do_store(addr, op);
          end
          MESI_S: begin
            set_state(addr, MESI_S, value, 1'b0);
            retry(request);
          end
          default: begin
            if (lines.exists(addr)) set_state(addr, MESI_I, value, 1'b0);
            retry(request);
          end
        endcase
      end
      REQ_WRITEBACK: begin
        writebacks.delete(addr);
        writeback_given.delete(addr);
        if (op != null) op.done = 1'b1;
      end
      default: begin
        if (op != null) op.done = 1'b1;
      end
    endcase
  endfunction

  local function int unsigned request_in_flight(tb_addr_t addr);
    foreach (scoreboard.outstanding[core][index]) begin
      if (scoreboard.outstanding[core][index].addr == addr) begin
        return int'(scoreboard.outstanding[core][index].op) + 1;
      end
    end
    return 0;
  endfunction

  // every snoop is answered at once from the state held
  local function void take_snoop(cm_core_snp_t snoop);
    tb_addr_t addr;
    tb_snoop_answer_t answer;
    tb_line_t value;
    cm_mesi_e held_state;
    addr = snoop.addr;
    snoops++;
    if (response_request != null && response_request.addr == addr) begin
      tb_fail($sformatf(
              "core %0d receives a snoop of line %h between the beats of %s",
              core,
              addr,
              response_request.describe()
              ));
    end
    held_state = state(addr);
    coverage.snoop_cg.sample(int'(snoop.op), request_in_flight(addr), int'(held_state),
                             last_response_addr == addr && tb_cycle - last_response_cycle <= 2);
    if (request_in_flight(addr) != 0) begin
      coverage.snoops_in_flight++;
      coverage.hit("transient.snoop_on_request");
    end
    foreach (scoreboard.outstanding[core][index]) begin
      if (scoreboard.outstanding[core][index].addr == addr) begin
        scoreboard.outstanding[core][index].snoops_seen++;
      end
    end
    answer.dirty = 1'b0;
    answer.keep  = 1'b0;
    if (lines.exists(addr)) begin
      value = lines[addr].value;
      answer.dirty = held_state == MESI_M;
      if (snoop.op == SNP_DOWNGRADE) begin
        answer.keep = 1'b1;
        set_state(addr, MESI_S, value, 1'b0);
      end else begin
        set_state(addr, MESI_I, value, 1'b0);
      end
    end else if (writebacks.exists(addr)) begin
      // the data of a WriteBack goes out in one snoop answer at most
      value = writebacks[addr];
      answer.dirty = !writeback_given[addr];
      writeback_given[addr] = 1'b1;
      coverage.hit("transient.snoop_on_writeback");
    end
    if (cfg.trace) begin
      tb_note($sformatf(
              "core %0d snoop %s line %h owner %b held %s dirty %b keep %b",
              core,
              snoop.op == SNP_DOWNGRADE ? "Downgrade" : "Invalidate",
              addr,
              snoop.owner,
              tb_mesi_name(
                  held_state
              ),
              answer.dirty,
              answer.keep
              ));
    end
    answer.tag = answer_tag++;
    answer_queue.push_back(answer);
    if (answer.dirty) begin
      tb_upstream_beat_t upstream;
      ref_model.dirtied(addr);
      for (int beat = 0; beat < 2; beat++) begin
        upstream.beat.kind = WDATA_SNOOP;
        upstream.beat.data = tb_beat(value, beat);
        upstream.beat.poison = value.poison[beat];
        upstream.beat.last = beat == 1;
        upstream.eligible = 1'b0;
        upstream.tag = answer.tag;
        snoop_beats.push_back(upstream);
      end
    end
  endfunction

  local function void take_response(cm_core_rsp_t beat);
    tb_request request;
    request = scoreboard.response_beat(core, beat);
    if (request == null) begin
      response_request = scoreboard.outstanding[core][0];
      return;
    end
    response_request = null;
    if (cfg.trace) begin
      tb_note($sformatf(
              "response %s grant %s data %b served %s",
              request.describe(),
              tb_mesi_name(
                  request.grant
              ),
              request.has_data,
              tb_served_name(
                  request.served
              )
              ));
    end
    complete(request);
  endfunction

  local function void take_beat(cm_core_wdata_t beat);
    tb_upstream_beat_t head;
    if (beat.kind == WDATA_WRITEBACK) begin
      if (writeback_beats.size() == 0) tb_fail("agent sent a WriteBack beat it does not have");
      head = writeback_beats.pop_front();
    end else begin
      if (snoop_beats.size() == 0) tb_fail("agent sent a snoop beat it does not have");
      head = snoop_beats.pop_front();
    end
    if (!head.eligible || head.beat != beat) begin
      tb_fail($sformatf("core %0d upstream beat out of order", core));
    end
    if (held_valid && held_kind == beat.kind) held_valid = 1'b0;
  endfunction

  function void sample ();
    sample_req_fire = vif.req_valid && vif.req_ready;
    sample_snp_fire = vif.snp_valid && vif.snp_ready;
    sample_answer_fire = vif.snp_rsp_valid && vif.snp_rsp_ready;
    sample_rsp_fire = vif.rsp_valid && vif.rsp_ready;
    sample_wdata_fire = vif.wdata_valid && vif.wdata_ready;
    sample_snp = vif.snp;
    sample_rsp = vif.rsp;
    sample_wdata = vif.wdata;
    if (vif.req_valid && !vif.req_ready && request_presented) begin
      int unsigned writebacks_pending;
      if (scoreboard.pending(core) >= ROB_DEPTH) coverage.hit("full.reorder_buffer");
      writebacks_pending = 0;
      foreach (scoreboard.outstanding[core][index]) begin
        if (scoreboard.outstanding[core][index].op == REQ_WRITEBACK) writebacks_pending++;
      end
      if (request_queue[0].op == REQ_WRITEBACK && writebacks_pending >= 4) begin
        coverage.hit("full.writeback_line_buffers");
      end
    end
    if (vif.rsp_valid && response_request == null && scoreboard.outstanding[core].size() != 0) begin
      if (scoreboard.outstanding[core][0].first_present_cycle == 0) begin
        scoreboard.outstanding[core][0].first_present_cycle = tb_cycle + 1;
      end
    end
  endfunction

  function void step();
    if (sample_req_fire) begin
      tb_request request;
      int unsigned others;
      bit [MAX_CORES-1:0] mask;
      request = request_queue.pop_front();
      request_presented = 1'b0;
      mask = ~(MAX_CORES'(1) << core);
      others = 0;
      if (ref_model.holders_s.exists(request.addr)) begin
        if ((ref_model.holders_s[request.addr] & mask) != 0) others = 1;
        if ((ref_model.holders_e[request.addr] & mask) != 0) others = 2;
        if ((ref_model.holders_m[request.addr] & mask) != 0) others = 3;
      end
      coverage.request_cg.sample(coverage.request_case(request.op, request.state_at_issue, others));
      coverage.request_accepted(request.addr, coverage.request_case(
                                request.op, request.state_at_issue, others));
      request.reads_at_accept = coverage.read_count(request.addr);
      if (cfg.trace) tb_note({"accept ", request.describe()});
      ref_model.touch(request.addr);
      scoreboard.accepted(request);
      foreach (writeback_beats[index]) begin
        if (writeback_beats[index].tag == request.id) writeback_beats[index].eligible = 1'b1;
      end
    end
    if (sample_answer_fire) begin
      tb_snoop_answer_t answer;
      answer = answer_queue.pop_front();
      answer_presented = 1'b0;
      if (cfg.trace) begin
        tb_note($sformatf(
                "core %0d snoop answer accepted dirty %b keep %b", core, answer.dirty, answer.keep
                ));
      end
      foreach (snoop_beats[index]) begin
        if (snoop_beats[index].tag == answer.tag) snoop_beats[index].eligible = 1'b1;
      end
    end
    if (sample_wdata_fire) take_beat(sample_wdata);
    if (sample_rsp_fire) take_response(sample_rsp);
    if (sample_snp_fire) take_snoop(sample_snp);

    while (op_queue.size() != 0) begin
      if (!try_start(op_queue[0])) break;
      void'(op_queue.pop_front());
    end
    if (random_enable && op_queue.size() == 0) random_op();
    drive();
  endfunction

  local function void drive();
    bit writeback_ready;
    bit snoop_ready;
    // request channel
    if (!request_presented && request_queue.size() != 0 && rng.chance(cfg.req_valid_percent)) begin
      request_presented = 1'b1;
      request_queue[0].present_cycle = tb_cycle + 1;
    end
    vif.req_valid = request_presented;
    if (request_presented) begin
      vif.req.op   = request_queue[0].op;
      vif.req.addr = request_queue[0].addr;
    end

    // snoop answers go out at once
    if (!answer_presented && answer_queue.size() != 0) answer_presented = 1'b1;
    vif.snp_rsp_valid = answer_presented;
    if (answer_presented) begin
      vif.snp_rsp.dirty = answer_queue[0].dirty;
      vif.snp_rsp.keep  = answer_queue[0].keep;
    end

    // upstream data from the cycle after its request or snoop answer is accepted, the two kinds
    // interleaved at random
    if (!held_valid && rng.chance(cfg.wdata_valid_percent)) begin
      writeback_ready = writeback_beats.size() != 0 && writeback_beats[0].eligible;
      snoop_ready = snoop_beats.size() != 0 && snoop_beats[0].eligible;
      if (writeback_ready && (!snoop_ready || rng.chance(50))) begin
        held_valid = 1'b1;
        held_kind  = WDATA_WRITEBACK;
      end else if (snoop_ready) begin
        held_valid = 1'b1;
        held_kind  = WDATA_SNOOP;
      end
    end
    vif.held_valid = held_valid;
    if (held_valid) begin
      vif.held_beat = held_kind == WDATA_WRITEBACK ? writeback_beats[0].beat : snoop_beats[0].beat;
    end

    vif.snp_ready = !hold_snoops && rng.chance(cfg.snp_ready_percent);
    vif.rsp_ready = !hold_responses && rng.chance(cfg.rsp_ready_percent);
  endfunction

  // the L1 resets with the block, and its outstanding requests are forgotten
  function void reset();
    foreach (op_queue[index]) begin
      op_queue[index].aborted = 1'b1;
      op_queue[index].done = 1'b1;
    end
    foreach (waiting_ops[addr]) begin
      waiting_ops[addr].aborted = 1'b1;
      waiting_ops[addr].done = 1'b1;
    end
    foreach (request_queue[index]) begin
      if (request_queue[index].cause != null) begin
        request_queue[index].cause.aborted = 1'b1;
        request_queue[index].cause.done = 1'b1;
      end
    end
    foreach (scoreboard.outstanding[core][index]) begin
      if (scoreboard.outstanding[core][index].cause != null) begin
        scoreboard.outstanding[core][index].cause.aborted = 1'b1;
        scoreboard.outstanding[core][index].cause.done = 1'b1;
      end
    end
    lines.delete();
    writebacks.delete();
    writeback_given.delete();
    line_requests.delete();
    line_reads.delete();
    new_line_reads = 0;
    op_queue.delete();
    waiting_ops.delete();
    request_queue.delete();
    request_presented = 1'b0;
    response_request  = null;
    answer_queue.delete();
    answer_presented = 1'b0;
    writeback_beats.delete();
    snoop_beats.delete();
    held_valid = 1'b0;
    hold_snoops = 1'b0;
    hold_responses = 1'b0;
    sample_req_fire = 1'b0;
    sample_snp_fire = 1'b0;
    sample_answer_fire = 1'b0;
    sample_rsp_fire = 1'b0;
    sample_wdata_fire = 1'b0;
    idle_outputs();
  endfunction
endclass
