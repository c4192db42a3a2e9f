// Reference model of the locator's contract. It sees every message on the locator's ports
// and the contents of the banks, and checks where each far request ends.
class loc_scoreboard;
  loc_config  cfg;
  loc_env     env;
  loc_request requests[int];
  loc_request active[int];
  loc_request line_order             [cm_laddr_t][$];
  loc_alloc   live[int];
  int         pending_choice[int];
  int         cmd_outstanding[int];
  bit         fill_in_use[int][int];
  int         wb_outstanding;
  int         wb_message_returns;
  int         wb_returned;
  int         live_peak;
  int         forwards;
  int         allocations;
  int         acks;
  int         retries;
  int         parity_evictions;
  int         parity_clean_evictions;
  int         parity_repairs;
  int         sound_repairs;
  int         ordered_behind;
  longint     forward_latency;
  longint     read_latency;

  function new(loc_config cfg, loc_env env);
    this.cfg = cfg;
    this.env = env;
    forward_latency = -1;
    read_latency = -1;
  endfunction

  function void fail(string message);
    $display("ERROR [%s] cycle %0d: %s", cfg.name, env.now, message);
    $fatal(1, "locator testbench check failed");
  endfunction

  // far request reaches the locator
  function void request_delivered(loc_request request);
    if (request.awaiting) fail($sformatf("request %0d delivered twice", request.id));
    request.awaiting = 1'b1;
    request.delivered_at = env.now;
    request.seen_absent = env.absent(request.line);
    request.no_command = 1'b0;
    request.no_ack = 1'b0;
    request.behind = line_order.exists(request.line) && line_order[request.line].size() != 0;
    line_order[request.line].push_back(request);
  endfunction

  // the line went absent from every bank, so a stale acknowledgment is allowed from now on
  function void line_absent(cm_laddr_t line);
    if (!line_order.exists(line)) return;
    foreach (line_order[line][index]) line_order[line][index].seen_absent = 1'b1;
  endfunction

  // Outcomes on one port keep the delivery order of the requests of a line. An older request
  // still waiting when a younger one gets its outcome may only end on the other port.
  function void outcome(loc_request request, bit command, string kind);
    int position;
    position = -1;
    if (!request.awaiting)
      fail($sformatf("%s for request %0d that is not waiting", kind, request.id));
    foreach (line_order[request.line][index]) begin
      if (line_order[request.line][index] == request) position = index;
    end
    if (position < 0) fail($sformatf("request %0d missing from its line order", request.id));
    if (command && request.no_command) begin
      fail($sformatf(
           "%s for request %0d overtook an older request of line %h", kind, request.id, request.line
           ));
    end
    if (!command && request.no_ack) begin
      fail($sformatf(
           "%s for request %0d overtook an older request of line %h", kind, request.id, request.line
           ));
    end
    for (int index = 0; index < position; index++) begin
      if (command) begin
        line_order[request.line][index].no_command = 1'b1;
      end else begin
        line_order[request.line][index].no_ack = 1'b1;
      end
    end
    if (request.behind) ordered_behind++;
    line_order[request.line].delete(position);
    request.awaiting = 1'b0;
    request.outcome = kind;
    request.outcome_at = env.now;
  endfunction

  function loc_request find(int core, cm_txn_t txn);
    int key;
    key = core * ROB_DEPTH + int'(txn);
    if (active.exists(key)) return active[key];
    return null;
  endfunction

  function void check_common(cm_hdr_t hdr, cm_class_e cls);
    if (hdr.cls != cls || op_class(hdr.op) != cls)
      fail($sformatf("%s on the wrong class", hdr.op.name()));
    if (hdr.src != ep_locator(cm_bankset_t'(cfg.bankset)))
      fail($sformatf("%s with source %0d", hdr.op.name(), hdr.src));
    // an Install is the only command with two flits and poison
    if (hdr.route != '0 || (hdr.op == OP_INSTALL ? hdr.last != hdr.beat :
                            (hdr.beat || !hdr.last || hdr.poison))) begin
      fail($sformatf("%s with bad flit framing", hdr.op.name()));
    end
    if (addr_bankset(
            hdr.addr, cfg.num_banksets
        ) != cm_bankset_t'(cfg.bankset) && !(hdr.op == OP_CREDIT)) begin
      fail($sformatf("%s for line %h of another bankset", hdr.op.name(), hdr.addr));
    end
  endfunction

  // a command reaches a bank command queue, which holds BANK_CMD_CREDITS
  function int command_target(cm_hdr_t hdr);
    int target;
    if (int'(hdr.bank) >= int'(cfg.banks) || hdr.dst != cfg.bank_ep(int'(hdr.bank))) begin
      fail($sformatf("%s to endpoint %0d for bank %0d", hdr.op.name(), hdr.dst, hdr.bank));
    end
    target = cfg.target_of(int'(hdr.bank), hdr.addr);
    if (!cmd_outstanding.exists(target)) cmd_outstanding[target] = 0;
    cmd_outstanding[target]++;
    if (cmd_outstanding[target] > BANK_CMD_CREDITS) begin
      fail($sformatf("bank command queue %0d overrun", target));
    end
    return target;
  endfunction

  function void forward(cm_hdr_t hdr, loc_request request);
    if (request == null) fail($sformatf("forward of unknown core %0d txn %0d", hdr.core, hdr.txn));
    if (request.line != hdr.addr || request.req != hdr.req) begin
      fail($sformatf(
           "forward of request %0d carries line %h op %s", request.id, hdr.addr, hdr.req.name()));
    end
    if (forward_latency < 0 || env.now - request.delivered_at < forward_latency) begin
      forward_latency = env.now - request.delivered_at;
    end
    outcome(request, 1'b1, "forward");
    request.forward_bank = int'(hdr.bank);
    request.forward_way  = int'(hdr.way);
    forwards++;
  endfunction

  function void allocate(cm_hdr_t hdr, loc_request request, loc_alloc alloc);
    cm_req_e expected;
    if (request == null) fail($sformatf("Allocate of unknown core %0d txn %0d", hdr.core, hdr.txn));
    expected = (request.req == REQ_UPGRADE) ? REQ_READ_UNIQUE : request.req;
    if (request.line != hdr.addr || hdr.req != expected) begin
      fail($sformatf(
           "Allocate for request %0d carries line %h op %s", request.id, hdr.addr, hdr.req.name()));
    end
    if (request.req == REQ_WRITEBACK || request.req == REQ_EVICT) begin
      fail($sformatf("Allocate for %s of line %h", request.req.name(), hdr.addr));
    end
    if (!env.absent(hdr.addr)) fail($sformatf("Allocate for line %h that is resident", hdr.addr));
    if (!cfg.fill_bank_allowed(hdr.addr, request.core, request.delivered_at, int'(hdr.bank))) begin
      fail($sformatf(
           "Allocate for line %h of core %0d to bank %0d, expected bank %0d",
           hdr.addr,
           request.core,
           hdr.bank,
           cfg.fill_bank_of(
               hdr.addr, request.core, cfg.placement_static
           )
           ));
    end
    alloc.allocate_at = env.now;
    alloc.forwards_at_allocate = forwards;
    outcome(request, 1'b1, "allocate");
    allocations++;
    wb_outstanding++;
    if (wb_outstanding > int'(cfg.wb_share)) fail("write-back share overrun");
    alloc.owner = request;
    check_pending_choice(alloc);
  endfunction

  // one victim choice per bank and set may wait for its report
  function void check_pending_choice(loc_alloc alloc);
    int key;
    key = alloc.bank * int'(cfg.sets) + alloc.set;
    if (!pending_choice.exists(key)) pending_choice[key] = 0;
    if (pending_choice[key] != 0) begin
      fail($sformatf(
           "second Allocate to bank %0d set %0d before the victim report", alloc.bank, alloc.set));
    end
    pending_choice[key]++;
  endfunction

  // Allocate and MEM_READ of one miss name the same register, fill buffer and bank
  function loc_alloc miss_message(cm_hdr_t hdr);
    loc_alloc  alloc;
    int        mshr;
    cm_laddr_t line;
    mshr = int'(hdr.mshr);
    if (mshr >= int'(cfg.num_mshrs)) fail($sformatf("miss register %0d out of range", mshr));
    if (live.exists(mshr)) begin
      alloc = live[mshr];
      if (alloc.line != hdr.addr || alloc.fill != int'(hdr.fill) || alloc.bank != int'(hdr.bank)) begin
        fail($sformatf(
             "miss register %0d reused while live (line %h and %h)", mshr, alloc.line, hdr.addr));
      end
      if ((hdr.op == OP_ALLOCATE && alloc.got_allocate) || (hdr.op == OP_MEM_READ && alloc.got_read)) begin
        fail($sformatf("miss register %0d reused while live", mshr));
      end
    end else begin
      // the line goes through a variable: a struct field passed straight to a constructor
      // keeps neighbouring bits in Verilator 5.052
      line = hdr.addr;
      alloc = new(mshr, line);
      alloc.fill = int'(hdr.fill);
      alloc.bank = int'(hdr.bank);
      alloc.set = cfg.set_of(hdr.addr);
      alloc.target = cfg.target_of(alloc.bank, hdr.addr);
      if (int'(hdr.fill) >= FILL_BUFFERS) fail("fill id out of range");
      if (fill_in_use.exists(
              alloc.target
          ) && fill_in_use[alloc.target].exists(
              alloc.fill
          ) && fill_in_use[alloc.target][alloc.fill]) begin
        fail($sformatf(
             "fill id %0d of bank queue %0d reused before its credit", alloc.fill, alloc.target));
      end
      fill_in_use[alloc.target][alloc.fill] = 1'b1;
      live[mshr] = alloc;
      if (live.num() > live_peak) live_peak = live.num();
    end
    if (hdr.op == OP_ALLOCATE) alloc.got_allocate = 1'b1;
    if (hdr.op == OP_MEM_READ) alloc.got_read = 1'b1;
    return alloc;
  endfunction

  // The read leaves no later than the Allocate of its miss, so the miss's request is still the
  // oldest read of its line, or the Allocate came in the same cycle. An older WriteBack or Evict
  // of the line may still wait for its acknowledgment.
  function void mem_read(cm_hdr_t hdr, loc_alloc alloc);
    loc_request request;
    if (hdr.dst != ep_mem(bankset_mem_port(cm_bankset_t'(cfg.bankset)))) begin
      fail($sformatf("MEM_READ to endpoint %0d", hdr.dst));
    end
    if (alloc.got_allocate && alloc.allocate_at != env.now) begin
      fail($sformatf("MEM_READ for line %h after its Allocate", hdr.addr));
    end
    request = alloc.got_allocate ? alloc.owner : null;
    if (request == null && line_order.exists(hdr.addr)) begin
      foreach (line_order[hdr.addr][index]) begin
        if (request == null && line_order[hdr.addr][index].req != REQ_WRITEBACK &&
            line_order[hdr.addr][index].req != REQ_EVICT) begin
          request = line_order[hdr.addr][index];
        end
      end
    end
    if (request == null) fail($sformatf("MEM_READ for line %h with no request", hdr.addr));
    if (!cfg.fill_bank_allowed(hdr.addr, request.core, request.delivered_at, int'(hdr.bank))) begin
      fail($sformatf(
           "MEM_READ for line %h names bank %0d for %s of core %0d",
           hdr.addr,
           hdr.bank,
           request.req.name(),
           request.core
           ));
    end
    if (read_latency < 0 || env.now - request.delivered_at < read_latency) begin
      read_latency = env.now - request.delivered_at;
    end
  endfunction

  function void ack(cm_hdr_t hdr, loc_request request);
    if (request == null)
      fail($sformatf("acknowledgment of unknown core %0d txn %0d", hdr.core, hdr.txn));
    if (hdr.dst != ep_core(cm_core_t'(request.core)) || hdr.state != MESI_I) begin
      fail($sformatf("stale acknowledgment of request %0d malformed", request.id));
    end
    if (request.req != REQ_WRITEBACK && request.req != REQ_EVICT) begin
      fail($sformatf("acknowledgment for %s of line %h", request.req.name(), request.line));
    end
    if (!request.seen_absent) begin
      fail($sformatf("stale acknowledgment for line %h that stayed resident", request.line));
    end
    outcome(request, 1'b0, "ack");
    acks++;
  endfunction

  // the miss register is free once FillSent and the victim's departure have both arrived
  function void release_check(loc_alloc alloc);
    bit victim_over;
    victim_over = alloc.processed && alloc.victim_delivered_at >= 0 &&
                  (!alloc.victim_valid || alloc.done_delivered);
    if (victim_over && alloc.fill_sent_delivered && live.exists(
            alloc.mshr
        ) && live[alloc.mshr] == alloc) begin
      live.delete(alloc.mshr);
    end
  endfunction

  function void victim_delivered(loc_alloc alloc, cm_hdr_t hdr);
    int key;
    key = alloc.bank * int'(cfg.sets) + alloc.set;
    alloc.victim_delivered_at = env.now;
    pending_choice[key]--;
    if (!hdr.valid_line || (!hdr.dirty && hdr.state != MESI_E && hdr.state != MESI_M)) begin
      wb_outstanding--;
      wb_message_returns++;
      wb_returned++;
    end
    release_check(alloc);
  endfunction

  function void victim_done_delivered(loc_alloc alloc, cm_hdr_t hdr);
    alloc.done_delivered = 1'b1;
    alloc.done_delivered_at = env.now;
    if (!hdr.dirty && (alloc.victim_dirty || alloc.victim_owned)) begin
      wb_outstanding--;
      wb_message_returns++;
      wb_returned++;
    end
    release_check(alloc);
  endfunction

  // a parity eviction that wrote nothing leaves its credit with the locator
  function void parity_clean_delivered();
    parity_clean_evictions++;
    wb_outstanding--;
    wb_message_returns++;
    wb_returned++;
  endfunction

  function void fill_sent_delivered(loc_alloc alloc);
    alloc.fill_sent_delivered = 1'b1;
    release_check(alloc);
  endfunction
endclass
