package tb_mem_if_axi_pkg;

  import cm_pkg::*;

  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;
  localparam int unsigned WORDS = DATA_W / 64;

  // xorshift source seeded by the test and shared by every model
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545f4914f6cdd1d;
  endfunction

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9e3779b97f4a7c15 ^ (64'(seed) * 64'hbf58476d1ce4e5b9);
    if (rng_state == 0) begin
      rng_state = 64'd1;
    end
    repeat (8) begin
      void'(rng_next());
    end
  endfunction

  function automatic int unsigned rng_below(input int unsigned limit);
    return int'((rng_next() >> 33) % 64'(limit));
  endfunction

  function automatic int unsigned rng_range(input int unsigned low, input int unsigned high);
    return low + rng_below(high - low + 1);
  endfunction

  function automatic bit rng_chance(input int unsigned percent);
    return rng_below(100) < percent;
  endfunction

  function automatic cm_data_t rng_data();
    cm_data_t data;
    for (int word = 0; word < WORDS; word++) begin
      data[64*word+:64] = rng_next();
    end
    return data;
  endfunction

  typedef struct packed {
    logic [BEATS-1:0]             poison;
    logic [BEATS-1:0][DATA_W-1:0] data;
  } tb_line_t;

  // contents of a line that was never written
  function automatic tb_line_t initial_line(input cm_laddr_t addr);
    tb_line_t line;
    line.poison = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < WORDS; word++) begin
        line.data[beat][64*word+:64] = 64'(addr) * 64'h9e3779b97f4a7c15 +
            64'(beat * WORDS + word) * 64'h632be59bd9b4e019;
      end
    end
    return line;
  endfunction

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    cm_laddr_t             addr;
    tb_line_t              line;
    logic [BEATS-1:0][1:0] resp;
    logic [63:0]           ready_cycle;
    logic                  started;
    logic [63:0]           order;
  } tb_read_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    cm_laddr_t           addr;
    logic                user;
  } tb_aw_t;

  typedef struct packed {
    cm_data_t data;
    logic     last;
    logic     user;
  } tb_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    cm_laddr_t           addr;
    logic [1:0]          resp;
    logic [63:0]         ready_cycle;
  } tb_b_t;

  typedef struct packed {
    logic      write;
    cm_laddr_t addr;
  } tb_error_t;

  typedef struct packed {
    cm_laddr_t   addr;
    tb_line_t    line;
    logic [63:0] cycle;
  } tb_commit_t;

  // AXI4 slave memory with random timing, reordered and interleaved read data, reordered write
  // responses and error injection, which also checks the master against the protocol and the
  // memory-order rules of the interface
  class tb_axi_memory;
    virtual tb_mem_if_axi_bus vif;

    int unsigned ar_ready_percent = 100;
    int unsigned aw_ready_percent = 100;
    int unsigned w_ready_percent = 100;
    int unsigned r_valid_percent = 100;
    int unsigned b_valid_percent = 100;
    int unsigned latency_min = 1;
    int unsigned latency_max = 1;
    int unsigned b_latency_min = 1;
    int unsigned b_latency_max = 1;
    int unsigned read_error_percent = 0;
    int unsigned write_error_percent = 0;
    bit reorder = 1'b0;
    bit interleave = 1'b0;
    bit hold_aw = 1'b0;
    bit hold_w = 1'b0;
    bit hold_b = 1'b0;
    bit force_read = 1'b0;
    logic [BEATS-1:0][1:0] forced_resp = '0;

    tb_line_t mem[cm_laddr_t];
    tb_read_t reads[$];
    tb_aw_t aws[$];
    tb_w_t ws[$];
    tb_b_t bs[$];
    bit read_id_busy[AXI_IDS];
    bit write_id_busy[AXI_IDS];
    int unsigned write_open[cm_laddr_t];
    int unsigned read_open[cm_laddr_t];

    bit r_showing;
    logic [AXI_ID_W-1:0] r_id;
    bit b_showing;
    tb_b_t b_current;

    bit ar_waiting;
    logic [AXI_ID_W+AXI_ADDR_W+12:0] ar_held;
    bit aw_waiting;
    logic [AXI_ID_W+AXI_ADDR_W+13:0] aw_held;
    bit w_waiting;
    logic [DATA_W+DATA_W/8+1:0] w_held;

    // observations for the scoreboard
    int unsigned ar_count[cm_laddr_t];
    int unsigned aw_count[cm_laddr_t];
    longint unsigned ar_cycle[cm_laddr_t];
    longint unsigned r_last_cycle[cm_laddr_t];
    bit read_error_line[cm_laddr_t];
    tb_error_t expected_errors[$];
    tb_commit_t commits[$];
    longint unsigned cycle;
    longint unsigned r_busy;
    longint unsigned out_of_order;
    longint unsigned interleaved;
    longint unsigned read_errors;
    longint unsigned write_errors;
    longint unsigned reads_done;
    longint unsigned writes_done;
    longint unsigned read_order;

    function new(virtual tb_mem_if_axi_bus bus);
      vif = bus;
      reset();
    endfunction

    // forget every transfer in flight, keep the contents
    function automatic void reset();
      reads.delete();
      aws.delete();
      ws.delete();
      bs.delete();
      write_open.delete();
      read_open.delete();
      read_error_line.delete();
      expected_errors.delete();
      for (int id = 0; id < AXI_IDS; id++) begin
        read_id_busy[id]  = 1'b0;
        write_id_busy[id] = 1'b0;
      end
      r_showing = 1'b0;
      b_showing = 1'b0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.arready = 1'b0;
      vif.rvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
      vif.ruser = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
    endfunction

    function automatic tb_line_t peek(input cm_laddr_t addr);
      return mem.exists(addr) ? mem[addr] : initial_line(addr);
    endfunction

    function automatic void poke(input cm_laddr_t addr, input tb_line_t line);
      mem[addr] = line;
    endfunction

    function automatic bit idle();
      return reads.size() == 0 && aws.size() == 0 && ws.size() == 0 && bs.size() == 0 &&
          !r_showing && !b_showing;
    endfunction

    function automatic logic [1:0] draw_resp(input int unsigned percent);
      if (!rng_chance(percent)) begin
        return AXI_RESP_OKAY;
      end
      return rng_chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    endfunction

    function automatic void check_burst(input string channel, input logic [AXI_ADDR_W-1:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
      if (len != AXI_LEN_LINE || size != AXI_SIZE_BEAT || burst != AXI_BURST_INCR) begin
        $fatal(1, "%s burst is len %0d size %0d burst %0d", channel, len, size, burst);
      end
      if (addr[LINE_OFFSET_W-1:0] != '0) begin
        $fatal(1, "%s address %h is not line aligned", channel, addr);
      end
    endfunction

    // called at every falling edge, after the master's registered outputs have settled
    function automatic void step(input bit init_done);
      cycle++;
      if (!init_done && (vif.arvalid || vif.awvalid || vif.wvalid)) begin
        $fatal(1, "axi request before initialization finished");
      end
      step_ar();
      step_aw();
      step_w();
      complete_writes();
      step_r();
      step_b();
    endfunction

    function automatic void step_ar();
      logic [AXI_ID_W+AXI_ADDR_W+12:0] payload;
      payload = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst};
      if (ar_waiting && (!vif.arvalid || payload != ar_held)) begin
        $fatal(1, "AR changed before its handshake");
      end
      vif.arready = rng_chance(ar_ready_percent);
      ar_waiting = vif.arvalid && !vif.arready;
      ar_held = payload;
      if (vif.arvalid && vif.arready) begin
        accept_ar();
      end
    endfunction

    function automatic void accept_ar();
      tb_read_t  read;
      cm_laddr_t addr;
      addr = vif.araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
      check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      if (read_id_busy[vif.arid]) begin
        $fatal(1, "read id %0d reused while in flight", vif.arid);
      end
      if (write_open.exists(addr) && write_open[addr] != 0) begin
        $fatal(1, "read of line %h while a write to it is outstanding", addr);
      end
      if (read_open.exists(addr) && read_open[addr] != 0) begin
        $fatal(1, "second read of line %h in flight", addr);
      end
      read_id_busy[vif.arid] = 1'b1;
      read_open[addr] = 1;
      ar_count[addr] = ar_count.exists(addr) ? ar_count[addr] + 1 : 1;
      ar_cycle[addr] = cycle;
      read.id = vif.arid;
      read.addr = addr;
      read.line = peek(addr);
      for (int beat = 0; beat < BEATS; beat++) begin
        read.resp[beat] = force_read ? forced_resp[beat] : draw_resp(read_error_percent);
      end
      if (read.resp != '0) begin
        read_error_line[addr] = 1'b1;
        expected_errors.push_back('{write: 1'b0, addr: addr});
        read_errors++;
      end
      read.ready_cycle = cycle + 64'(rng_range(latency_min, latency_max));
      read.started = 1'b0;
      read.order = read_order++;
      reads.push_back(read);
    endfunction

    function automatic void step_aw();
      logic [AXI_ID_W+AXI_ADDR_W+13:0] payload;
      payload = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awuser};
      if (aw_waiting && (!vif.awvalid || payload != aw_held)) begin
        $fatal(1, "AW changed before its handshake");
      end
      vif.awready = !hold_aw && rng_chance(aw_ready_percent);
      aw_waiting = vif.awvalid && !vif.awready;
      aw_held = payload;
      if (vif.awvalid && vif.awready) begin
        accept_aw();
      end
    endfunction

    function automatic void accept_aw();
      cm_laddr_t addr;
      addr = vif.awaddr[AXI_ADDR_W-1:LINE_OFFSET_W];
      check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      if (write_id_busy[vif.awid]) begin
        $fatal(1, "write id %0d reused while in flight", vif.awid);
      end
      if (write_open.exists(addr) && write_open[addr] != 0) begin
        $fatal(1, "write of line %h issued before the earlier write's response", addr);
      end
      if (read_open.exists(addr) && read_open[addr] != 0) begin
        $fatal(1, "write of line %h while a read of it is outstanding", addr);
      end
      write_id_busy[vif.awid] = 1'b1;
      write_open[addr] = 1;
      aw_count[addr] = aw_count.exists(addr) ? aw_count[addr] + 1 : 1;
      aws.push_back('{id: vif.awid, addr: addr, user: vif.awuser});
    endfunction

    function automatic void step_w();
      logic [DATA_W+DATA_W/8+1:0] payload;
      payload = {vif.wdata, vif.wstrb, vif.wlast, vif.wuser};
      if (w_waiting && (!vif.wvalid || payload != w_held)) begin
        $fatal(1, "W changed before its handshake");
      end
      vif.wready = !hold_w && rng_chance(w_ready_percent);
      w_waiting = vif.wvalid && !vif.wready;
      w_held = payload;
      if (vif.wvalid && vif.wready) begin
        if (vif.wstrb != '1) begin
          $fatal(1, "partial write strobe %h", vif.wstrb);
        end
        ws.push_back('{data: vif.wdata, last: vif.wlast, user: vif.wuser});
      end
    endfunction

    // write data follows the address order, and may arrive before its address
    function automatic void complete_writes();
      while (aws.size() > 0 && ws.size() >= BEATS) begin
        tb_aw_t aw;
        tb_w_t first;
        tb_w_t second;
        tb_line_t line;
        logic [1:0] resp;
        aw = aws.pop_front();
        first = ws.pop_front();
        second = ws.pop_front();
        if (first.last || !second.last) begin
          $fatal(1, "WLAST not on the second beat of the write to %h", aw.addr);
        end
        if (aw.user != (first.user || second.user)) begin
          $fatal(1, "AWUSER %0d disagrees with WUSER %0d %0d for line %h", aw.user, first.user,
                 second.user, aw.addr);
        end
        line.data[0] = first.data;
        line.data[1] = second.data;
        line.poison  = {second.user, first.user};
        mem[aw.addr] = line;
        commits.push_back('{addr: aw.addr, line: line, cycle: cycle});
        resp = draw_resp(write_error_percent);
        if (resp != AXI_RESP_OKAY) begin
          expected_errors.push_back('{write: 1'b1, addr: aw.addr});
          write_errors++;
        end
        bs.push_back('{id: aw.id, addr: aw.addr, resp: resp,
                     ready_cycle: cycle + 64'(rng_range(b_latency_min, b_latency_max))});
      end
    endfunction

    function automatic int find_read(input logic [AXI_ID_W-1:0] id);
      foreach (reads[index]) begin
        if (reads[index].id == id) begin
          return index;
        end
      end
      return -1;
    endfunction

    function automatic void step_r();
      int index;
      if (!r_showing) begin
        int choices [$];
        int started;
        started = -1;
        foreach (reads[candidate]) begin
          if (reads[candidate].started) begin
            started = candidate;
          end
        end
        foreach (reads[candidate]) begin
          if (reads[candidate].ready_cycle <= cycle) begin
            if (interleave || started < 0 || started == candidate) begin
              if (reorder || candidate == 0 || reads[candidate].started) begin
                choices.push_back(candidate);
              end
            end
          end
        end
        if (choices.size() > 0 && rng_chance(r_valid_percent)) begin
          index = choices[rng_below(choices.size())];
          r_showing = 1'b1;
          r_id = reads[index].id;
        end
      end

      vif.rvalid = r_showing;
      if (!r_showing) begin
        vif.rdata = rng_data();
        vif.rlast = rng_chance(50);
        vif.ruser = rng_chance(50);
        vif.rresp = 2'(rng_below(4));
        vif.rid   = AXI_ID_W'(rng_below(AXI_IDS));
        return;
      end

      index = find_read(r_id);
      vif.rid = r_id;
      vif.rdata = reads[index].line.data[reads[index].started];
      vif.ruser = reads[index].line.poison[reads[index].started];
      vif.rresp = reads[index].resp[reads[index].started];
      vif.rlast = reads[index].started;
      if (!vif.rready) begin
        return;
      end

      r_busy++;
      r_showing = 1'b0;
      if (!reads[index].started) begin
        foreach (reads[other]) begin
          if (reads[other].order < reads[index].order) begin
            out_of_order++;
            break;
          end
        end
      end
      foreach (reads[other]) begin
        if (other != index && reads[other].started) begin
          interleaved++;
          break;
        end
      end
      if (!reads[index].started) begin
        reads[index].started = 1'b1;
      end else begin
        read_id_busy[r_id] = 1'b0;
        read_open[reads[index].addr] = 0;
        r_last_cycle[reads[index].addr] = cycle;
        reads.delete(index);
        reads_done++;
      end
    endfunction

    function automatic void step_b();
      if (!b_showing && !hold_b) begin
        int choices[$];
        foreach (bs[candidate]) begin
          if (bs[candidate].ready_cycle <= cycle && (reorder || candidate == 0)) begin
            choices.push_back(candidate);
          end
        end
        if (choices.size() > 0 && rng_chance(b_valid_percent)) begin
          int index;
          index = choices[rng_below(choices.size())];
          b_current = bs[index];
          bs.delete(index);
          b_showing = 1'b1;
        end
      end

      vif.bvalid = b_showing;
      vif.bid = b_showing ? b_current.id : AXI_ID_W'(rng_below(AXI_IDS));
      vif.bresp = b_showing ? b_current.resp : 2'(rng_below(4));
      if (b_showing && vif.bready) begin
        b_showing = 1'b0;
        write_id_busy[b_current.id] = 1'b0;
        write_open[b_current.addr] = 0;
        writes_done++;
      end
    endfunction

  endclass

endpackage
