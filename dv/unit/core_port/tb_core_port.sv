module tb_core_port;

  import cm_pkg::*;
  import cm_core_port_pkg::*;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned NUM_BANKSETS = 2;
  localparam int unsigned BANK_KB = 32;
  localparam cm_core_t CORE = cm_core_t'(1);
  localparam cm_core_t OTHER_CORE = cm_core_t'(3);
  localparam int MIN_OFFSET = -3;
  localparam int MAX_OFFSET = 4;
  localparam int MAX_SKEW = 3;

  typedef enum int {
    CASE_SHARER_READ_UNIQUE,
    CASE_SHARER_UPGRADE,
    CASE_ORDERED_READ_SHARED,
    CASE_ORDERED_READ_UNIQUE
  } case_e;

  // where the snoop and the answer of an ordering case come from
  typedef enum int {
    PLACE_HUB,
    PLACE_SPLIT,
    PLACE_CROSS
  } place_e;

  logic                        clk;
  logic                        rst_n;
  logic                        init_done;
  logic      [NUM_CLASSES-1:0] tx_valid;
  cm_flit_t                    tx_flit    [ NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] tx_ready;
  logic                        rx_valid   [CORE_INTAKES];
  cm_flit_t                    rx_flit    [CORE_INTAKES];
  logic      [NUM_CLASSES-1:0] rx_ready   [CORE_INTAKES];
  cm_event_t                   completion;

  tb_core_if core (.clk_i(clk));

  cm_core_port #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_i         (CORE),
      .init_done_i    (init_done),
      .req_valid_i    (core.req_valid),
      .req_ready_o    (core.req_ready),
      .req_i          (core.req),
      .snp_valid_o    (core.snp_valid),
      .snp_ready_i    (core.snp_ready),
      .snp_o          (core.snp),
      .snp_rsp_valid_i(core.snp_rsp_valid),
      .snp_rsp_ready_o(core.snp_rsp_ready),
      .snp_rsp_i      (core.snp_rsp),
      .rsp_valid_o    (core.rsp_valid),
      .rsp_ready_i    (core.rsp_ready),
      .rsp_o          (core.rsp),
      .wdata_valid_i  (core.wdata_valid),
      .wdata_ready_o  (core.wdata_ready),
      .wdata_i        (core.wdata),
      .ep_tx_valid_o  (tx_valid),
      .ep_tx_flit_o   (tx_flit),
      .ep_tx_ready_i  (tx_ready),
      .ep_rx_valid_i  (rx_valid),
      .ep_rx_flit_i   (rx_flit),
      .ep_rx_ready_o  (rx_ready),
      .event_o        (completion)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  longint      cycle;

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // core side record, sampled at every rising edge
  longint       snoop_cycles[$];
  cm_core_snp_t snoops      [$];
  longint       beat_cycles [$];
  cm_core_rsp_t beats       [$];
  int unsigned  meets;
  int unsigned  answers_due;

  // both handshakes are sampled before the answer count changes
  always @(posedge clk) begin
    bit answered;
    cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "watchdog expired");
    answered = core.snp_rsp_valid && core.snp_rsp_ready;
    if (rst_n) begin
      if (core.snp_valid && core.snp_ready) begin
        snoop_cycles.push_back(cycle);
        snoops.push_back(core.snp);
        answers_due++;
      end
      if (core.rsp_valid && core.rsp_ready) begin
        beat_cycles.push_back(cycle);
        beats.push_back(core.rsp);
      end
      if (answered) answers_due--;
      if (dut.u_snoop.answer_meets) meets++;
    end
  end

  // cycles in which both intakes carry a data beat, and both near answers of one request
  int unsigned both_data;
  int unsigned both_near;

  always @(posedge clk) begin
    if (rst_n && rx_valid[INTAKE_MESH] && rx_valid[INTAKE_LOCAL]) begin
      if (rx_flit[INTAKE_MESH].hdr.op == OP_RSP_DATA && rx_flit[INTAKE_LOCAL].hdr.op == OP_RSP_DATA)
      begin
        both_data++;
      end
      if (rx_flit[INTAKE_MESH].hdr.cls == CLASS_RSP && rx_flit[INTAKE_LOCAL].hdr.cls == CLASS_RSP &&
          rx_flit[INTAKE_MESH].hdr.txn == rx_flit[INTAKE_LOCAL].hdr.txn &&
          rx_flit[INTAKE_MESH].hdr.op != OP_CREDIT && rx_flit[INTAKE_LOCAL].hdr.op != OP_CREDIT &&
          !rx_flit[INTAKE_MESH].hdr.beat && !rx_flit[INTAKE_LOCAL].hdr.beat) begin
        both_near++;
      end
    end
  end

  // the L1 answers every snoop at once, clean and without keeping the line
  assign core.snp_rsp_valid = answers_due != 0;
  assign core.snp_rsp = '{dirty: 1'b0, keep: 1'b0};
  assign core.snp_ready = 1'b1;
  assign core.rsp_ready = 1'b1;
  assign tx_ready = '1;

  // request and response class flits sent by the adapter
  cm_hdr_t  requests[$];
  cm_flit_t answers [$];

  always @(posedge clk) begin
    if (rst_n && tx_valid[CLASS_REQ] && tx_ready[CLASS_REQ]) begin
      requests.push_back(tx_flit[CLASS_REQ].hdr);
    end
    if (rst_n && tx_valid[CLASS_RSP] && tx_ready[CLASS_RSP]) begin
      answers.push_back(tx_flit[CLASS_RSP]);
    end
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic idle_intakes();
    for (int intake = 0; intake < CORE_INTAKES; intake++) begin
      rx_valid[intake] = 1'b0;
      rx_flit[intake]  = '0;
    end
  endtask

  task automatic reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    core.req_valid = 1'b0;
    core.req = '0;
    core.held_valid = 1'b0;
    core.held_beat = '0;
    idle_intakes();
    clear_plan();
    step(3);
    rst_n = 1'b1;
    step(2);
    init_done = 1'b1;
    step(1);
    requests.delete();
    answers.delete();
    beat_cycles.delete();
    beats.delete();
    snoop_cycles.delete();
    snoops.delete();
    answers_due = 0;
  endtask

  // flits on the two intakes, one cycle at a time
  cm_flit_t plan[CORE_INTAKES][int];

  function automatic void clear_plan();
    for (int intake = 0; intake < CORE_INTAKES; intake++) plan[intake].delete();
  endfunction

  function automatic void place(input int intake, input int slot, input cm_hdr_t hdr,
                                input cm_data_t data = '0);
    if (plan[intake].exists(slot))
      $fatal(1, "two flits planned for intake %0d slot %0d", intake, slot);
    plan[intake][slot].hdr  = hdr;
    plan[intake][slot].data = data;
  endfunction

  task automatic play(input int first, input int last);
    for (int slot = first; slot <= last; slot++) begin
      for (int intake = 0; intake < CORE_INTAKES; intake++) begin
        rx_valid[intake] = plan[intake].exists(slot);
        rx_flit[intake]  = plan[intake].exists(slot) ? plan[intake][slot] : '0;
      end
      step(1);
    end
    idle_intakes();
    clear_plan();
  endtask

  function automatic cm_hdr_t header(input cm_class_e cls, input cm_op_e op, input cm_ep_t src,
                                     input cm_laddr_t addr);
    cm_hdr_t hdr;
    hdr = '0;
    hdr.cls = cls;
    hdr.op = op;
    hdr.src = src;
    hdr.dst = ep_core(CORE);
    hdr.addr = addr;
    hdr.core = CORE;
    hdr.last = 1'b1;
    return hdr;
  endfunction

  // intake that carries the flits of a source
  function automatic int intake_of(input cm_ep_t src);
    return (ep_is_yard(src) && ep_owner_core(src) == CORE) ? INTAKE_LOCAL : INTAKE_MESH;
  endfunction

  // a data answer of two beats, or a one-flit answer, from the cycle given
  function automatic void place_answer(input int slot, input cm_hdr_t hdr,
                                       input cm_data_t data[BEATS]);
    cm_hdr_t beat;
    beat = hdr;
    if (hdr.op == OP_RSP_DATA) begin
      beat.last = 1'b0;
      place(intake_of(hdr.src), slot, beat, data[0]);
      beat.beat = 1'b1;
      beat.last = 1'b1;
      place(intake_of(hdr.src), slot + 1, beat, data[1]);
    end else begin
      place(intake_of(hdr.src), slot, beat);
    end
  endfunction

  task automatic request(input cm_req_e op, input cm_laddr_t addr);
    core.req_valid = 1'b1;
    core.req.op = op;
    core.req.addr = addr;
    while (!core.req_ready) step(1);
    step(1);
    core.req_valid = 1'b0;
  endtask

  // the slot of the near probe sent for a line
  function automatic bit probe_of(input cm_laddr_t addr, output cm_txn_t txn);
    foreach (requests[index]) begin
      if (requests[index].op == OP_REQ_NEAR && requests[index].addr == addr) begin
        txn = requests[index].txn;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string case_name(input case_e kind, input place_e where);
    string name;
    case (kind)
      CASE_SHARER_READ_UNIQUE: name = "ReadUnique meets a sharer Invalidate";
      CASE_SHARER_UPGRADE: name = "Upgrade meets a sharer Invalidate";
      CASE_ORDERED_READ_SHARED: name = "ReadShared meets OP_INV_ORDERED";
      default: name = "ReadUnique meets OP_INV_ORDERED";
    endcase
    case (where)
      PLACE_HUB: return {name, ", both from the hub"};
      PLACE_SPLIT: return {name, ", snoop from the hub and answer from the yard"};
      default: return {name, ", snoop from the yard and answer from the hub"};
    endcase
  endfunction

  function automatic void check_idle(input string name);
    if (dut.u_rob.valid_q != '0) fail($sformatf("%s: request not retired", name));
  endfunction

  // One request of the core meets a snoop to its line, and the request's first answer follows
  // the snoop by the offset. An offset of one puts the answer in the snoop's ordering cycle, and
  // an offset of zero puts both in one cycle on the two intakes. The other near bank misses.
  task automatic run_case(input case_e kind, input place_e where, input int offset,
                          input cm_laddr_t addr);
    cm_bankset_t bankset;
    cm_txn_t     txn;
    cm_hdr_t     snoop;
    cm_hdr_t     answer;
    cm_hdr_t     miss;
    cm_ep_t      snooper;
    cm_ep_t      server;
    bit          ordered;
    bit          two_beats;
    bit          snoop_first;
    int unsigned meets_before;
    string       name;
    cm_data_t    data         [BEATS];
    reset();
    name = $sformatf("%s, offset %0d", case_name(kind, where), offset);
    meets_before = meets;
    data[0] = cm_data_t'(64'h0123_4567_89ab_cdef) << (8 * (offset - MIN_OFFSET)) ^
        cm_data_t'(where);
    data[1] = ~data[0];
    bankset = addr_bankset(addr, NUM_BANKSETS);
    ordered = kind == CASE_ORDERED_READ_SHARED || kind == CASE_ORDERED_READ_UNIQUE;
    two_beats = kind != CASE_SHARER_UPGRADE;
    snooper = (where == PLACE_CROSS) ? ep_yard(CORE, bankset) : ep_hub(bankset);
    server = (where == PLACE_SPLIT) ? ep_yard(CORE, bankset) : ep_hub(bankset);

    // the request and its near probe
    case (kind)
      CASE_SHARER_UPGRADE: request(REQ_UPGRADE, addr);
      CASE_ORDERED_READ_SHARED: request(REQ_READ_SHARED, addr);
      default: request(REQ_READ_UNIQUE, addr);
    endcase
    step(4);
    if (requests.size() != 1 || !probe_of(addr, txn)) begin
      fail($sformatf("%s: %0d request flits sent, one near probe expected", name, requests.size()));
      return;
    end

    snoop = header(ordered ? CLASS_RSP : CLASS_SNP, ordered ? OP_INV_ORDERED : OP_SNP_INVALIDATE,
                   snooper, addr);
    answer = header(CLASS_RSP, two_beats ? OP_RSP_DATA : OP_RSP_ACK, server, addr);
    answer.txn = txn;
    answer.state = (kind == CASE_ORDERED_READ_SHARED) ? MESI_S : MESI_M;
    miss = header(
        CLASS_RSP,
        OP_RSP_MISS,
        (server == ep_hub(
            bankset
        )) ? ep_yard(
            CORE, bankset
        ) : ep_hub(
            bankset
        ),
        addr
    );
    miss.txn = txn;

    place(intake_of(snooper), 0, snoop);
    place_answer(offset, answer, data);
    play(MIN_OFFSET, MAX_OFFSET + 1);
    place(intake_of(miss.src), 0, miss);
    play(0, 0);
    step(30);

    // the core has the snoop and every beat
    if (snoops.size() != 1 || snoops[0].addr != addr || snoops[0].op != SNP_INVALIDATE) begin
      fail($sformatf("%s: %0d snoops taken, one Invalidate expected", name, snoops.size()));
      return;
    end
    if (beats.size() != (two_beats ? 2 : 1)) begin
      fail($sformatf("%s: %0d response beats taken", name, beats.size()));
      return;
    end
    if (snoop_cycles[0] >= beat_cycles[0] && snoop_cycles[0] <= beat_cycles[$]) begin
      fail($sformatf(
           "%s: snoop taken in cycle %0d, response beats in cycles %0d to %0d",
           name,
           snoop_cycles[0],
           beat_cycles[0],
           beat_cycles[$]
           ));
    end

    // A request answered by the ordering cycle puts the snoop after its response. Otherwise the
    // sharer Invalidate and the ordered Invalidate rows deliver the snoop at once.
    snoop_first = offset >= 2;
    if (snoop_first != (snoop_cycles[0] < beat_cycles[0])) begin
      fail($sformatf(
           "%s: snoop taken %s the response, %s expected",
           name,
           (snoop_cycles[0] < beat_cycles[0]) ? "before" : "after",
           snoop_first ? "before" : "after"
           ));
    end
    foreach (beats[beat]) begin
      if (two_beats && (beats[beat].data != data[beat] || !beats[beat].has_data)) begin
        fail($sformatf("%s: beat %0d carries the wrong data", name, beat));
      end
      if (beats[beat].node != server) begin
        fail($sformatf("%s: beat %0d names node %0d", name, beat, beats[beat].node));
      end
    end

    // an answer one cycle after the snoop arrives in the cycle in which the snoop is ordered
    if (offset == 1 && meets == meets_before) begin
      fail($sformatf("%s: the answer did not meet the snoop's ordering", name));
    end

    step(10);
    check_idle(name);
  endtask

  // Two reads are answered with data on both intakes, the younger one shifted by the skew. The
  // responses must leave in request order with their own data, and both requests must retire.
  task automatic run_pair(input int skew, input cm_laddr_t older, input cm_laddr_t younger);
    cm_txn_t   txn  [2];
    cm_laddr_t addr [2];
    cm_hdr_t   hdr;
    cm_data_t  data [2] [BEATS];
    string     name;
    reset();
    name = $sformatf("two data answers on both intakes, skew %0d", skew);
    addr[0] = older;
    addr[1] = younger;
    request(REQ_READ_SHARED, addr[0]);
    request(REQ_READ_SHARED, addr[1]);
    step(4);
    for (int index = 0; index < 2; index++) begin
      if (!probe_of(addr[index], txn[index])) begin
        fail($sformatf("%s: no near probe for request %0d", name, index));
        return;
      end
      data[index][0] = {8{32'(index * 16 + skew + 100)}};
      data[index][1] = ~data[index][0];
    end

    // the older read is served by the hub and the younger by the yard
    hdr = header(CLASS_RSP, OP_RSP_DATA, ep_hub(addr_bankset(addr[0], NUM_BANKSETS)), addr[0]);
    hdr.txn = txn[0];
    hdr.state = MESI_E;
    place_answer(MAX_SKEW, hdr, data[0]);
    hdr =
        header(CLASS_RSP, OP_RSP_DATA, ep_yard(CORE, addr_bankset(addr[1], NUM_BANKSETS)), addr[1]);
    hdr.txn = txn[1];
    hdr.state = MESI_S;
    place_answer(MAX_SKEW + skew, hdr, data[1]);
    play(0, 2 * MAX_SKEW + 2);

    // both misses in one cycle
    hdr =
        header(CLASS_RSP, OP_RSP_MISS, ep_yard(CORE, addr_bankset(addr[0], NUM_BANKSETS)), addr[0]);
    hdr.txn = txn[0];
    place(INTAKE_LOCAL, 0, hdr);
    hdr = header(CLASS_RSP, OP_RSP_MISS, ep_hub(addr_bankset(addr[1], NUM_BANKSETS)), addr[1]);
    hdr.txn = txn[1];
    place(INTAKE_MESH, 0, hdr);
    play(0, 0);
    step(20);

    if (beats.size() != 4) begin
      fail($sformatf("%s: %0d response beats taken, 4 expected", name, beats.size()));
      return;
    end
    for (int index = 0; index < 4; index++) begin
      if (beats[index].data != data[index/2][index%2] || beats[index].last != (index % 2 == 1) ||
          beats[index].grant != ((index < 2) ? MESI_E : MESI_S)) begin
        fail($sformatf(
             "%s: beat %0d is not beat %0d of request %0d", name, index, index % 2, index / 2));
      end
    end
    if (requests.size() != 2) begin
      fail($sformatf("%s: %0d request flits sent, two near probes expected", name, requests.size()
           ));
    end
    check_idle(name);
  endtask

  // Both near banks miss in the same cycle on the two intakes, and the request must go far once.
  task automatic run_double_miss(input cm_laddr_t addr);
    cm_bankset_t bankset;
    cm_txn_t     txn;
    cm_hdr_t     hdr;
    cm_data_t    data    [BEATS];
    int unsigned far;
    reset();
    bankset = addr_bankset(addr, NUM_BANKSETS);
    request(REQ_READ_UNIQUE, addr);
    step(4);
    if (!probe_of(addr, txn)) begin
      fail("double miss: no near probe");
      return;
    end
    hdr = header(CLASS_RSP, OP_RSP_MISS, ep_yard(CORE, bankset), addr);
    hdr.txn = txn;
    place(INTAKE_LOCAL, 0, hdr);
    hdr.src = ep_hub(bankset);
    place(INTAKE_MESH, 0, hdr);
    play(0, 0);
    step(6);
    far = 0;
    foreach (requests[index]) begin
      if (requests[index].op == OP_REQ_FAR) begin
        far++;
        if (requests[index].dst != ep_locator(bankset) || requests[index].txn != txn) begin
          fail("double miss: far request to the wrong locator or slot");
        end
      end
    end
    if (far != 1) begin
      fail($sformatf("double miss: %0d far requests sent, one expected", far));
      return;
    end

    // another core's yard bank serves the forwarded request, and the locator returns its credit
    data[0] = {8{32'h5a5a_0001}};
    data[1] = {8{32'h5a5a_0002}};
    hdr = header(CLASS_RSP, OP_RSP_DATA, ep_yard(OTHER_CORE, bankset), addr);
    hdr.txn = txn;
    hdr.state = MESI_M;
    place_answer(1, hdr, data);
    hdr = header(CLASS_RSP, OP_CREDIT, ep_locator(bankset), addr);
    hdr.credit = CREDIT_LOC_REQ;
    place(INTAKE_MESH, 0, hdr);
    play(0, 2);
    step(20);
    if (beats.size() != 2 || beats[0].data != data[0] || beats[1].data != data[1]) begin
      fail("double miss: the far answer did not reach the core");
    end
    check_idle("double miss");
  endtask

  // Snoops and fences reach the adapter on both intakes in the same cycle, with no request of
  // this core to their lines. Each snoop reaches the core once and each is answered to its own
  // bank, and each fence is answered to its own bank.
  task automatic run_two_snoops(input cm_laddr_t line[2]);
    cm_hdr_t hdr;
    cm_ep_t  src [2];
    bit      seen[2];
    reset();
    src[0] = ep_hub(addr_bankset(line[0], NUM_BANKSETS));
    src[1] = ep_yard(CORE, addr_bankset(line[1], NUM_BANKSETS));

    // two Downgrades, then two fences, then an Invalidate and a fence together
    for (int index = 0; index < 2; index++) begin
      hdr = header(CLASS_SNP, OP_SNP_DOWNGRADE, src[index], line[index]);
      hdr.owner = 1'b1;
      place(intake_of(src[index]), 0, hdr);
      hdr = header(CLASS_SNP, OP_FENCE, src[index], line[index]);
      place(intake_of(src[index]), 1, hdr);
    end
    hdr = header(CLASS_SNP, OP_SNP_INVALIDATE, src[0], line[1]);
    place(intake_of(src[0]), 2, hdr);
    hdr = header(CLASS_SNP, OP_FENCE, src[1], line[0]);
    place(intake_of(src[1]), 2, hdr);
    play(0, 2);
    step(20);

    if (snoops.size() != 3) begin
      fail($sformatf("two snoops: %0d snoops taken, 3 expected", snoops.size()));
      return;
    end
    seen = '{default: 1'b0};
    for (int index = 0; index < 2; index++) begin
      if (snoops[index].op != SNP_DOWNGRADE || !snoops[index].owner) begin
        fail("two snoops: a Downgrade lost its kind or owner flag");
      end
      for (int line_index = 0; line_index < 2; line_index++) begin
        if (snoops[index].addr == line[line_index]) seen[line_index] = 1'b1;
      end
    end
    if (!seen[0] || !seen[1]) fail("two snoops: a Downgrade did not reach the core");
    if (snoops[2].op != SNP_INVALIDATE || snoops[2].addr != line[1]) begin
      fail("two snoops: the Invalidate did not reach the core last");
    end

    // three snoop answers and three fence answers, each to the bank that sent its message
    begin
      int unsigned snoop_answers;
      int unsigned fence_answers;
      snoop_answers = 0;
      fence_answers = 0;
      foreach (answers[index]) begin
        cm_hdr_t answer;
        answer = answers[index].hdr;
        if (answer.op == OP_SNP_RSP) begin
          snoop_answers++;
          if (!((answer.dst == src[0] && (answer.addr == line[0] || answer.addr == line[1])) ||
                (answer.dst == src[1] && answer.addr == line[1])) || answer.keep || answer.dirty) begin
            fail($sformatf(
                 "two snoops: snoop answer for line %h to endpoint %0d", answer.addr, answer.dst));
          end
        end else if (answer.op == OP_FENCE_ACK) begin
          fence_answers++;
          if (!((answer.dst == src[0] && answer.addr == line[0]) ||
                (answer.dst == src[1] && (answer.addr == line[0] || answer.addr == line[1])))) begin
            fail($sformatf(
                 "two snoops: fence answer for line %h to endpoint %0d", answer.addr, answer.dst));
          end
        end else begin
          fail($sformatf("two snoops: unexpected response flit, op %0d", answer.op));
        end
      end
      if (snoop_answers != 3 || fence_answers != 3) begin
        fail($sformatf(
             "two snoops: %0d snoop answers and %0d fence answers, 3 and 3 expected",
             snoop_answers,
             fence_answers
             ));
      end
    end
  endtask

  // Two WriteBacks are pulled in the same cycle, one by the hub and one by the yard, and both are
  // then acknowledged in one cycle. Each bank must get its own line's data, once.
  task automatic run_two_pulls(input cm_laddr_t line[2]);
    cm_txn_t  txn   [2];
    cm_ep_t   puller[2];
    cm_ep_t   other [2];
    cm_data_t data  [2] [BEATS];
    cm_hdr_t  hdr;
    reset();
    for (int index = 0; index < 2; index++) begin
      cm_bankset_t bankset;
      bankset = addr_bankset(line[index], NUM_BANKSETS);
      puller[index] = (index == 0) ? ep_hub(bankset) : ep_yard(CORE, bankset);
      other[index] = (index == 0) ? ep_yard(CORE, bankset) : ep_hub(bankset);
      data[index][0] = {8{32'(32'hc0de_0000 + index)}};
      data[index][1] = {8{32'(32'hbeef_0000 + index)}};
      request(REQ_WRITEBACK, line[index]);
      for (int beat = 0; beat < BEATS; beat++) begin
        core.held_valid = 1'b1;
        core.held_beat = '{
            kind: WDATA_WRITEBACK,
            data: data[index][beat],
            poison: 1'b0,
            last: beat == BEATS - 1
        };
        while (!core.wdata_ready) step(1);
        step(1);
      end
      core.held_valid = 1'b0;
    end
    step(4);
    for (int index = 0; index < 2; index++) begin
      if (!probe_of(line[index], txn[index])) begin
        fail($sformatf("two pulls: no near probe for WriteBack %0d", index));
        return;
      end
      hdr = header(CLASS_RSP, OP_RSP_PULL, puller[index], line[index]);
      hdr.txn = txn[index];
      place(intake_of(puller[index]), 0, hdr);
      hdr = header(CLASS_RSP, OP_RSP_MISS, other[index], line[index]);
      hdr.txn = txn[index];
      place(intake_of(other[index]), 1, hdr);
    end
    play(0, 1);
    step(12);
    for (int index = 0; index < 2; index++) begin
      hdr = header(CLASS_RSP, OP_RSP_ACK, puller[index], line[index]);
      hdr.txn = txn[index];
      hdr.state = MESI_I;
      place(intake_of(puller[index]), 0, hdr);
    end
    play(0, 0);
    step(20);

    if (answers.size() != 4) begin
      fail($sformatf("two pulls: %0d response flits sent, 4 expected", answers.size()));
      return;
    end
    for (int index = 0; index < 4; index += 2) begin
      int owner;
      owner = (answers[index].hdr.dst == puller[0]) ? 0 : 1;
      if (answers[index].hdr.op != OP_WB_DATA || answers[index+1].hdr.op != OP_WB_DATA ||
          answers[index].hdr.dst != puller[owner] || answers[index+1].hdr.dst != puller[owner] ||
          answers[index].hdr.addr != line[owner] || answers[index].hdr.beat ||
          !answers[index+1].hdr.beat || answers[index].data != data[owner][0] ||
          answers[index+1].data != data[owner][1]) begin
        fail($sformatf(
             "two pulls: flits %0d and %0d are not the data of one pulled WriteBack",
             index,
             index + 1
             ));
      end
    end
    if (answers[0].hdr.dst == answers[2].hdr.dst) fail("two pulls: one bank got both lines");
    if (beats.size() != 2 || beats[0].has_data || beats[1].has_data) begin
      fail($sformatf("two pulls: %0d completions taken, 2 expected", beats.size()));
    end
    check_idle("two pulls");
    if (dut.u_wb.busy_q != '0) fail("two pulls: a WriteBack buffer stayed busy");
  endtask

  // Three fences wait for the near probes of their lines, so one fence entry is left. A fence on
  // each intake then arrives in one cycle. The mesh intake takes the last entry, and the local
  // intake stays not ready for the snoop class until two entries are free, one of them for the
  // mesh intake. Every fence is answered to its own bank, and a waiting fence only after both
  // near answers of its probe.
  task automatic run_fence_last_entry();
    cm_laddr_t line        [5];
    cm_ep_t    src         [5];
    cm_txn_t   txn         [3];
    cm_hdr_t   local_fence;
    bit        local_taken;
    reset();
    for (int index = 0; index < 5; index++) begin
      line[index] = cm_laddr_t'(34'h0_0aa0_0000 + 34'(4 * index));
      src[index] = (index == 4) ? ep_yard(CORE, addr_bankset(line[index], NUM_BANKSETS)) :
          ep_hub(addr_bankset(line[index], NUM_BANKSETS));
    end
    for (int index = 0; index < 3; index++) request(REQ_READ_SHARED, line[index]);
    step(4);
    for (int index = 0; index < 3; index++) begin
      if (!probe_of(line[index], txn[index])) begin
        fail($sformatf("last fence entry: no near probe for line %0d", index));
        return;
      end
      place(INTAKE_MESH, index, header(CLASS_SNP, OP_FENCE, src[index], line[index]));
    end
    play(0, 2);
    step(2);

    // one entry left, and it belongs to the mesh intake
    if (rx_ready[INTAKE_MESH][CLASS_SNP] !== 1'b1) begin
      fail("last fence entry: mesh intake not ready with one entry free");
    end
    if (rx_ready[INTAKE_LOCAL][CLASS_SNP] !== 1'b0) begin
      fail("last fence entry: local intake ready although the one free entry is the mesh's");
    end

    // The local fence is offered as the edge node would, only while its intake is ready. The
    // fence without a probe frees its entry again, which leaves the local intake not ready.
    local_fence = header(CLASS_SNP, OP_FENCE, src[4], line[4]);
    rx_valid[INTAKE_MESH] = 1'b1;
    rx_flit[INTAKE_MESH] = '{hdr: header(CLASS_SNP, OP_FENCE, src[3], line[3]), data: '0};
    offer_fence(local_fence, 12, local_taken);
    if (local_taken) fail("last fence entry: local fence taken with one entry free");
    if (fence_acks() != 1) begin
      fail($sformatf(
           "last fence entry: %0d fences answered, only the probe-free one expected", fence_acks()
           ));
    end

    // the first probe is answered, its fence leaves and the local fence gets an entry
    answer_probe(line[0], txn[0], src[0], 0);
    step(4);
    offer_fence(local_fence, 12, local_taken);
    if (!local_taken) begin
      fail("last fence entry: the local fence was never taken");
      return;
    end
    step(4);
    if (fence_acks() != 3) begin
      fail($sformatf(
           "last fence entry: %0d fences answered before the last two probes, 3 expected",
           fence_acks()
           ));
    end

    answer_probe(line[1], txn[1], src[1], 1);
    answer_probe(line[2], txn[2], src[2], 2);
    step(20);
    foreach (answers[index]) begin
      if (answers[index].hdr.op == OP_FENCE_ACK) begin
        bit known;
        known = 1'b0;
        for (int fence = 0; fence < 5; fence++) begin
          if (answers[index].hdr.addr == line[fence] && answers[index].hdr.dst == src[fence]) begin
            known = 1'b1;
          end
        end
        if (!known) begin
          fail($sformatf(
               "last fence entry: fence answer for line %h to endpoint %0d",
               answers[index].hdr.addr,
               answers[index].hdr.dst
               ));
        end
      end
    end
    if (fence_acks() != 5) begin
      fail($sformatf("last fence entry: %0d fences answered, 5 expected", fence_acks()));
    end
    if (beats.size() != 6) begin
      fail($sformatf("last fence entry: %0d response beats taken, 6 expected", beats.size()));
    end
    check_idle("last fence entry");
  endtask

  function automatic int unsigned fence_acks();
    int unsigned count;
    count = 0;
    foreach (answers[index]) if (answers[index].hdr.op == OP_FENCE_ACK) count++;
    return count;
  endfunction

  // a fence on the local intake, offered only while that intake is ready for the snoop class
  task automatic offer_fence(input cm_hdr_t fence, input int cycles, output bit taken);
    taken = 1'b0;
    for (int wait_cycle = 0; wait_cycle < cycles && !taken; wait_cycle++) begin
      rx_valid[INTAKE_LOCAL] = rx_ready[INTAKE_LOCAL][CLASS_SNP];
      rx_flit[INTAKE_LOCAL] = '{hdr: fence, data: '0};
      taken = rx_valid[INTAKE_LOCAL];
      step(1);
      rx_valid[INTAKE_MESH] = 1'b0;
    end
    idle_intakes();
  endtask

  // a near probe answered with data by the hub and with a miss by the yard
  task automatic answer_probe(input cm_laddr_t addr, input cm_txn_t txn, input cm_ep_t hub,
                              input int index);
    cm_hdr_t  hdr;
    cm_data_t data[BEATS];
    data[0] = {8{32'(32'hfe00_0000 + index)}};
    data[1] = ~data[0];
    hdr = header(CLASS_RSP, OP_RSP_DATA, hub, addr);
    hdr.txn = txn;
    hdr.state = MESI_E;
    place_answer(0, hdr, data);
    hdr = header(CLASS_RSP, OP_RSP_MISS, ep_yard(CORE, addr_bankset(addr, NUM_BANKSETS)), addr);
    hdr.txn = txn;
    place(INTAKE_LOCAL, 0, hdr);
    play(0, 1);
  endtask

  // A ReadShared is served by one near bank while the other bank's answer is still owed. A fence
  // for its line from the owing bank, arriving before or after the serving answer, must wait
  // until the owed answer arrives, because a fence is answered only once both banks have answered
  // every earlier near probe of the line. The request retires only after both near answers.
  task automatic run_fence_one_owed(input bit yard_serves, input bit fence_first);
    cm_laddr_t   line;
    cm_txn_t     txn;
    cm_bankset_t bankset;
    cm_ep_t      server;
    cm_ep_t      owing;
    cm_hdr_t     hdr;
    cm_hdr_t     fence;
    cm_data_t    data    [BEATS];
    string       served;
    string       owed;
    string       order;
    string       name;
    reset();
    served = "hub";
    owed   = "yard";
    order  = "after";
    if (yard_serves) begin
      served = "yard";
      owed   = "hub";
    end
    if (fence_first) order = "before";
    name = $sformatf("fence with the %s answer owed, fence %s the %s answer", owed, order, served);
    line = cm_laddr_t'(34'h0_0cc0_0000 + 34'(4 * (2 * int'(yard_serves) + int'(fence_first))));
    bankset = addr_bankset(line, NUM_BANKSETS);
    server = yard_serves ? ep_yard(CORE, bankset) : ep_hub(bankset);
    owing = yard_serves ? ep_hub(bankset) : ep_yard(CORE, bankset);
    data[0] = {8{32'(32'h6e00_0000 + 2 * int'(yard_serves) + int'(fence_first))}};
    data[1] = ~data[0];
    request(REQ_READ_SHARED, line);
    step(4);
    if (!probe_of(line, txn)) begin
      fail($sformatf("%s: no near probe", name));
      return;
    end
    fence = header(CLASS_SNP, OP_FENCE, owing, line);
    hdr = header(CLASS_RSP, OP_RSP_DATA, server, line);
    hdr.txn = txn;
    hdr.state = MESI_E;

    // the fence and the serving answer, in the order given
    if (rx_ready[intake_of(owing)][CLASS_SNP] !== 1'b1) begin
      fail($sformatf("%s: intake of the fence not ready", name));
      return;
    end
    if (fence_first) begin
      place(intake_of(owing), 0, fence);
      play(0, 0);
      step(4);
      if (fence_acks() != 0) fail($sformatf("%s: fence answered before any near answer", name));
      place_answer(0, hdr, data);
      play(0, 1);
    end else begin
      place_answer(0, hdr, data);
      play(0, 1);
      step(2);
      place(intake_of(owing), 0, fence);
      play(0, 0);
    end
    step(12);

    // the request is answered, but one near answer is still owed
    if (beats.size() != 2 || beats[0].data != data[0] || beats[1].data != data[1]) begin
      fail($sformatf("%s: %0d response beats taken, the served data expected", name, beats.size()));
    end
    if (fence_acks() != 0) begin
      fail($sformatf("%s: fence answered while a near answer is owed", name));
    end
    if (dut.u_rob.valid_q == '0) begin
      fail($sformatf("%s: request retired while a near answer is owed", name));
    end

    // the owed miss arrives, and only now the fence leaves
    hdr = header(CLASS_RSP, OP_RSP_MISS, owing, line);
    hdr.txn = txn;
    place(intake_of(owing), 0, hdr);
    play(0, 0);
    step(12);
    if (fence_acks() != 1) begin
      fail($sformatf("%s: %0d fences answered after the owed answer, 1 expected", name, fence_acks()
           ));
    end
    foreach (answers[index]) begin
      if (answers[index].hdr.op == OP_FENCE_ACK &&
          (answers[index].hdr.dst != owing || answers[index].hdr.addr != line)) begin
        fail($sformatf(
             "%s: fence answer for line %h to endpoint %0d",
             name,
             answers[index].hdr.addr,
             answers[index].hdr.dst
             ));
      end
    end
    if (requests.size() != 1) begin
      fail($sformatf("%s: %0d request flits sent, one near probe expected", name, requests.size()));
    end
    check_idle(name);
  endtask

  // A ReadUnique misses both near banks and its line is filled into the own yard bank, which
  // forwards the beats as they come. An owner Invalidate from that bank reaches the adapter
  // between the two beats. With an older response missing, the grant is lowered to I, the core
  // takes the Invalidate ahead of the response and the snoop answer clears the core's bit. With
  // every older response present, the Invalidate follows the response's last beat and the grant
  // stays M. Both beats carry poison, which must reach the core.
  task automatic run_forward_split(input bit older_missing);
    cm_laddr_t   line    [2];
    cm_txn_t     txn     [2];
    cm_bankset_t bankset;
    cm_ep_t      yard;
    cm_ep_t      hub;
    cm_hdr_t     hdr;
    cm_data_t    data    [2] [BEATS];
    int          first;
    string       name;
    reset();
    name = older_missing ? "forwarded beats split by an owner Invalidate, older missing" :
        "forwarded beats split by an owner Invalidate";
    line[0] = cm_laddr_t'(34'h0_0bb0_0000);
    line[1] = cm_laddr_t'(34'h0_0bb0_0004);
    bankset = addr_bankset(line[1], NUM_BANKSETS);
    yard = ep_yard(CORE, bankset);
    hub = ep_hub(bankset);
    for (int index = 0; index < 2; index++) begin
      data[index][0] = {8{32'(32'h7100_0000 + 16 * index)}};
      data[index][1] = ~data[index][0];
    end
    request(REQ_READ_SHARED, line[0]);
    request(REQ_READ_UNIQUE, line[1]);
    step(4);
    for (int index = 0; index < 2; index++) begin
      if (!probe_of(line[index], txn[index])) begin
        fail($sformatf("%s: no near probe for request %0d", name, index));
        return;
      end
    end

    // the older read is served by the hub at once unless it is to stay missing
    first = 0;
    if (!older_missing) begin
      hdr = header(CLASS_RSP, OP_RSP_DATA, hub, line[0]);
      hdr.txn = txn[0];
      hdr.state = MESI_E;
      place_answer(0, hdr, data[0]);
      hdr = header(CLASS_RSP, OP_RSP_MISS, yard, line[0]);
      hdr.txn = txn[0];
      place(INTAKE_LOCAL, 0, hdr);
      first = 2;
    end

    // both near banks miss the ReadUnique, which goes far
    hdr = header(CLASS_RSP, OP_RSP_MISS, yard, line[1]);
    hdr.txn = txn[1];
    place(INTAKE_LOCAL, first + 1, hdr);
    hdr.src = hub;
    place(INTAKE_MESH, first + 1, hdr);
    play(0, first + 1);
    step(6);
    if (requests[$].op != OP_REQ_FAR || requests[$].txn != txn[1]) begin
      fail($sformatf("%s: no far request for the ReadUnique", name));
      return;
    end

    // beat 0, the Invalidate of the installed line, then beat 1, all from the yard bank
    hdr = header(CLASS_RSP, OP_RSP_DATA, yard, line[1]);
    hdr.txn = txn[1];
    hdr.state = MESI_M;
    hdr.miss = 1'b1;
    hdr.poison = 1'b1;
    hdr.last = 1'b0;
    place(INTAKE_LOCAL, 0, hdr, data[1][0]);
    hdr.beat = 1'b1;
    hdr.last = 1'b1;
    place(INTAKE_LOCAL, 6, hdr, data[1][1]);
    hdr = header(CLASS_SNP, OP_SNP_INVALIDATE, yard, line[1]);
    hdr.owner = 1'b1;
    place(INTAKE_LOCAL, 2, hdr);
    hdr = header(CLASS_RSP, OP_CREDIT, ep_locator(bankset), line[1]);
    hdr.credit = CREDIT_LOC_REQ;
    place(INTAKE_MESH, 3, hdr);
    play(0, 6);
    step(10);

    // the older read is answered last when it was missing
    if (older_missing) begin
      hdr = header(CLASS_RSP, OP_RSP_DATA, hub, line[0]);
      hdr.txn = txn[0];
      hdr.state = MESI_E;
      place_answer(0, hdr, data[0]);
      hdr = header(CLASS_RSP, OP_RSP_MISS, yard, line[0]);
      hdr.txn = txn[0];
      place(INTAKE_LOCAL, 0, hdr);
      play(0, 1);
    end
    step(20);

    if (beats.size() != 4 || snoops.size() != 1) begin
      fail($sformatf(
           "%s: %0d beats and %0d snoops taken, 4 and 1 expected", name, beats.size(), snoops.size()
           ));
      return;
    end
    for (int index = 0; index < 4; index++) begin
      if (beats[index].data != data[index/2][index%2] || beats[index].last != (index % 2 == 1)) begin
        fail($sformatf(
             "%s: beat %0d is not beat %0d of request %0d", name, index, index % 2, index / 2));
      end
    end
    if (!beats[2].poison || !beats[3].poison)
      fail($sformatf("%s: a poisoned beat lost its poison", name));
    if (snoops[0].addr != line[1] || snoops[0].op != SNP_INVALIDATE) begin
      fail($sformatf("%s: the Invalidate did not reach the core", name));
    end
    if (older_missing) begin
      if (snoop_cycles[0] >= beat_cycles[2]) begin
        fail($sformatf(
             "%s: Invalidate taken in cycle %0d, after the first beat in cycle %0d",
             name,
             snoop_cycles[0],
             beat_cycles[2]
             ));
      end
      if (beats[2].grant != MESI_I || beats[3].grant != MESI_I) begin
        fail($sformatf("%s: grant %0d kept, I expected", name, beats[2].grant));
      end
    end else begin
      if (snoop_cycles[0] <= beat_cycles[3]) begin
        fail($sformatf(
             "%s: Invalidate taken in cycle %0d, before the last beat in cycle %0d",
             name,
             snoop_cycles[0],
             beat_cycles[3]
             ));
      end
      if (beats[2].grant != MESI_M || beats[3].grant != MESI_M) begin
        fail($sformatf("%s: grant %0d, M expected", name, beats[2].grant));
      end
    end
    begin
      int unsigned snoop_answers;
      snoop_answers = 0;
      foreach (answers[index]) begin
        if (answers[index].hdr.op == OP_SNP_RSP) begin
          snoop_answers++;
          if (answers[index].hdr.dst != yard || answers[index].hdr.addr != line[1] ||
              answers[index].hdr.keep || answers[index].hdr.dirty) begin
            fail($sformatf(
                 "%s: snoop answer to endpoint %0d with keep %0d",
                 name,
                 answers[index].hdr.dst,
                 answers[index].hdr.keep
                 ));
          end
        end
      end
      if (snoop_answers != 1)
        fail($sformatf("%s: %0d snoop answers, 1 expected", name, snoop_answers));
    end
    check_idle(name);
  endtask

  // the first free cycle of an intake at or after a slot
  function automatic int free_slot(input int intake, input int from);
    int slot;
    slot = from;
    while (plan[intake].exists(slot)) slot++;
    return slot;
  endfunction

  // Random rounds of reads, each served by its yard bank, its hub bank or, after two misses, a
  // far bank, with every answer flit at a random cycle on the intake of its bank. Every read must
  // reach the core in request order with its own data, and every request must retire.
  task automatic run_random(input int round);
    int unsigned count;
    cm_laddr_t   addr    [ROB_DEPTH];
    cm_txn_t     txn     [ROB_DEPTH];
    int          server  [ROB_DEPTH];
    cm_ep_t      far_bank[ROB_DEPTH];
    cm_data_t    data    [ROB_DEPTH] [BEATS];
    int          last;
    string       name;
    reset();
    name  = $sformatf("random round %0d", round);
    count = 2 + $urandom_range(14);
    for (int index = 0; index < int'(count); index++) begin
      addr[index] = cm_laddr_t'({$urandom, 8'(index)});
      server[index] = $urandom_range(2);
      far_bank[index] = $urandom_range(1) ?
          ep_yard(OTHER_CORE, addr_bankset(addr[index], NUM_BANKSETS)) :
          ep_yard(CORE, addr_bankset(addr[index], NUM_BANKSETS));
      data[index][0] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      data[index][1] = ~data[index][0];
      request(REQ_READ_SHARED, addr[index]);
    end
    step(4);

    // Near answers, the serving bank's data or a miss from each bank, for every probe sent so
    // far. Probes wait for their credits, which the answers return.
    begin
      bit near_done[ROB_DEPTH];
      int waits;
      near_done = '{default: 1'b0};
      waits = 0;
      for (int pending = int'(count); pending > 0;) begin
        last = -1;
        for (int index = 0; index < int'(count); index++) begin
          cm_bankset_t bankset;
          cm_hdr_t     hdr;
          int          slot;
          if (near_done[index] || !probe_of(addr[index], txn[index])) continue;
          near_done[index] = 1'b1;
          pending--;
          bankset = addr_bankset(addr[index], NUM_BANKSETS);
          for (int bank = 0; bank < 2; bank++) begin
            hdr = header(
                CLASS_RSP,
                OP_RSP_MISS,
                (bank == 0) ? ep_yard(
                    CORE, bankset
                ) : ep_hub(
                    bankset
                ),
                addr[index]
            );
            hdr.txn = txn[index];
            slot = free_slot(intake_of(hdr.src), $urandom_range(24));
            if (server[index] == bank) begin
              hdr.op = OP_RSP_DATA;
              hdr.state = MESI_E;
              hdr.last = 1'b0;
              place(intake_of(hdr.src), slot, hdr, data[index][0]);
              hdr.beat = 1'b1;
              hdr.last = 1'b1;
              slot = free_slot(intake_of(hdr.src), slot + 1 + $urandom_range(2));
              place(intake_of(hdr.src), slot, hdr, data[index][1]);
            end else begin
              place(intake_of(hdr.src), slot, hdr);
            end
            if (slot > last) last = slot;
          end
        end
        if (last >= 0) play(0, last);
        step(4);
        waits++;
        if (waits > 100) begin
          fail($sformatf("%s: %0d reads never sent a near probe", name, pending));
          return;
        end
      end
    end
    step(4);

    // Far answers and locator credits for the reads that both near banks missed. A far request
    // waits for a locator credit, which the credits of earlier far requests return.
    begin
      bit far_done[ROB_DEPTH];
      int waits;
      int open_reads;
      far_done = '{default: 1'b1};
      waits = 0;
      open_reads = 0;
      for (int index = 0; index < int'(count); index++) begin
        far_done[index] = (server[index] != 2);
        if (!far_done[index]) open_reads++;
      end
      while (open_reads != 0) begin
        last = -1;
        for (int index = 0; index < int'(count); index++) begin
          int      far;
          cm_hdr_t hdr;
          int      slot;
          far = 0;
          foreach (requests[request_index]) begin
            if (requests[request_index].op == OP_REQ_FAR &&
                requests[request_index].txn == txn[index]) begin
              far++;
            end
          end
          if (far > ((server[index] == 2) ? 1 : 0)) begin
            fail($sformatf("%s: read %0d sent %0d far requests", name, index, far));
            return;
          end
          if (far_done[index] || far == 0) continue;
          far_done[index] = 1'b1;
          open_reads--;
          hdr = header(CLASS_RSP, OP_RSP_DATA, far_bank[index], addr[index]);
          hdr.txn = txn[index];
          hdr.state = MESI_E;
          hdr.last = 1'b0;
          slot = free_slot(intake_of(hdr.src), $urandom_range(12));
          place(intake_of(hdr.src), slot, hdr, data[index][0]);
          hdr.beat = 1'b1;
          hdr.last = 1'b1;
          slot = free_slot(intake_of(hdr.src), slot + 1 + $urandom_range(2));
          place(intake_of(hdr.src), slot, hdr, data[index][1]);
          if (slot > last) last = slot;
          hdr = header(CLASS_RSP, OP_CREDIT, ep_locator(addr_bankset(addr[index], NUM_BANKSETS)),
                       addr[index]);
          hdr.credit = CREDIT_LOC_REQ;
          slot = free_slot(INTAKE_MESH, $urandom_range(12));
          place(INTAKE_MESH, slot, hdr);
          if (slot > last) last = slot;
        end
        if (last >= 0) play(0, last);
        step(4);
        waits++;
        if (waits > 100) begin
          fail($sformatf("%s: a read missed by both near banks never went far", name));
          return;
        end
      end
    end
    step(80);

    if (beats.size() != 2 * count) begin
      fail($sformatf("%s: %0d beats taken, %0d expected", name, beats.size(), 2 * count));
      return;
    end
    for (int index = 0; index < int'(2 * count); index++) begin
      if (beats[index].data != data[index/2][index%2] || beats[index].last != (index % 2 == 1)) begin
        fail($sformatf("%s: beat %0d is not beat %0d of read %0d", name, index, index % 2, index / 2
             ));
        return;
      end
    end
    check_idle(name);
  endtask

  // every case at every offset and placement, each on a line of its own
  initial begin
    cm_laddr_t   addr;
    cm_laddr_t   lines [2];
    int unsigned cases;
    errors = 0;
    cycle  = 0;
    meets  = 0;
    cases  = 0;
    for (
        int kind = int'(CASE_SHARER_READ_UNIQUE); kind <= int'(CASE_ORDERED_READ_UNIQUE); kind++
    ) begin
      for (int where = int'(PLACE_HUB); where <= int'(PLACE_CROSS); where++) begin
        for (int offset = MIN_OFFSET; offset <= MAX_OFFSET; offset++) begin
          // one intake cannot carry the snoop and a beat in the same cycle
          if (where == int'(PLACE_HUB) &&
              (offset == 0 || (offset == -1 && kind != int'(CASE_SHARER_UPGRADE)))) begin
            continue;
          end
          addr = cm_laddr_t'(34'h0_1234_5600 + 34'(kind * 256 + where * 64 + offset + 8));
          run_case(case_e'(kind), place_e'(where), offset, addr);
          cases++;
        end
      end
    end
    for (int skew = -MAX_SKEW; skew <= MAX_SKEW; skew++) begin
      run_pair(skew, cm_laddr_t'(34'h0_0abc_0100 + 34'(skew + 8)),
               cm_laddr_t'(34'h0_0abc_0201 + 34'(skew + 8)));
      cases++;
    end
    run_double_miss(cm_laddr_t'(34'h0_0def_0042));
    lines[0] = cm_laddr_t'(34'h0_0fed_0010);
    lines[1] = cm_laddr_t'(34'h0_0fed_0021);
    run_two_snoops(lines);
    run_two_pulls(lines);
    run_fence_last_entry();
    for (int serves = 0; serves < 2; serves++) begin
      for (int first = 0; first < 2; first++) run_fence_one_owed(serves != 0, first != 0);
    end
    run_forward_split(1'b1);
    run_forward_split(1'b0);
    cases += 10;
    for (int round = 0; round < 40; round++) begin
      run_random(round);
      cases++;
    end
    $display("%0d cases, %0d snoop orderings met the first answer of their request", cases, meets);
    $display("%0d cycles with data beats on both intakes, %0d with both near answers of a request",
             both_data, both_near);
    if (both_data == 0 || both_near == 0) fail("the intakes never carried two answers at once");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
