module tb_mem_if
  import cm_pkg::*;
  import tb_mem_if_axi_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned PORT = 0
);
  localparam int unsigned EP_PORTS = 2;
  localparam int unsigned LINES_PER_BANKSET = 40;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned DRAIN_CYCLES = 20000;
  localparam int unsigned LOCATOR_TRIP = 10;
  localparam int unsigned BANDWIDTH_WARMUP = 400;
  localparam int unsigned BANDWIDTH_WINDOW = 4000;
  localparam int unsigned BANDWIDTH_TARGET = 85;

  typedef enum logic [1:0] {
    LINE_MEMORY,
    LINE_READING,
    LINE_CACHED,
    LINE_WRITING
  } line_state_e;

  typedef struct packed {
    cm_laddr_t   addr;
    cm_fill_t    fill;
    cm_bank_t    bank;
    cm_ep_t      dst;
    logic [1:0]  beats;
    logic [63:0] done_cycle;
    logic [31:0] ar_before;
    logic        write_open;
    logic [63:0] rx_cycle;
    logic [63:0] sent_cycle;
  } read_record_t;

  typedef struct packed {
    cm_ep_t                 src;
    logic [1:0]             count;
    logic                   next;
    logic [1:0][FLIT_W-1:0] flit;
  } message_t;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;

  logic          [ NUM_CLASSES-1:0]      ep_tx_valid     [EP_PORTS];
  cm_flit_t      [ NUM_CLASSES-1:0]      ep_tx_flit      [EP_PORTS];
  logic          [ NUM_CLASSES-1:0]      ep_tx_ready     [EP_PORTS];
  logic                                  ep_rx_valid     [EP_PORTS];
  cm_miss_read_t                         miss_read       [EP_PORTS];
  cm_flit_t                              ep_rx_flit      [EP_PORTS];
  logic          [ NUM_CLASSES-1:0]      ep_rx_ready     [EP_PORTS];
  cm_fill_sent_t                         fill_sent;
  logic          [MAX_BANKSETS-1:0][1:0] wb_credit;
  logic                                  axi_error_valid;
  logic                                  axi_error_write;
  cm_laddr_t                             axi_error_addr;
  logic                                  drain_request;
  logic                                  drain_done;

  tb_mem_if_axi_bus bus (.clk_i(clk));

  cm_mem_if #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_CORES   (NUM_CORES),
      .PORT        (PORT)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .ep_tx_valid_o    (ep_tx_valid),
      .ep_tx_flit_o     (ep_tx_flit),
      .ep_tx_ready_i    (ep_tx_ready),
      .ep_rx_valid_i    (ep_rx_valid),
      .ep_rx_flit_i     (ep_rx_flit),
      .ep_rx_ready_o    (ep_rx_ready),
      .miss_read_i      (miss_read),
      .m_axi_awvalid_o  (bus.awvalid),
      .m_axi_awready_i  (bus.awready),
      .m_axi_awid_o     (bus.awid),
      .m_axi_awaddr_o   (bus.awaddr),
      .m_axi_awlen_o    (bus.awlen),
      .m_axi_awsize_o   (bus.awsize),
      .m_axi_awburst_o  (bus.awburst),
      .m_axi_awuser_o   (bus.awuser),
      .m_axi_wvalid_o   (bus.wvalid),
      .m_axi_wready_i   (bus.wready),
      .m_axi_wdata_o    (bus.wdata),
      .m_axi_wstrb_o    (bus.wstrb),
      .m_axi_wlast_o    (bus.wlast),
      .m_axi_wuser_o    (bus.wuser),
      .m_axi_bvalid_i   (bus.bvalid),
      .m_axi_bready_o   (bus.bready),
      .m_axi_bid_i      (bus.bid),
      .m_axi_bresp_i    (bus.bresp),
      .m_axi_arvalid_o  (bus.arvalid),
      .m_axi_arready_i  (bus.arready),
      .m_axi_arid_o     (bus.arid),
      .m_axi_araddr_o   (bus.araddr),
      .m_axi_arlen_o    (bus.arlen),
      .m_axi_arsize_o   (bus.arsize),
      .m_axi_arburst_o  (bus.arburst),
      .m_axi_rvalid_i   (bus.rvalid),
      .m_axi_rready_o   (bus.rready),
      .m_axi_rid_i      (bus.rid),
      .m_axi_rdata_i    (bus.rdata),
      .m_axi_rresp_i    (bus.rresp),
      .m_axi_rlast_i    (bus.rlast),
      .m_axi_ruser_i    (bus.ruser),
      .fill_sent_o      (fill_sent),
      .wb_credit_o      (wb_credit),
      .axi_error_valid_o(axi_error_valid),
      .axi_error_write_o(axi_error_write),
      .axi_error_addr_o (axi_error_addr),
      .drain_request_i  (drain_request),
      .drain_done_o     (drain_done)
  );

  tb_axi_memory    memory;
  longint unsigned cycle;
  int unsigned     seed;

  // traffic knobs
  int unsigned     rx_valid_percent;
  int unsigned     tx_ready_percent;
  bit              drop_after_fill;

  // lines and what memory must hold
  cm_bankset_t     banksets           [           $];
  cm_laddr_t       lines              [           $];
  line_state_e     line_state         [  cm_laddr_t];
  tb_line_t        reference          [  cm_laddr_t];
  tb_line_t        versions           [  cm_laddr_t]                      [        $];
  int              committed          [  cm_laddr_t];
  bit              keep_line          [  cm_laddr_t];

  // miss registers, write-back credits and write-backs awaiting their acknowledgment
  read_record_t    reads              [int unsigned];
  // reads whose FillSent came before their last fill flit, while the register is reused
  read_record_t    flying             [int unsigned];
  longint unsigned mshr_free_cycle    [MAX_BANKSETS]                      [MAX_MSHRS];
  bit              mshr_busy          [MAX_BANKSETS]                      [MAX_MSHRS];
  int unsigned     wb_taken           [MAX_BANKSETS];
  int unsigned     wb_returned        [MAX_BANKSETS];
  int unsigned     wb_share;
  int unsigned     wb_waiting         [logic          [EP_W+LADDR_W-1:0]];
  bit              wb_delivered       [logic          [EP_W+LADDR_W-1:0]];

  // fabric model
  message_t        rx_queue           [    EP_PORTS]                      [        $];
  // reads waiting at each locator of the port, and whether it sent one in the last cycle
  cm_hdr_t         read_queue         [    EP_PORTS]                      [        $];
  bit              read_sent_last     [    EP_PORTS];
  cm_ep_t          rx_salt;
  int unsigned     dst_port           [     cm_ep_t];
  bit              expect_second      [    EP_PORTS];
  cm_hdr_t         first_header       [    EP_PORTS];

  // statistics
  longint unsigned fills_checked;
  longint unsigned reads_forwarded;
  longint unsigned reads_after_write;
  longint unsigned acks_seen;
  longint unsigned error_events;
  longint unsigned versions_replaced;
  longint unsigned issue_min;
  longint unsigned sent_min;
  longint unsigned sent_max;
  longint unsigned window_start_busy;
  longint unsigned window_start_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [EP_W+LADDR_W-1:0] wb_key(input cm_ep_t src, input cm_laddr_t addr);
    return {src, addr};
  endfunction

  function automatic int unsigned read_key(input cm_bankset_t bankset, input cm_mshr_t mshr);
    return int'(bankset) * MAX_MSHRS + int'(mshr);
  endfunction

  function automatic tb_line_t expected_line(input cm_laddr_t addr);
    return reference.exists(addr) ? reference[addr] : initial_line(addr);
  endfunction

  function automatic int unsigned rx_port_of(input cm_ep_t src);
    return int'(^(src & rx_salt));
  endfunction

  function automatic cm_flit_t request_flit(input cm_ep_t src, input cm_laddr_t addr);
    cm_flit_t flit;
    flit = '0;
    flit.hdr.cls = CLASS_REQ;
    flit.hdr.dst = ep_mem(PORT[0]);
    flit.hdr.src = src;
    flit.hdr.addr = addr;
    flit.hdr.last = 1'b1;
    flit.data = rng_data();
    return flit;
  endfunction

  // miss read from the line's locator
  function automatic bit send_read(input cm_laddr_t addr);
    cm_bankset_t  bankset;
    cm_flit_t     flit;
    read_record_t record;
    int           mshr;
    bankset = addr_bankset(addr, NUM_BANKSETS);
    mshr = -1;
    for (int candidate = 0; candidate < MAX_MSHRS; candidate++) begin
      if (mshr < 0 && !mshr_busy[bankset][candidate] &&
          mshr_free_cycle[bankset][candidate] <= cycle) begin
        mshr = candidate;
      end
    end
    if (mshr < 0 || line_state[addr] != LINE_MEMORY) begin
      return 1'b0;
    end
    flit = request_flit(ep_locator(bankset), addr);
    flit.hdr.op = OP_MEM_READ;
    flit.hdr.mshr = cm_mshr_t'(mshr);
    flit.hdr.fill = cm_fill_t'(rng_below(FILL_BUFFERS));
    flit.hdr.bank = cm_bank_t'(rng_below(NUM_CORES + 1));
    record.addr = addr;
    record.fill = flit.hdr.fill;
    record.bank = flit.hdr.bank;
    record.dst = ep_bank(flit.hdr.bank, bankset, NUM_CORES);
    record.beats = '0;
    record.done_cycle = '0;
    record.ar_before = memory.ar_count.exists(addr) ? memory.ar_count[addr] : 0;
    record.write_open = memory.write_open.exists(addr) && memory.write_open[addr] != 0;
    reads[read_key(bankset, cm_mshr_t'(mshr))] = record;
    mshr_busy[bankset][mshr] = 1'b1;
    line_state[addr] = LINE_READING;
    read_queue[int'(bankset)/2].push_back(flit.hdr);
    return 1'b1;
  endfunction

  // victim write-back from a bank, two flits with poison per beat
  function automatic bit send_writeback(input cm_laddr_t addr, input bit keep,
                                        input logic [1:0] poison, input int bank);
    cm_bankset_t bankset;
    tb_line_t    line;
    message_t    message;
    cm_ep_t      src;
    bankset = addr_bankset(addr, NUM_BANKSETS);
    if (wb_taken[bankset] - wb_returned[bankset] >= wb_share ||
        line_state[addr] != LINE_CACHED) begin
      return 1'b0;
    end
    src = ep_bank(cm_bank_t'(bank < 0 ? rng_below(NUM_CORES + 1) : bank), bankset, NUM_CORES);
    line.poison = poison;
    for (int beat = 0; beat < BEATS; beat++) begin
      line.data[beat] = rng_data();
    end
    message.src   = src;
    message.count = 2'd2;
    message.next  = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      cm_flit_t flit;
      flit = request_flit(src, addr);
      flit.hdr.op = OP_MEM_WRITE;
      flit.hdr.beat = beat[0];
      flit.hdr.last = beat[0];
      flit.hdr.poison = poison[beat];
      flit.data = line.data[beat];
      message.flit[beat] = flit;
    end
    rx_queue[rx_port_of(src)].push_back(message);
    wb_taken[bankset]++;
    reference[addr] = line;
    versions[addr].push_back(line);
    if (!committed.exists(addr)) begin
      committed[addr] = -1;
    end
    wb_waiting[wb_key(src, addr)] = wb_waiting.exists(wb_key(src, addr)) ?
        wb_waiting[wb_key(src, addr)] + 1 : 1;
    wb_delivered[wb_key(src, addr)] = 1'b0;
    line_state[addr] = LINE_WRITING;
    keep_line[addr] = keep;
    return 1'b1;
  endfunction

  // each locator sends at most one read every other cycle
  function automatic void read_step();
    for (int source = 0; source < EP_PORTS; source++) begin
      cm_hdr_t header;
      miss_read[source] = '0;
      miss_read[source].addr = cm_laddr_t'(rng_next());
      if (read_queue[source].size() == 0 || read_sent_last[source] || !rng_chance(
              rx_valid_percent
          )) begin
        read_sent_last[source] = 1'b0;
        continue;
      end
      header = read_queue[source].pop_front();
      miss_read[source].valid = 1'b1;
      miss_read[source].addr = header.addr;
      miss_read[source].mshr = header.mshr;
      miss_read[source].fill = header.fill;
      miss_read[source].bank = header.bank;
      reads[read_key(addr_bankset(header.addr, NUM_BANKSETS), header.mshr)].rx_cycle = memory.cycle;
      read_sent_last[source] = 1'b1;
    end
  endfunction

  // fabric into the unit, one flit where the request class is ready, sources interleaved
  function automatic void rx_step();
    for (int port = 0; port < EP_PORTS; port++) begin
      int choices[$];
      ep_rx_valid[port] = 1'b0;
      ep_rx_flit[port] = request_flit(cm_ep_t'(rng_below(64)), cm_laddr_t'(rng_next()));
      ep_rx_flit[port].hdr.op = OP_MEM_WRITE;
      if (rx_queue[port].size() == 0 || !ep_rx_ready[port][CLASS_REQ] || !rng_chance(
              rx_valid_percent
          )) begin
        continue;
      end
      foreach (rx_queue[port][index]) begin
        bit older;
        older = 1'b0;
        for (int earlier = 0; earlier < index; earlier++) begin
          if (rx_queue[port][earlier].src == rx_queue[port][index].src) begin
            older = 1'b1;
          end
        end
        if (!older) begin
          choices.push_back(index);
        end
      end
      begin
        int       index;
        message_t message;
        index = choices[rng_below(choices.size())];
        message = rx_queue[port][index];
        ep_rx_valid[port] = 1'b1;
        ep_rx_flit[port] = message.flit[message.next];
        if (2'(message.next) + 2'd1 == message.count) begin
          if (message.count == 2'd2) begin
            wb_delivered[wb_key(message.src, ep_rx_flit[port].hdr.addr)] = 1'b1;
          end
          rx_queue[port].delete(index);
        end else begin
          rx_queue[port][index].next = 1'b1;
        end
      end
    end
  endfunction

  function automatic void check_fill(input int port, input cm_hdr_t header, input cm_data_t data);
    int unsigned  key;
    read_record_t record;
    tb_line_t     expected;
    bit           error;
    bit           sent;
    key  = read_key(addr_bankset(header.addr, NUM_BANKSETS), header.mshr);
    sent = flying.exists(key);
    if (!sent && !reads.exists(key)) begin
      $fatal(1, "fill for bankset %0d mshr %0d with no read", addr_bankset(
             header.addr, NUM_BANKSETS), header.mshr);
    end
    record = sent ? flying[key] : reads[key];
    if (header.addr != record.addr || header.fill != record.fill || header.dst != record.dst) begin
      $fatal(1, "fill header addr %h fill %0d dst %0d, expected %h %0d %0d", header.addr,
             header.fill, header.dst, record.addr, record.fill, record.dst);
    end
    if (header.beat != record.beats[0] || header.last != header.beat || record.beats == 2'd2) begin
      $fatal(1, "fill beat %0d out of order for line %h", header.beat, header.addr);
    end
    error = memory.read_error_line.exists(header.addr);
    expected = expected_line(header.addr);
    if (error) begin
      if (!header.poison) begin
        $fatal(1, "fill of line %h after an axi error is not poisoned", header.addr);
      end
    end else if (data != expected.data[header.beat] ||
                 header.poison != expected.poison[header.beat]) begin
      $fatal(1, "fill data of line %h beat %0d poison %0d, expected poison %0d", header.addr,
             header.beat, header.poison, expected.poison[header.beat]);
    end
    record.beats = record.beats + 2'd1;
    if (header.beat) begin
      int unsigned ar_now;
      record.done_cycle = cycle;
      ar_now = memory.ar_count.exists(header.addr) ? memory.ar_count[header.addr] : 0;
      if (ar_now == record.ar_before) begin
        reads_forwarded++;
      end else if (record.write_open) begin
        reads_after_write++;
      end
      if (error) begin
        memory.read_error_line.delete(header.addr);
      end
      line_state[header.addr] = (sent && drop_after_fill) ? LINE_MEMORY : LINE_CACHED;
      fills_checked++;
    end
    if (sent && header.beat) begin
      flying.delete(key);
    end else if (sent) begin
      flying[key] = record;
    end else begin
      reads[key] = record;
    end
  endfunction

  // the first fill flit of a line, presented on its port now
  function automatic bit first_flit_presented(input read_record_t record, input cm_mshr_t mshr);
    for (int port = 0; port < EP_PORTS; port++) begin
      if (ep_tx_valid[port][CLASS_RSP] && ep_tx_flit[port][CLASS_RSP].hdr.op == OP_FILL &&
          !ep_tx_flit[port][CLASS_RSP].hdr.beat &&
          ep_tx_flit[port][CLASS_RSP].hdr.addr == record.addr &&
          ep_tx_flit[port][CLASS_RSP].hdr.mshr == mshr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_ack(input cm_hdr_t header);
    logic [EP_W+LADDR_W-1:0] key;
    key = wb_key(header.dst, header.addr);
    if (header.beat || !header.last || header.poison) begin
      $fatal(1, "write-back acknowledgment for line %h is not a single flit", header.addr);
    end
    if (!wb_waiting.exists(key) || wb_waiting[key] == 0 || !wb_delivered[key]) begin
      $fatal(1, "write-back acknowledgment to %0d for line %h not expected", header.dst,
             header.addr);
    end
    wb_waiting[key]--;
    if (wb_waiting[key] == 0) begin
      wb_waiting.delete(key);
      wb_delivered.delete(key);
    end
    line_state[header.addr] = keep_line[header.addr] ? LINE_CACHED : LINE_MEMORY;
    acks_seen++;
  endfunction

  // fabric out of the unit
  function automatic void tx_step();
    for (int port = 0; port < EP_PORTS; port++) begin
      bit       ready;
      cm_flit_t flit;
      ready = rng_chance(tx_ready_percent);
      ep_tx_ready[port] = {ready, 2'(rng_below(4))};
      if (ep_tx_valid[port][CLASS_REQ] || ep_tx_valid[port][CLASS_SNP]) begin
        $fatal(1, "flit sent outside the response class");
      end
      if (!ep_tx_valid[port][CLASS_RSP] || !ready) begin
        continue;
      end
      flit = ep_tx_flit[port][CLASS_RSP];
      if (flit.hdr.cls != CLASS_RSP || flit.hdr.src != ep_mem(
              PORT[0]
          ) || flit.hdr.route != '0) begin
        $fatal(1, "bad response header class %0d src %0d", flit.hdr.cls, flit.hdr.src);
      end
      if (!dst_port.exists(flit.hdr.dst)) begin
        dst_port[flit.hdr.dst] = port;
      end else if (dst_port[flit.hdr.dst] != port) begin
        $fatal(1, "destination %0d reached through both ports", flit.hdr.dst);
      end
      if (expect_second[port]) begin
        if (flit.hdr.op != OP_FILL || !flit.hdr.beat || flit.hdr.addr != first_header[port].addr ||
            flit.hdr.mshr != first_header[port].mshr) begin
          $fatal(1, "second fill flit of line %h not next on its port", first_header[port].addr);
        end
      end
      case (flit.hdr.op)
        OP_FILL: begin
          check_fill(port, flit.hdr, flit.data);
          expect_second[port] = !flit.hdr.beat;
          first_header[port]  = flit.hdr;
        end
        OP_WB_ACK: check_ack(flit.hdr);
        default:   $fatal(1, "unexpected opcode %0d", flit.hdr.op);
      endcase
    end
  endfunction

  // fill sent, credits and error events
  function automatic void sideband_step();
    if (fill_sent.valid) begin
      int unsigned  key;
      read_record_t record;
      key = read_key(fill_sent.bankset, fill_sent.mshr);
      // FillSent follows the line out of the read tracker, so its first flit is on the port in
      // this cycle or the next one, or already taken
      if (!reads.exists(key)) begin
        $fatal(1, "fill sent for bankset %0d mshr %0d before its fill", fill_sent.bankset,
               fill_sent.mshr);
      end
      if (flying.exists(key)) begin
        $fatal(1, "fill sent for bankset %0d mshr %0d while its last fill is still unsent",
               fill_sent.bankset, fill_sent.mshr);
      end
      record = reads[key];
      record.sent_cycle = cycle;
      if (record.beats == 2'd2 && cycle - record.done_cycle > 1) begin
        $fatal(1, "fill sent %0d cycles after the last fill flit", cycle - record.done_cycle);
      end
      if (memory.ar_count.exists(
              record.addr
          ) && memory.ar_count[record.addr] != record.ar_before) begin
        longint unsigned issue;
        longint unsigned sent;
        issue = memory.ar_cycle[record.addr] - record.rx_cycle;
        sent = memory.cycle - memory.r_last_cycle[record.addr];
        issue_min = (issue < issue_min) ? issue : issue_min;
        sent_min = (sent < sent_min) ? sent : sent_min;
        sent_max = (sent > sent_max) ? sent : sent_max;
      end
      reads.delete(key);
      if (record.beats != 2'd2) begin
        flying[key] = record;
      end
      mshr_busy[fill_sent.bankset][fill_sent.mshr] = 1'b0;
      mshr_free_cycle[fill_sent.bankset][fill_sent.mshr] = cycle + 64'(LOCATOR_TRIP);
      if (drop_after_fill && line_state[record.addr] == LINE_CACHED) begin
        line_state[record.addr] = LINE_MEMORY;
      end
    end
    foreach (reads[key]) begin
      if (reads[key].beats == 2'd2 && cycle - reads[key].done_cycle > 1) begin
        $fatal(1, "no fill sent for line %h one cycle after its last fill flit", reads[key].addr);
      end
    end
    foreach (flying[key]) begin
      if (flying[key].beats == 2'd0 && cycle - flying[key].sent_cycle >= 1 && !first_flit_presented(
              flying[key], cm_mshr_t'(key % MAX_MSHRS)
          )) begin
        $fatal(1, "fill sent for line %h before its first fill flit was presented",
               flying[key].addr);
      end
    end
    for (int bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      wb_returned[bankset] += 32'(wb_credit[bankset]);
      if (wb_returned[bankset] > wb_taken[bankset]) begin
        $fatal(1, "bankset %0d got back more write-back credits than it used", bankset);
      end
    end
    if (axi_error_valid) begin
      int found;
      found = -1;
      foreach (memory.expected_errors[index]) begin
        if (found < 0 && memory.expected_errors[index].write == axi_error_write &&
            memory.expected_errors[index].addr == axi_error_addr) begin
          found = index;
        end
      end
      if (found < 0) begin
        $fatal(1, "unexpected axi error event write %0d line %h", axi_error_write, axi_error_addr);
      end
      memory.expected_errors.delete(found);
      error_events++;
    end
    while (memory.commits.size() > 0) begin
      tb_commit_t commit;
      int         found;
      commit = memory.commits.pop_front();
      found  = -1;
      if (versions.exists(commit.addr)) begin
        for (
            int index = committed[commit.addr] + 1; index < versions[commit.addr].size(); index++
        ) begin
          if (found < 0 && versions[commit.addr][index] == commit.line) begin
            found = index;
          end
        end
      end
      if (found < 0) begin
        $fatal(1, "memory written with data for line %h that is not a newer write-back",
               commit.addr);
      end
      if (found - committed[commit.addr] > 1) begin
        versions_replaced += 64'(found - committed[commit.addr] - 1);
      end
      committed[commit.addr] = found;
    end
  endfunction

  // every output idle while the block is in reset
  function automatic void reset_check();
    if (bus.awvalid || bus.wvalid || bus.arvalid || bus.bready || bus.rready ||
        fill_sent.valid || axi_error_valid || wb_credit != '0) begin
      $fatal(1, "output active in reset");
    end
    for (int port = 0; port < EP_PORTS; port++) begin
      if (ep_tx_valid[port] != '0 || ep_rx_ready[port][CLASS_REQ]) begin
        $fatal(1, "endpoint port active in reset");
      end
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > 64'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
    if (!rst_n) begin
      // the asynchronous reset is first seen at the first clock edge of the simulation
      if (cycle > 1) reset_check();
    end else begin
      memory.step(init_done);
      tx_step();
      sideband_step();
      rx_step();
      read_step();
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit quiet();
    bit empty;
    empty = reads.size() == 0 && flying.size() == 0 && wb_waiting.size() == 0 && memory.idle() &&
        memory.expected_errors.size() == 0;
    for (int port = 0; port < EP_PORTS; port++) begin
      empty &= rx_queue[port].size() == 0 && read_queue[port].size() == 0;
    end
    foreach (banksets[index]) begin
      empty &= wb_taken[banksets[index]] == wb_returned[banksets[index]];
    end
    return empty;
  endfunction

  task automatic drain(input string phase);
    int unsigned waited;
    waited = 0;
    while (!quiet()) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "%s: not drained after %0d cycles (reads %0d, write-backs %0d)", phase,
               DRAIN_CYCLES, reads.size() + flying.size(), wb_waiting.size());
      end
    end
    wait_cycles(4);
    foreach (reference[addr]) begin
      if (memory.peek(addr) != reference[addr]) begin
        $fatal(1, "%s: memory holds stale data for line %h", phase, addr);
      end
    end
  endtask

  task automatic wait_for(input string what, input cm_laddr_t addr, input line_state_e value);
    int unsigned waited;
    waited = 0;
    while (line_state[addr] != value) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "timed out waiting for %s of line %h", what, addr);
      end
    end
  endtask

  function automatic void set_memory_timing(input int unsigned ready,
                                            input int unsigned latency_min,
                                            input int unsigned latency_max, input bit shuffle);
    memory.ar_ready_percent = ready;
    memory.aw_ready_percent = ready;
    memory.w_ready_percent = ready;
    memory.r_valid_percent = ready;
    memory.b_valid_percent = ready;
    memory.latency_min = latency_min;
    memory.latency_max = latency_max;
    memory.b_latency_min = 1;
    memory.b_latency_max = latency_max;
    memory.reorder = shuffle;
    memory.interleave = shuffle;
  endfunction

  function automatic cm_laddr_t pick_line(input int bankset_index);
    int index;
    index = (bankset_index % banksets.size()) * LINES_PER_BANKSET + rng_below(LINES_PER_BANKSET);
    return lines[index];
  endfunction

  function automatic bit find_line(input line_state_e state, output cm_laddr_t addr);
    for (int attempt = 0; attempt < 64; attempt++) begin
      addr = lines[rng_below(lines.size())];
      if (line_state[addr] == state) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a line that is not in use, in the given bankset
  function automatic cm_laddr_t free_line(input int bankset_index);
    for (int attempt = 0; attempt < 256; attempt++) begin
      cm_laddr_t addr;
      addr = pick_line(bankset_index);
      if (line_state[addr] == LINE_MEMORY) begin
        return addr;
      end
    end
    $fatal(1, "no idle line in bankset %0d", banksets[bankset_index%banksets.size()]);
    return '0;
  endfunction

  // write-backs wait for a cached line, so a directed case first marks the line cached
  task automatic directed_writeback(input cm_laddr_t addr, input bit keep,
                                    input logic [1:0] poison);
    int unsigned waited;
    if (line_state[addr] == LINE_MEMORY) begin
      line_state[addr] = LINE_CACHED;
    end
    waited = 0;
    while (!send_writeback(
        addr, keep, poison, -1
    )) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "no write-back credit for line %h", addr);
      end
    end
  endtask

  task automatic directed_read(input cm_laddr_t addr);
    int unsigned waited;
    waited = 0;
    while (!send_read(
        addr
    )) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "no miss register for line %h", addr);
      end
    end
  endtask

  // nothing reaches axi until the tag sweep ends
  task automatic test_init_done();
    cm_laddr_t read_line;
    cm_laddr_t write_line;
    read_line  = free_line(0);
    write_line = free_line(1);
    directed_read(read_line);
    directed_writeback(write_line, 1'b0, 2'b00);
    wait_cycles(300);
    if (fills_checked != 0 || memory.ar_count.size() != 0 || memory.aw_count.size() != 0) begin
      $fatal(1, "axi used before initialization finished");
    end
    init_done = 1'b1;
    drain("init done");
    $display("init done: requests held until initialization finished");
  endtask

  // a read that finds its line in the buffer is served without AR
  task automatic test_forward();
    cm_laddr_t   addr;
    int unsigned ar_before;
    for (int issued = 0; issued < 2; issued++) begin
      addr = free_line(issued);
      memory.hold_aw = (issued == 0);
      memory.hold_w = 1'b1;
      directed_writeback(addr, 1'b0, 2'b00);
      wait_for("acknowledgment", addr, LINE_MEMORY);
      if (issued == 1) begin
        while (!memory.aw_count.exists(addr)) begin @(negedge clk);
            end
      end
      ar_before = memory.ar_count.exists(addr) ? memory.ar_count[addr] : 0;
      directed_read(addr);
      wait_for("fill", addr, LINE_CACHED);
      if ((memory.ar_count.exists(addr) ? memory.ar_count[addr] : 0) != ar_before) begin
        $fatal(1, "read of buffered line %h went to memory", addr);
      end
      memory.hold_aw = 1'b0;
      memory.hold_w  = 1'b0;
      drain("forward");
    end
    $display("forward: buffered and issued-with-data lines served from the buffer");
  endtask

  // a read of a line whose data has gone out waits for the write response
  task automatic test_wait_response();
    cm_laddr_t   addr;
    int unsigned commits_before;
    addr = free_line(1);
    memory.hold_b = 1'b1;
    commits_before = memory.commits.size();
    directed_writeback(addr, 1'b0, 2'b00);
    wait_for("acknowledgment", addr, LINE_MEMORY);
    while (committed[addr] < int'(versions[addr].size()) - 1) begin
      @(negedge clk);
    end
    wait_cycles(4);
    directed_read(addr);
    wait_cycles(150);
    if (memory.ar_count.exists(addr) || line_state[addr] != LINE_READING) begin
      $fatal(1, "read of line %h issued before the write response", addr);
    end
    memory.hold_b = 1'b0;
    wait_for("fill", addr, LINE_CACHED);
    if (!memory.ar_count.exists(addr)) begin
      $fatal(1, "read of line %h after its write was not sent to memory", addr);
    end
    drain("wait for response");
    $display("wait for response: read held until B, then issued");
  endtask

  // cycle of the last write response of each line, seen on the bus
  cm_laddr_t       id_line     [int unsigned];
  longint unsigned b_line_cycle[cm_laddr_t];

  always @(posedge clk) begin
    if (bus.awvalid && bus.awready) id_line[bus.awid] = bus.awaddr[AXI_ADDR_W-1:LINE_OFFSET_W];
    if (bus.bvalid && bus.bready) b_line_cycle[id_line[bus.bid]] = cycle;
  end

  task automatic expect_drain_done(input bit value, input int unsigned cycles, input string text);
    repeat (cycles) begin
      @(negedge clk);
      if (drain_done !== value) $fatal(1, "drain: %s", text);
    end
  endtask

  // Three write-backs are acknowledged before the drain request while the write responses are
  // held: one whose data has gone out, and two behind a held write address channel. Each of the
  // two is then written back again, which replaces the data of one that is still in the buffer,
  // so its mark must move to the newer entry. The drain must end only after a write response of
  // each of the three lines.
  task automatic test_drain();
    cm_laddr_t       waiting;
    cm_laddr_t       blocker;
    cm_laddr_t       buffered;
    cm_laddr_t       later;
    cm_laddr_t       marked       [3];
    int unsigned     writes_before[3];
    int unsigned     replaced;
    longint unsigned requested;
    int unsigned     waited;
    waiting  = free_line(0);
    blocker  = free_line(1);
    buffered = free_line(0);
    while (buffered == waiting) buffered = free_line(0);
    later = free_line(1);
    while (later == blocker) later = free_line(1);
    marked = '{waiting, blocker, buffered};

    drain_request = 1'b1;
    wait_cycles(2);
    if (drain_done !== 1'b1) $fatal(1, "drain: an empty buffer does not end the drain at once");
    drain_request = 1'b0;
    expect_drain_done(1'b0, 4, "done after the request fell");

    memory.hold_b = 1'b1;
    directed_writeback(waiting, 1'b0, 2'b00);
    wait_for("acknowledgment", waiting, LINE_MEMORY);
    while (committed[waiting] < int'(versions[waiting].size()) - 1) @(negedge clk);
    memory.hold_aw = 1'b1;
    directed_writeback(blocker, 1'b0, 2'b00);
    wait_for("acknowledgment", blocker, LINE_MEMORY);
    directed_writeback(buffered, 1'b1, 2'b00);
    wait_for("acknowledgment", buffered, LINE_CACHED);
    wait_cycles(4);
    foreach (marked[index]) begin
      writes_before[index] = memory.aw_count.exists(marked[index]) ?
          memory.aw_count[marked[index]] : 0;
    end

    drain_request = 1'b1;
    requested = cycle;
    expect_drain_done(1'b0, 40, "done with a write still waiting for B");
    directed_writeback(blocker, 1'b0, 2'b01);
    wait_for("acknowledgment", blocker, LINE_MEMORY);
    directed_writeback(buffered, 1'b0, 2'b00);
    wait_for("acknowledgment", buffered, LINE_MEMORY);
    directed_writeback(later, 1'b0, 2'b00);
    expect_drain_done(1'b0, 20, "done with writes held before issue");
    memory.hold_aw = 1'b0;
    expect_drain_done(1'b0, 40, "done with the responses held");
    memory.hold_b = 1'b0;
    waited = 0;
    while (drain_done !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) $fatal(1, "drain: never done after the responses were released");
    end
    foreach (marked[index]) begin
      if (!b_line_cycle.exists(marked[index]) || b_line_cycle[marked[index]] < requested) begin
        $fatal(1, "drain: done before a write response of line %h", marked[index]);
      end
    end
    drain_request = 1'b0;
    expect_drain_done(1'b0, 2, "done after the request fell");
    drain("drain");

    // a replaced write-back is written once
    replaced = 0;
    for (int index = 1; index < 3; index++) begin
      if (memory.aw_count[marked[index]] == writes_before[index] + 1) replaced++;
    end
    if (replaced == 0) $fatal(1, "drain: no marked write-back was replaced before issue");
    $display("drain: done after a write response of each marked line, %0d marked write replaced",
             replaced);
  endtask

  // a second write-back of data still buffered replaces it and returns a credit at once
  task automatic test_replace();
    cm_laddr_t   blocker;
    cm_laddr_t   addr;
    cm_bankset_t bankset;
    int unsigned returned_before;
    int unsigned writes_before;
    blocker = free_line(0);
    addr = free_line(1);
    while (addr == blocker) begin
      addr = free_line(1);
    end
    bankset = addr_bankset(addr, NUM_BANKSETS);
    memory.hold_aw = 1'b1;
    memory.hold_w = 1'b1;
    directed_writeback(blocker, 1'b0, 2'b00);
    wait_for("acknowledgment", blocker, LINE_MEMORY);
    wait_cycles(4);
    returned_before = wb_returned[bankset];
    writes_before   = memory.aw_count.exists(addr) ? memory.aw_count[addr] : 0;
    directed_writeback(addr, 1'b1, 2'b00);
    wait_for("acknowledgment", addr, LINE_CACHED);
    directed_writeback(addr, 1'b0, 2'b10);
    wait_for("acknowledgment", addr, LINE_MEMORY);
    wait_cycles(8);
    if (wb_returned[bankset] != returned_before + 1) begin
      $fatal(1, "replaced write-back returned %0d credits, expected 1",
             wb_returned[bankset] - returned_before);
    end
    memory.hold_aw = 1'b0;
    memory.hold_w  = 1'b0;
    drain("replace");
    if (memory.aw_count[addr] != writes_before + 1) begin
      $fatal(1, "replaced line %h written %0d times", addr, memory.aw_count[addr] - writes_before);
    end
    $display("replace: one credit back at once, only the newer data written");
  endtask

  // a second write-back of a line whose write is issued waits for the response
  task automatic test_write_after_write();
    cm_laddr_t   addr;
    int unsigned writes_before;
    addr = free_line(0);
    writes_before = memory.aw_count.exists(addr) ? memory.aw_count[addr] : 0;
    memory.hold_b = 1'b1;
    directed_writeback(addr, 1'b1, 2'b00);
    wait_for("acknowledgment", addr, LINE_CACHED);
    while (committed[addr] < int'(versions[addr].size()) - 1) begin
      @(negedge clk);
    end
    directed_writeback(addr, 1'b0, 2'b01);
    wait_for("acknowledgment", addr, LINE_MEMORY);
    wait_cycles(150);
    if (memory.aw_count[addr] != writes_before + 1) begin
      $fatal(1, "second write of line %h issued before the first response", addr);
    end
    memory.hold_b = 1'b0;
    drain("write after write");
    if (memory.aw_count[addr] != writes_before + 2) begin
      $fatal(1, "line %h written %0d times, expected 2", addr,
             memory.aw_count[addr] - writes_before);
    end
    $display("write after write: second write held until the first response");
  endtask

  // poison out on AWUSER and WUSER, back in on RUSER
  task automatic test_poison();
    cm_laddr_t addr;
    cm_laddr_t stored;
    tb_line_t  line;
    addr = free_line(0);
    directed_writeback(addr, 1'b0, 2'b01);
    drain("poison out");
    if (memory.peek(addr).poison != 2'b01) begin
      $fatal(1, "beat poison of line %h not carried on WUSER", addr);
    end
    directed_read(addr);
    stored = free_line(1);
    line = initial_line(stored);
    line.poison = 2'b10;
    memory.poke(stored, line);
    reference[stored] = line;
    directed_read(stored);
    drain("poison in");
    $display("poison: WUSER and AWUSER out, RUSER in, per beat");
  endtask

  // SLVERR and DECERR on either beat poison the fill and raise an event
  task automatic test_errors();
    logic            [BEATS-1:0][1:0] patterns      [3];
    longint unsigned                  events_before;
    cm_laddr_t                        addr;
    events_before = error_events;
    patterns[0] = {AXI_RESP_OKAY, AXI_RESP_SLVERR};
    patterns[1] = {AXI_RESP_DECERR, AXI_RESP_OKAY};
    patterns[2] = {AXI_RESP_SLVERR, AXI_RESP_DECERR};
    memory.force_read = 1'b1;
    foreach (patterns[index]) begin
      memory.forced_resp = patterns[index];
      addr = free_line(index % 2);
      directed_read(addr);
      drain("read error");
    end
    memory.force_read = 1'b0;
    memory.write_error_percent = 100;
    addr = free_line(1);
    directed_writeback(addr, 1'b0, 2'b00);
    drain("write error");
    memory.write_error_percent = 0;
    if (error_events != events_before + 4) begin
      $fatal(1, "%0d error events, expected 4", error_events - events_before);
    end
    $display("errors: read fills poisoned, read and write events raised");
  endtask

  // clean lines leave the cache without a write-back
  function automatic void drop_clean_lines();
    foreach (lines[index]) begin
      if (line_state[lines[index]] == LINE_CACHED) begin
        line_state[lines[index]] = LINE_MEMORY;
      end
    end
  endfunction

  // many reads at once, returned out of order and interleaved
  task automatic test_reorder();
    longint unsigned reordered_before;
    longint unsigned interleaved_before;
    reordered_before   = memory.out_of_order;
    interleaved_before = memory.interleaved;
    set_memory_timing(100, 1, 60, 1'b1);
    drop_clean_lines();
    for (int count = 0; count < 2 * MAX_MSHRS; count++) begin
      directed_read(free_line(count % 2));
    end
    drain("reorder");
    if (memory.out_of_order == reordered_before || memory.interleaved == interleaved_before) begin
      $fatal(1, "read data was neither reordered nor interleaved");
    end
    $display("reorder: %0d reads returned out of order, %0d beats interleaved",
             memory.out_of_order - reordered_before, memory.interleaved - interleaved_before);
  endtask

  // constrained-random reads and write-backs from both banksets
  task automatic random_traffic(input string phase, input int unsigned cycles);
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      if (rng_chance(45)) begin
        cm_laddr_t addr;
        if (find_line(LINE_MEMORY, addr)) begin
          void'(send_read(addr));
        end
      end
      if (rng_chance(30)) begin
        cm_laddr_t addr;
        if (find_line(LINE_CACHED, addr)) begin
          logic [1:0] poison;
          poison = {rng_chance(5), rng_chance(5)};
          void'(send_writeback(addr, rng_chance(40), poison, -1));
        end
      end
      if (rng_chance(10)) begin
        cm_laddr_t addr;
        if (find_line(LINE_CACHED, addr)) begin
          line_state[addr] = LINE_MEMORY;
        end
      end
    end
    drain(phase);
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 4; phase++) begin
      set_memory_timing(rng_range(40, 100), rng_range(1, 10), rng_range(10, 80), rng_chance(75));
      memory.aw_ready_percent = rng_range(20, 100);
      memory.w_ready_percent = rng_range(20, 100);
      memory.b_valid_percent = rng_range(20, 100);
      memory.read_error_percent = rng_range(0, 8);
      memory.write_error_percent = rng_range(0, 8);
      rx_valid_percent = rng_range(30, 100);
      tx_ready_percent = rng_range(30, 100);
      random_traffic($sformatf("random %0d", phase), 3000);
    end
    memory.read_error_percent = 0;
    memory.write_error_percent = 0;
    rx_valid_percent = 100;
    tx_ready_percent = 100;
    $display("random: %0d fills, %0d from the buffer, %0d after a pending write, %0d replaced",
             fills_checked, reads_forwarded, reads_after_write, versions_replaced);
  endtask

  // reads streaming from both banksets into a fixed 50-cycle memory
  task automatic test_bandwidth();
    longint unsigned busy;
    longint unsigned elapsed;
    set_memory_timing(100, 50, 50, 1'b0);
    rx_valid_percent = 100;
    tx_ready_percent = 100;
    drop_after_fill  = 1'b1;
    drop_clean_lines();
    issue_min = '1;
    sent_min  = '1;
    sent_max  = 0;
    for (int unsigned step = 0; step < BANDWIDTH_WARMUP + BANDWIDTH_WINDOW; step++) begin
      @(negedge clk);
      if (step == BANDWIDTH_WARMUP) begin
        window_start_busy  = memory.r_busy;
        window_start_cycle = cycle;
      end
      foreach (banksets[index]) begin
        cm_laddr_t addr;
        addr = pick_line(index);
        if (line_state[addr] == LINE_MEMORY) begin
          void'(send_read(addr));
        end
      end
    end
    busy = memory.r_busy - window_start_busy;
    elapsed = cycle - window_start_cycle;
    drain("bandwidth");
    drop_after_fill = 1'b0;
    $display("bandwidth: R channel busy %0d of %0d cycles (%0d.%0d%%), target %0d%%", busy,
             elapsed, busy * 100 / elapsed, (busy * 1000 / elapsed) % 10, BANDWIDTH_TARGET);
    $display(
        "bandwidth: AR %0d cycles after the read flit, fill sent %0d to %0d cycles after the last R beat",
        issue_min, sent_min, sent_max);
    if (banksets.size() < 2) begin
      $display("bandwidth: target not checked, one bankset keeps at most %0d reads in flight",
               MAX_MSHRS);
    end else if (busy * 100 < elapsed * BANDWIDTH_TARGET) begin
      $fatal(1, "R channel occupancy below %0d%%", BANDWIDTH_TARGET);
    end
  endtask

  // reset in mid-traffic loses the requests in flight, and a request sent in the first cycle
  // after reset waits for initialization
  task automatic test_reset();
    for (int unsigned step = 0; step < 600; step++) begin
      @(negedge clk);
      if (rng_chance(50)) begin
        cm_laddr_t addr;
        if (find_line(LINE_MEMORY, addr)) begin
          void'(send_read(addr));
        end
      end
      if (rng_chance(40)) begin
        cm_laddr_t addr;
        if (find_line(LINE_CACHED, addr)) begin
          void'(send_writeback(addr, 1'b0, 2'b00, -1));
        end
      end
    end
    @(posedge clk);
    #1 rst_n = 1'b0;
    init_done = 1'b0;
    memory.reset();
    reads.delete();
    flying.delete();
    wb_waiting.delete();
    wb_delivered.delete();
    for (int port = 0; port < EP_PORTS; port++) begin
      rx_queue[port].delete();
      read_queue[port].delete();
      read_sent_last[port] = 1'b0;
      miss_read[port] = '0;
      expect_second[port] = 1'b0;
    end
    for (int bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      wb_taken[bankset] = 0;
      wb_returned[bankset] = 0;
      for (int mshr = 0; mshr < MAX_MSHRS; mshr++) begin
        mshr_busy[bankset][mshr] = 1'b0;
        mshr_free_cycle[bankset][mshr] = 0;
      end
    end
    foreach (lines[index]) begin
      line_state[lines[index]] = LINE_MEMORY;
      reference[lines[index]]  = memory.peek(lines[index]);
      versions[lines[index]].delete();
      versions[lines[index]].push_back(reference[lines[index]]);
      committed[lines[index]] = 0;
    end
    wait_cycles(5);
    @(posedge clk);
    #1 rst_n = 1'b1;
    directed_read(free_line(0));
    wait_cycles(100);
    init_done = 1'b1;
    drain("after reset");
    random_traffic("after reset", 1500);
    $display("reset: traffic dropped in flight, first request held until initialization");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(seed);
    memory = new(bus);
    cycle = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    drain_request = 1'b0;
    rx_valid_percent = 100;
    tx_ready_percent = 100;
    drop_after_fill = 1'b0;
    rx_salt = cm_ep_t'(rng_range(1, 63));
    for (int port = 0; port < EP_PORTS; port++) begin
      ep_rx_valid[port] = 1'b0;
      ep_rx_flit[port] = '0;
      ep_tx_ready[port] = '0;
      expect_second[port] = 1'b0;
      miss_read[port] = '0;
      read_sent_last[port] = 1'b0;
    end
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      if (bankset_mem_port(cm_bankset_t'(bankset)) == PORT[0]) begin
        banksets.push_back(cm_bankset_t'(bankset));
      end
    end
    wb_share = WB_BUFFER_DEPTH / banksets.size();
    foreach (banksets[index]) begin
      for (int line = 0; line < LINES_PER_BANKSET; line++) begin
        cm_laddr_t addr;
        addr = (cm_laddr_t'(rng_next()) & ~cm_laddr_t'(3)) | cm_laddr_t'(banksets[index]);
        if (addr_bankset(addr, NUM_BANKSETS) != banksets[index] || line_state.exists(addr)) begin
          line--;
          continue;
        end
        lines.push_back(addr);
        line_state[addr] = LINE_MEMORY;
      end
    end
    for (int bankset = 0; bankset < MAX_BANKSETS; bankset++) begin
      wb_taken[bankset] = 0;
      wb_returned[bankset] = 0;
      for (int mshr = 0; mshr < MAX_MSHRS; mshr++) begin
        mshr_busy[bankset][mshr] = 1'b0;
        mshr_free_cycle[bankset][mshr] = 0;
      end
    end
    $display("seed %0d, %0d cores, banksets %p of %0d on memory port %0d", seed, NUM_CORES,
             banksets, NUM_BANKSETS, PORT);

    wait_cycles(6);
    @(posedge clk);
    #1 rst_n = 1'b1;

    test_init_done();
    test_forward();
    test_wait_response();
    test_replace();
    test_drain();
    test_write_after_write();
    test_poison();
    test_errors();
    test_reorder();
    test_random();
    test_bandwidth();
    test_reset();

    $display("checked %0d fills, %0d acknowledgments, %0d error events", fills_checked, acks_seen,
             error_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
