class tb_axi_write;
  bit [AXI_ID_W-1:0] id;
  tb_addr_t addr;
  bit user;
  tb_line_t value;
  bit [1:0] resp;
  longint unsigned due;
endclass

class tb_axi_read;
  bit [AXI_ID_W-1:0] id;
  tb_addr_t addr;
  tb_line_t value;
  bit [1:0] resp[2];
  int unsigned next_beat;
  longint unsigned due;
  longint unsigned accept_cycle;
endclass

// A stall holds the request channels or the response channel for half to all of max_cycles,
// and the free run after it lasts one to three times max_cycles.
class tb_stall_pace;
  int unsigned max_cycles;
  bit request_held;
  bit response_held;
  longint unsigned change;

  function void step(tb_rng rng);
    if (max_cycles == 0) begin
      request_held  = 1'b0;
      response_held = 1'b0;
      return;
    end
    if (tb_cycle < change) return;
    if (request_held || response_held) begin
      request_held = 1'b0;
      response_held = 1'b0;
      change = tb_cycle + 64'(rng.range(max_cycles, 3 * max_cycles));
    end else begin
      if (rng.chance(50)) request_held = 1'b1;
      else response_held = 1'b1;
      change = tb_cycle + 64'(rng.range(max_cycles / 2, max_cycles));
    end
  endfunction
endclass

typedef struct {
  bit [AXI_DATA_W-1:0] data;
  bit [AXI_DATA_W/8-1:0] strb;
  bit last;
  bit user;
} tb_w_beat_t;

// AXI4 slave in front of the shared memory, one per memory port
class tb_axi_memory;
  int unsigned port;
  tb_config cfg;
  tb_geometry geometry;
  tb_memory memory;
  tb_ref_model ref_model;
  tb_coverage coverage;
  tb_rng rng;
  tb_rng read_stall_rng;
  virtual tb_axi_if vif;

  tb_axi_write address_queue[$];
  tb_w_beat_t data_queue[$];
  tb_axi_write responses[$];
  tb_axi_write response_current;
  tb_axi_read reads[$];
  tb_axi_read read_current;
  bit write_ids[bit [AXI_ID_W-1:0]];
  bit read_ids[bit [AXI_ID_W-1:0]];
  bit write_busy[tb_addr_t];

  // DUT outputs seen before the edge
  bit sample_aw_fire;
  bit sample_w_fire;
  bit sample_b_fire;
  bit sample_ar_fire;
  bit sample_r_fire;
  bit [AXI_ID_W-1:0] sample_awid;
  bit [AXI_ADDR_W-1:0] sample_awaddr;
  bit [7:0] sample_awlen;
  bit [2:0] sample_awsize;
  bit [1:0] sample_awburst;
  bit sample_awuser;
  tb_w_beat_t sample_w;
  bit [AXI_ID_W-1:0] sample_arid;
  bit [AXI_ADDR_W-1:0] sample_araddr;
  bit [7:0] sample_arlen;
  bit [2:0] sample_arsize;
  bit [1:0] sample_arburst;

  // directed errors and stalls set by a test
  bit [1:0] force_read_resp[tb_addr_t];
  bit [1:0] force_write_resp[tb_addr_t];
  bit hold_writes;
  bit hold_responses;
  bit hold_reads;
  bit hold_read_lines[tb_addr_t];
  bit aw_offered[tb_addr_t];

  // write stalls hold AW and W or B, read stalls hold AR or R
  tb_stall_pace write_stalls;
  tb_stall_pace read_stalls;
  longint unsigned read_count[tb_addr_t];
  longint unsigned write_count[tb_addr_t];

  // statistics
  bit measuring;
  longint unsigned window_cycles;
  longint unsigned window_beats;
  longint unsigned reads_done;
  longint unsigned writes_done;
  longint unsigned read_errors;
  longint unsigned write_errors;
  longint unsigned poisoned_writes;

  function new(int unsigned port, tb_config cfg, tb_geometry geometry, tb_memory memory,
               tb_ref_model ref_model, tb_coverage coverage, virtual tb_axi_if vif);
    this.port = port;
    this.cfg = cfg;
    this.geometry = geometry;
    this.memory = memory;
    this.ref_model = ref_model;
    this.coverage = coverage;
    this.vif = vif;
    rng = new(cfg.seed, 64'h200 + 64'(port));
    read_stall_rng = new(cfg.seed, 64'h210 + 64'(port));
    write_stalls = new;
    read_stalls = new;
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    vif.arready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
    vif.ruser = 1'b0;
  endfunction

  function bit idle();
    return address_queue.size() == 0 && data_queue.size() == 0 && responses.size() == 0 &&
        response_current == null && reads.size() == 0;
  endfunction

  // every beat of the write is in and its B response is still to come
  function bit waiting_response(tb_addr_t addr);
    if (response_current != null && response_current.addr == addr) return 1;
    foreach (responses[index]) if (responses[index].addr == addr) return 1;
    return 0;
  endfunction

  local function int unsigned latency();
    if (cfg.fixed_latency) return cfg.fixed_latency_cycles;
    return rng.range(cfg.mem_latency_min, cfg.mem_latency_max);
  endfunction

  local function bit [1:0] error_code();
    return rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  local function tb_addr_t line_of(bit [AXI_ADDR_W-1:0] axi_addr, string channel);
    tb_addr_t addr;
    if (axi_addr[LINE_OFFSET_W-1:0] != 0) begin
      tb_fail($sformatf("port %0d %s address %h is not line aligned", port, channel, axi_addr));
    end
    addr = axi_addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    if (geometry.mem_port(addr) != port) begin
      tb_fail($sformatf(
              "line %h of bankset %0d issued on memory port %0d", addr, geometry.bankset(addr), port
              ));
    end
    return addr;
  endfunction

  local function void check_burst(string channel, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    if (len != AXI_LEN_LINE || size != AXI_SIZE_BEAT || burst != AXI_BURST_INCR) begin
      tb_fail($sformatf(
              "port %0d %s burst len %0d size %0d type %0d", port, channel, len, size, burst));
    end
  endfunction

  function void sample ();
    sample_aw_fire = vif.awvalid && vif.awready;
    sample_w_fire = vif.wvalid && vif.wready;
    sample_b_fire = vif.bvalid && vif.bready;
    sample_ar_fire = vif.arvalid && vif.arready;
    sample_r_fire = vif.rvalid && vif.rready;
    sample_awid = vif.awid;
    sample_awaddr = vif.awaddr;
    sample_awlen = vif.awlen;
    sample_awsize = vif.awsize;
    sample_awburst = vif.awburst;
    sample_awuser = vif.awuser;
    sample_w.data = vif.wdata;
    sample_w.strb = vif.wstrb;
    sample_w.last = vif.wlast;
    sample_w.user = vif.wuser;
    sample_arid = vif.arid;
    sample_araddr = vif.araddr;
    sample_arlen = vif.arlen;
    sample_arsize = vif.arsize;
    sample_arburst = vif.arburst;
    if (vif.awvalid) aw_offered[vif.awaddr[AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
  endfunction

  local function void take_write_address();
    tb_axi_write write = new;
    check_burst("AW", sample_awlen, sample_awsize, sample_awburst);
    write.id   = sample_awid;
    write.addr = line_of(sample_awaddr, "AW");
    write.user = sample_awuser;
    if (write_ids.exists(write.id)) begin
      tb_fail($sformatf("port %0d reuses write ID %0d while it is in flight", port, write.id));
    end
    if (write_busy.exists(write.addr)) begin
      tb_fail($sformatf("port %0d writes line %h again before the B response", port, write.addr));
    end
    write_ids[write.id] = 1'b1;
    write_busy[write.addr] = 1'b1;
    coverage.axi_write_start(port, write.addr);
    address_queue.push_back(write);
  endfunction

  // a write is complete once its address and both data beats are in
  local function void match_writes();
    while (address_queue.size() != 0 && data_queue.size() >= 2) begin
      tb_axi_write write;
      tb_w_beat_t  beats [2];
      write = address_queue.pop_front();
      beats[0] = data_queue.pop_front();
      beats[1] = data_queue.pop_front();
      if (beats[0].last || !beats[1].last) begin
        tb_fail($sformatf(
                "port %0d write of line %h has WLAST %b%b",
                port,
                write.addr,
                beats[1].last,
                beats[0].last
                ));
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (beats[beat].strb != '1) begin
          tb_fail($sformatf("port %0d write of line %h has partial strobes", port, write.addr));
        end
        write.value.data[256*beat+:256] = beats[beat].data;
        write.value.poison[beat] = beats[beat].user;
      end
      if (write.user != (beats[0].user || beats[1].user)) begin
        tb_fail($sformatf(
                "port %0d write of line %h has AWUSER %b and WUSER %b%b",
                port,
                write.addr,
                write.user,
                beats[1].user,
                beats[0].user
                ));
      end
      if (write.value.poison != 0) begin
        poisoned_writes++;
        coverage.error_cg.sample(TB_ERR_POISONED_WRITE);
      end
      if (cfg.trace) begin
        tb_note($sformatf("port %0d write line %h poison %b", port, write.addr,
                          write.value.poison));
      end
      ref_model.mem_write(write.addr, write.value);
      write.resp = AXI_RESP_OKAY;
      if (!write_count.exists(write.addr)) write_count[write.addr] = 0;
      write_count[write.addr]++;
      if (force_write_resp.exists(write.addr)) begin
        write.resp = force_write_resp[write.addr];
        force_write_resp.delete(write.addr);
        coverage.error_cg.sample(
            write.resp == AXI_RESP_SLVERR ? TB_ERR_WRITE_SLVERR : TB_ERR_WRITE_DECERR);
      end else if (rng.permille(cfg.write_error_permille)) begin
        write.resp = error_code();
        coverage.error_cg.sample(
            write.resp == AXI_RESP_SLVERR ? TB_ERR_WRITE_SLVERR : TB_ERR_WRITE_DECERR);
      end
      write.due = tb_cycle + 64'(latency());
      coverage.memory_cg.sample(port, 1'b1, int'(write.due - tb_cycle));
      responses.push_back(write);
    end
  endfunction

  local function void take_read_address();
    tb_axi_read read = new;
    bit error;
    check_burst("AR", sample_arlen, sample_arsize, sample_arburst);
    read.id   = sample_arid;
    read.addr = line_of(sample_araddr, "AR");
    if (read_ids.exists(read.id)) begin
      tb_fail($sformatf("port %0d reuses read ID %0d while it is in flight", port, read.id));
    end
    if (write_busy.exists(read.addr)) begin
      tb_fail($sformatf("port %0d reads line %h while its write waits for B", port, read.addr));
    end
    read_ids[read.id] = 1'b1;
    coverage.axi_read_start(port, geometry.bankset(read.addr), read.addr);
    read.value   = memory.read(read.addr);
    read.resp[0] = AXI_RESP_OKAY;
    read.resp[1] = AXI_RESP_OKAY;
    if (!read_count.exists(read.addr)) read_count[read.addr] = 0;
    read_count[read.addr]++;
    error = rng.permille(cfg.read_error_permille);
    if (force_read_resp.exists(read.addr)) begin
      read.resp[0] = force_read_resp[read.addr];
      read.resp[1] = force_read_resp[read.addr];
      force_read_resp.delete(read.addr);
      read_errors++;
      error = 1'b1;
      coverage.error_cg.sample(
          read.resp[0] == AXI_RESP_SLVERR ? TB_ERR_READ_SLVERR : TB_ERR_READ_DECERR);
    end else if (error) begin
      case (rng.range(
          0, 2
      ))
        0: read.resp[0] = error_code();
        1: read.resp[1] = error_code();
        default: begin
          read.resp[0] = error_code();
          read.resp[1] = error_code();
        end
      endcase
      read_errors++;
      coverage.error_cg.sample(
          (read.resp[0] == AXI_RESP_SLVERR ||
                                read.resp[1] == AXI_RESP_SLVERR) ? TB_ERR_READ_SLVERR :
                               TB_ERR_READ_DECERR);
    end
    if (read.value.poison != 0) coverage.error_cg.sample(TB_ERR_POISONED_READ);
    if (cfg.trace) begin
      tb_note($sformatf("port %0d read line %h poison %b error %b", port, read.addr,
                        read.value.poison, error));
    end
    ref_model.mem_read(read.addr, read.value, error);
    read.accept_cycle = tb_cycle;
    read.due = tb_cycle + 64'(latency());
    coverage.memory_cg.sample(port, 1'b0, int'(read.due - tb_cycle));
    reads.push_back(read);
  endfunction

  function void step();
    if (sample_aw_fire) take_write_address();
    if (sample_w_fire) data_queue.push_back(sample_w);
    match_writes();
    if (sample_b_fire) begin
      if (response_current.resp == AXI_RESP_OKAY) begin
        memory.write(response_current.addr, response_current.value);
      end else begin
        write_errors++;
      end
      ref_model.write_result(response_current.addr, response_current.resp == AXI_RESP_OKAY);
      write_ids.delete(response_current.id);
      write_busy.delete(response_current.addr);
      coverage.axi_write_end(port, response_current.addr);
      writes_done++;
      response_current = null;
    end
    if (sample_ar_fire) take_read_address();
    if (measuring) begin
      window_cycles++;
      if (sample_r_fire) window_beats++;
    end
    if (sample_r_fire) begin
      read_current.next_beat++;
      if (read_current.next_beat == 2) begin
        read_ids.delete(read_current.id);
        coverage.axi_read_end(port, geometry.bankset(read_current.addr), read_current.addr);
        foreach (reads[index]) begin
          if (reads[index] == read_current) begin
            reads.delete(index);
            break;
          end
        end
        reads_done++;
      end else begin
        read_current.due = tb_cycle + 64'(cfg.fixed_latency ? 0 : rng.range(0, 2));
      end
      read_current = null;
    end
    drive();
  endfunction

  local function void drive();
    bit fixed;
    bit writes_held;
    fixed = cfg.fixed_latency;
    write_stalls.step(rng);
    read_stalls.step(read_stall_rng);
    writes_held = hold_writes || write_stalls.request_held;
    vif.awready = !writes_held && (fixed || rng.chance(cfg.axi_ready_percent));
    vif.wready = !writes_held && (fixed || rng.chance(cfg.axi_ready_percent));
    vif.arready = !read_stalls.request_held && (fixed || rng.chance(cfg.axi_ready_percent));

    // write responses in any order
    if (response_current == null && !hold_responses && !write_stalls.response_held &&
        (fixed || rng.chance(cfg.axi_valid_percent))) begin
      int unsigned candidates[$];
      foreach (responses[index]) begin
        if (responses[index].due <= tb_cycle + 1) candidates.push_back(index);
      end
      if (candidates.size() != 0) begin
        int unsigned pick;
        pick = candidates[rng.range(0, candidates.size()-1)];
        response_current = responses[pick];
        responses.delete(pick);
      end
    end
    vif.bvalid = response_current != null;
    if (response_current != null) begin
      vif.bid   = response_current.id;
      vif.bresp = response_current.resp;
    end

    // read data out of order across IDs, beats of different reads interleaved
    if (read_current == null && !hold_reads && !read_stalls.response_held &&
        (fixed || rng.chance(cfg.axi_valid_percent))) begin
      int unsigned candidates[$];
      foreach (reads[index]) begin
        if (reads[index].due <= tb_cycle + 1 && !hold_read_lines.exists(reads[index].addr)) begin
          candidates.push_back(index);
        end
      end
      if (candidates.size() != 0) begin
        if (fixed) begin
          int unsigned oldest;
          oldest = candidates[0];
          foreach (candidates[index]) begin
            if (reads[candidates[index]].due < reads[oldest].due) oldest = candidates[index];
          end
          read_current = reads[oldest];
        end else begin
          read_current = reads[candidates[rng.range(0, candidates.size()-1)]];
        end
      end
    end
    vif.rvalid = read_current != null;
    if (read_current != null) begin
      int unsigned beat;
      beat = read_current.next_beat;
      vif.rid = read_current.id;
      vif.rresp = read_current.resp[beat];
      vif.rlast = beat == 1;
      vif.ruser = read_current.value.poison[beat];
      if (read_current.resp[beat] == AXI_RESP_OKAY) begin
        vif.rdata = tb_beat(read_current.value, beat);
      end else begin
        vif.rdata = {4{tb_mix64(64'(tb_cycle))}};
      end
    end
  endfunction

  function void start_window();
    measuring = 1'b1;
    window_cycles = 0;
    window_beats = 0;
  endfunction

  function void stop_window();
    measuring = 1'b0;
  endfunction

  // transactions outstanding at a reset are abandoned, completed writes stay in memory
  function void reset();
    address_queue.delete();
    data_queue.delete();
    responses.delete();
    response_current = null;
    reads.delete();
    read_current = null;
    write_ids.delete();
    read_ids.delete();
    write_busy.delete();
    sample_aw_fire = 1'b0;
    sample_w_fire  = 1'b0;
    sample_b_fire  = 1'b0;
    sample_ar_fire = 1'b0;
    sample_r_fire  = 1'b0;
    idle_outputs();
  endfunction
endclass
