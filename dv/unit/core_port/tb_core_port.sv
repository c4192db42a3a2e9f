module tb_core_port;

  import cm_pkg::*;
  import cm_core_port_pkg::*;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned NUM_BANKSETS = 2;
  localparam int unsigned BANK_KB = 32;
  localparam cm_core_t CORE = cm_core_t'(1);
  localparam int MIN_OFFSET = -3;
  localparam int MAX_OFFSET = 4;

  typedef enum int {
    CASE_SHARER_READ_UNIQUE,
    CASE_SHARER_UPGRADE,
    CASE_ORDERED_READ_SHARED,
    CASE_ORDERED_READ_UNIQUE
  } case_e;

  logic                        clk;
  logic                        rst_n;
  logic                        init_done;
  logic      [NUM_CLASSES-1:0] tx_valid;
  cm_flit_t                    tx_flit    [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] tx_ready;
  logic                        rx_valid;
  cm_flit_t                    rx_flit;
  logic      [NUM_CLASSES-1:0] rx_ready;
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
  longint      snoop_cycle;
  longint      beat_cycles      [$];
  cm_data_t    beat_data        [$];
  int unsigned snoops_taken;
  int unsigned meets;
  bit          snoop_answer_due;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) $fatal(1, "watchdog expired");
    if (rst_n) begin
      if (core.snp_valid && core.snp_ready) begin
        snoops_taken++;
        snoop_cycle = cycle;
        snoop_answer_due = 1'b1;
      end
      if (core.rsp_valid && core.rsp_ready) begin
        beat_cycles.push_back(cycle);
        beat_data.push_back(core.rsp.data);
      end
      if (core.snp_rsp_valid && core.snp_rsp_ready) snoop_answer_due = 1'b0;
      if (dut.u_snoop.answer_meets) meets++;
    end
  end

  // the L1 answers every snoop at once, clean and without keeping the line
  assign core.snp_rsp_valid = snoop_answer_due;
  assign core.snp_rsp = '{dirty: 1'b0, keep: 1'b0};
  assign core.snp_ready = 1'b1;
  assign core.rsp_ready = 1'b1;
  assign core.held_valid = 1'b0;
  assign core.held_beat = '0;
  assign tx_ready = '1;

  // near probes sent by the adapter
  cm_hdr_t probes[$];

  always @(posedge clk) begin
    if (rst_n && tx_valid[CLASS_REQ] && tx_ready[CLASS_REQ]) begin
      probes.push_back(tx_flit[CLASS_REQ].hdr);
    end
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    core.req_valid = 1'b0;
    core.req = '0;
    rx_valid = 1'b0;
    rx_flit = '0;
    step(3);
    rst_n = 1'b1;
    step(2);
    init_done = 1'b1;
    step(1);
    probes.delete();
    beat_cycles.delete();
    beat_data.delete();
    snoops_taken = 0;
    snoop_answer_due = 1'b0;
  endtask

  // one flit into the adapter in the next cycle
  task automatic receive(input cm_hdr_t hdr, input cm_data_t data = '0);
    rx_valid = 1'b1;
    rx_flit.hdr = hdr;
    rx_flit.data = data;
    step(1);
    rx_valid = 1'b0;
    rx_flit  = '0;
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

  function automatic string case_name(input case_e kind);
    case (kind)
      CASE_SHARER_READ_UNIQUE: return "ReadUnique meets a sharer Invalidate";
      CASE_SHARER_UPGRADE: return "Upgrade meets a sharer Invalidate";
      CASE_ORDERED_READ_SHARED: return "ReadShared meets OP_INV_ORDERED";
      default: return "ReadUnique meets OP_INV_ORDERED";
    endcase
  endfunction

  // One request of the core meets a snoop to its line, and the request's first answer follows
  // the snoop by the offset. An offset of one puts the answer in the snoop's ordering cycle. The
  // answer comes from the hub, and the yard's near answer is a miss.
  task automatic run_case(input case_e kind, input int offset, input cm_laddr_t addr);
    cm_bankset_t bankset;
    cm_txn_t     txn;
    cm_hdr_t     snoop;
    cm_hdr_t     answer;
    cm_hdr_t     miss;
    bit          ordered;
    bit          two_beats;
    longint      first_beat;
    longint      last_beat;
    int unsigned meets_before;
    cm_data_t    data         [BEATS];
    reset();
    meets_before = meets;
    data[0] = cm_data_t'(64'h0123_4567_89ab_cdef) << (8 * (offset - MIN_OFFSET));
    data[1] = ~data[0];
    bankset = addr_bankset(addr, NUM_BANKSETS);
    ordered = kind == CASE_ORDERED_READ_SHARED || kind == CASE_ORDERED_READ_UNIQUE;
    two_beats = kind != CASE_SHARER_UPGRADE;

    // the request and its near probe
    core.req_valid = 1'b1;
    core.req.addr = addr;
    case (kind)
      CASE_SHARER_UPGRADE: core.req.op = REQ_UPGRADE;
      CASE_ORDERED_READ_SHARED: core.req.op = REQ_READ_SHARED;
      default: core.req.op = REQ_READ_UNIQUE;
    endcase
    while (!core.req_ready) step(1);
    step(1);
    core.req_valid = 1'b0;
    step(4);
    if (probes.size() != 1 || probes[0].op != OP_REQ_NEAR) begin
      fail($sformatf(
           "%s: %0d request flits sent, one near probe expected", case_name(kind), probes.size()));
      return;
    end
    txn = probes[0].txn;

    snoop = header(
        ordered ? CLASS_RSP : CLASS_SNP,
        ordered ? OP_INV_ORDERED : OP_SNP_INVALIDATE,
        ep_hub(
            bankset
        ),
        addr
    );
    answer = header(CLASS_RSP, two_beats ? OP_RSP_DATA : OP_RSP_ACK, ep_hub(bankset), addr);
    answer.txn = txn;
    answer.state = (kind == CASE_ORDERED_READ_SHARED) ? MESI_S : MESI_M;
    answer.last = !two_beats;
    miss = header(CLASS_RSP, OP_RSP_MISS, ep_yard(CORE, bankset), addr);
    miss.txn = txn;

    // the snoop and the answer, one flit per cycle in the order the offset gives
    for (int slot = MIN_OFFSET; slot <= MAX_OFFSET + 1; slot++) begin
      if (slot == 0) begin
        receive(snoop);
      end else if (slot == offset) begin
        receive(answer, data[0]);
      end else if (two_beats && slot == offset + 1) begin
        answer.beat = 1'b1;
        answer.last = 1'b1;
        receive(answer, data[1]);
      end else begin
        step(1);
      end
    end
    receive(miss);
    step(30);

    // the core has the snoop and every beat
    if (snoops_taken != 1) begin
      fail($sformatf("%s, offset %0d: %0d snoops taken", case_name(kind), offset, snoops_taken));
      return;
    end
    if (beat_cycles.size() != (two_beats ? 2 : 1)) begin
      fail($sformatf(
           "%s, offset %0d: %0d response beats taken", case_name(kind), offset, beat_cycles.size()
           ));
      return;
    end
    first_beat = beat_cycles[0];
    last_beat  = beat_cycles[beat_cycles.size()-1];
    if (snoop_cycle >= first_beat && snoop_cycle <= last_beat) begin
      fail($sformatf(
           "%s, offset %0d: snoop taken in cycle %0d, response beats in cycles %0d to %0d",
           case_name(
               kind
           ),
           offset,
           snoop_cycle,
           first_beat,
           last_beat
           ));
    end

    foreach (beat_data[beat]) begin
      if (two_beats && beat_data[beat] != data[beat]) begin
        fail($sformatf(
             "%s, offset %0d: beat %0d carries the wrong data", case_name(kind), offset, beat));
      end
    end

    // an answer one cycle after the snoop arrives in the cycle in which the snoop is ordered
    if (offset == 1 && meets == meets_before) begin
      fail($sformatf("%s: the answer did not meet the snoop's ordering", case_name(kind)));
    end

    step(10);
    if (dut.u_rob.valid_q != '0) begin
      fail($sformatf("%s, offset %0d: request not retired", case_name(kind), offset));
    end
  endtask

  // every case at every offset, each on a line of its own
  initial begin
    cm_laddr_t   addr;
    int unsigned cases;
    errors = 0;
    cycle  = 0;
    meets  = 0;
    cases  = 0;
    for (
        int kind = int'(CASE_SHARER_READ_UNIQUE); kind <= int'(CASE_ORDERED_READ_UNIQUE); kind++
    ) begin
      for (int offset = MIN_OFFSET; offset <= MAX_OFFSET; offset++) begin
        // the snoop takes slot 0, so a two-beat answer cannot start one slot earlier
        if (offset == 0 || (offset == -1 && kind != int'(CASE_SHARER_UPGRADE))) continue;
        addr = cm_laddr_t'(34'h0_1234_5600 + 34'(kind * 64 + offset + 8));
        run_case(case_e'(kind), offset, addr);
        cases++;
      end
    end
    $display("%0d cases, %0d snoop orderings met the first answer of their request", cases, meets);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
