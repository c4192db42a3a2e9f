// follows every accepted request to its response
class tb_scoreboard;
  tb_config cfg;
  tb_geometry geometry;
  tb_request outstanding[MAX_CORES][$];
  longint unsigned accepted_count[MAX_CORES];
  longint unsigned answered_count[MAX_CORES];
  longint unsigned last_answer_cycle;
  longint unsigned worst_latency;

  function new(tb_config cfg, tb_geometry geometry);
    this.cfg = cfg;
    this.geometry = geometry;
  endfunction

  function void accepted(tb_request request);
    request.accepted = 1'b1;
    request.accept_cycle = tb_cycle;
    outstanding[request.core].push_back(request);
    accepted_count[request.core]++;
  endfunction

  function int unsigned pending(int unsigned core);
    return outstanding[core].size();
  endfunction

  function int unsigned total_pending();
    int unsigned total = 0;
    for (int core = 0; core < cfg.num_cores; core++) total += outstanding[core].size();
    return total;
  endfunction

  local function void check_grant(tb_request request, cm_core_rsp_t beat);
    string text;
    text = request.describe();
    case (request.op)
      REQ_READ_SHARED: begin
        if (!beat.has_data) tb_fail({text, " answered without data"});
        if (beat.grant == MESI_M) tb_fail({text, " granted M"});
      end
      REQ_READ_UNIQUE: begin
        if (!beat.has_data) tb_fail({text, " answered without data"});
        if (beat.grant == MESI_E) tb_fail({text, " granted E"});
      end
      REQ_UPGRADE: begin
        if (beat.grant == MESI_E) tb_fail({text, " granted E"});
      end
      default: begin
        if (beat.has_data) tb_fail({text, " answered with data"});
        if (beat.grant != MESI_I)
          tb_fail({text, $sformatf(" granted %s", tb_mesi_name(beat.grant))});
      end
    endcase
  endfunction

  // the node field names the bank or locator that completed the request
  local function void check_served(tb_request request, cm_core_rsp_t beat);
    int unsigned set;
    int unsigned node;
    bit good;
    set  = geometry.bankset(request.addr);
    node = int'(beat.node);
    case (beat.served)
      SERVED_YARD: good = node == geometry.ep_yard(request.core, set);
      SERVED_HUB:  good = node == geometry.ep_hub(set);
      SERVED_FAR: begin
        good = 0;
        for (int core = 0; core < cfg.num_cores; core++) begin
          if (core != request.core && node == geometry.ep_yard(core, set)) good = 1;
        end
        if (!request.is_read() && node == geometry.ep_locator(set)) good = 1;
      end
      // a miss accepted before the policy changed may fill under either policy
      default: begin
        good = request.is_read() && node == geometry.ep_bank(
            geometry.fill_bank(request.addr, request.core, geometry.placement_static), set);
        if (request.is_read() && request.accept_cycle <= geometry.placement_cycle &&
            node == geometry.ep_bank(
                geometry.fill_bank(request.addr, request.core, !geometry.placement_static), set
            )) begin
          good = 1;
        end
      end
    endcase
    if (!good) begin
      tb_fail($sformatf(
              "%s served %s by node %0d", request.describe(), tb_served_name(beat.served), node));
    end
  endfunction

  // returns the request once its last beat has arrived
  function tb_request response_beat(int unsigned core, cm_core_rsp_t beat);
    tb_request request;
    if (outstanding[core].size() == 0) begin
      tb_fail($sformatf("core %0d receives a response with no request outstanding", core));
    end
    request = outstanding[core][0];
    if (!beat.has_data && beat.poison) tb_fail({request.describe(), " poison without data"});
    if (request.beats == 0) begin
      check_grant(request, beat);
      check_served(request, beat);
      request.first_beat_cycle = tb_cycle;
      request.has_data = beat.has_data;
      request.grant = beat.grant;
      request.served = beat.served;
      request.node = beat.node;
    end else if (beat.has_data != request.has_data || beat.grant != request.grant ||
                 beat.served != request.served || beat.node != request.node) begin
      tb_fail({request.describe(), " changes grant, served, node or has_data between beats"});
    end
    if (request.has_data) begin
      request.value.data[256*request.beats+:256] = beat.data;
      request.value.poison[request.beats] = beat.poison;
    end
    if (beat.last != (!request.has_data || request.beats == 1)) begin
      tb_fail($sformatf("%s beat %0d has last = %b", request.describe(), request.beats, beat.last));
    end
    request.beats++;
    if (!beat.last) return null;
    void'(outstanding[core].pop_front());
    request.done = 1'b1;
    request.done_cycle = tb_cycle;
    answered_count[core]++;
    last_answer_cycle = tb_cycle;
    if (tb_cycle - request.accept_cycle > worst_latency) begin
      worst_latency = tb_cycle - request.accept_cycle;
    end
    return request;
  endfunction

  function void check_bounds();
    for (int core = 0; core < cfg.num_cores; core++) begin
      if (outstanding[core].size() != 0 &&
          tb_cycle - outstanding[core][0].accept_cycle > 64'(cfg.request_bound)) begin
        tb_fail($sformatf(
                "%s accepted at cycle %0d has no response after %0d cycles",
                outstanding[core][0].describe(),
                outstanding[core][0].accept_cycle,
                cfg.request_bound
                ));
      end
    end
  endfunction

  // requests outstanding at a reset are never answered
  function void reset();
    for (int core = 0; core < MAX_CORES; core++) outstanding[core].delete();
  endfunction
endclass
