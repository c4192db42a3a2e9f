module tb_maint;

  import cm_pkg::*;
  import cm_reg_pkg::*;

  localparam int unsigned NUM_CORES = 8;
  localparam int unsigned NUM_BANKSETS = 4;
  localparam int unsigned BANK_KB = 256;
  localparam int unsigned NUM_MSHRS = 16;
  localparam int unsigned BANKS = NUM_CORES + 1;
  localparam int unsigned SOURCES = NUM_BANKSETS * BANKS;
  localparam int unsigned INIT_CYCLES = 40;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef logic [31:0] word_t;
  typedef cm_inject_t inject_t;

  logic                          clk;
  logic                          rst_n;
  logic                          init_done;
  int unsigned                   cycle;
  int unsigned                   errors;

  // apb
  logic        [           11:0] paddr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  word_t                         pwdata;
  logic        [            3:0] pstrb;
  logic        [            2:0] pprot;
  word_t                         prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  // sidebands
  cm_config_t                    config_out;
  inject_t                       inject           [NUM_BANKSETS] [BANKS];
  logic                          ecc_valid        [NUM_BANKSETS] [BANKS];
  logic                          ecc_uncorrectable[NUM_BANKSETS] [BANKS];
  cm_laddr_t                     ecc_addr         [NUM_BANKSETS] [BANKS];
  logic                          parity_valid     [NUM_BANKSETS] [BANKS];
  cm_laddr_t                     parity_addr      [NUM_BANKSETS] [BANKS];
  logic                          fatal_valid      [NUM_BANKSETS];
  cm_laddr_t                     fatal_addr       [NUM_BANKSETS];
  logic                          axi_valid        [   MEM_PORTS];
  logic                          axi_write        [   MEM_PORTS];
  cm_laddr_t                     axi_addr         [   MEM_PORTS];
  cm_event_t                     events           [   NUM_CORES];
  logic        [NUM_CLASSES-1:0] ep_tx_valid;
  cm_flit_t                      ep_tx_flit       [ NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] ep_tx_ready;
  logic                          ep_rx_valid;
  cm_flit_t                      ep_rx_flit;
  logic        [NUM_CLASSES-1:0] ep_rx_ready;
  logic                          drain_request;
  logic                          drain_done;

  cm_maint #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .init_done_i             (init_done),
      .paddr_i                 (paddr),
      .psel_i                  (psel),
      .penable_i               (penable),
      .pwrite_i                (pwrite),
      .pwdata_i                (pwdata),
      .pstrb_i                 (pstrb),
      .pprot_i                 (pprot),
      .prdata_o                (prdata),
      .pready_o                (pready),
      .pslverr_o               (pslverr),
      .irq_o                   (irq),
      .config_o                (config_out),
      .inject_o                (inject),
      .bank_ecc_valid_i        (ecc_valid),
      .bank_ecc_uncorrectable_i(ecc_uncorrectable),
      .bank_ecc_addr_i         (ecc_addr),
      .bank_parity_valid_i     (parity_valid),
      .bank_parity_addr_i      (parity_addr),
      .locator_fatal_valid_i   (fatal_valid),
      .locator_fatal_addr_i    (fatal_addr),
      .axi_error_valid_i       (axi_valid),
      .axi_error_write_i       (axi_write),
      .axi_error_addr_i        (axi_addr),
      .event_i                 (events),
      .ep_tx_valid_o           (ep_tx_valid),
      .ep_tx_flit_o            (ep_tx_flit),
      .ep_tx_ready_i           (ep_tx_ready),
      .ep_rx_valid_i           (ep_rx_valid),
      .ep_rx_flit_i            (ep_rx_flit),
      .ep_rx_ready_o           (ep_rx_ready),
      .drain_request_o         (drain_request),
      .drain_done_i            (drain_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "too many mismatches");
    end
  endtask

  // reference model of the register file
  word_t     model_migration;
  word_t     model_rate;
  word_t     model_irq_enable;
  word_t     model_irq_status;
  word_t     model_inject;
  word_t     model_maint_way;
  word_t     model_maint_cmd;
  word_t     model_maint_lo;
  word_t     model_maint_hi;
  bit        model_record_valid[ERROR_KINDS];
  cm_laddr_t model_record_addr [ERROR_KINDS];
  longint    model_record_count[ERROR_KINDS];
  longint    model_counter     [  NUM_CORES] [COUNTERS];

  function automatic word_t strobe_mask(input logic [3:0] strobe);
    word_t mask;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      mask[byte_index*8+:8] = {8{strobe[byte_index]}};
    end
    return mask;
  endfunction

  function automatic word_t merge(input word_t old, input word_t value, input logic [3:0] strobe,
                                  input word_t writable);
    word_t mask;
    mask = strobe_mask(strobe) & writable;
    return (old & ~mask) | (value & mask);
  endfunction

  // apb master
  task automatic apb_access(input logic [11:0] addr, input logic write, input word_t data,
                            input logic [3:0] strobe, output word_t read_data,
                            output logic slave_error);
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? data : word_t'($urandom);
    pstrb <= write ? strobe : 4'h0;
    pprot <= 3'($urandom);
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    read_data   = prdata;
    slave_error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input word_t data, input logic [3:0] strobe,
                           input logic expect_error);
    word_t read_data;
    logic  slave_error;
    apb_access(addr, 1'b1, data, strobe, read_data, slave_error);
    if (slave_error !== expect_error) begin
      fail($sformatf("write %03h: pslverr %0b, expected %0b", addr, slave_error, expect_error));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output word_t data, input logic expect_error);
    logic slave_error;
    apb_access(addr, 1'b0, '0, 4'h0, data, slave_error);
    if (slave_error !== expect_error) begin
      fail($sformatf("read %03h: pslverr %0b, expected %0b", addr, slave_error, expect_error));
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input word_t expected, input string what);
    word_t data;
    apb_read(addr, data, 1'b0);
    if (data !== expected) begin
      fail($sformatf("%s (%03h): read %08h, expected %08h", what, addr, data, expected));
    end
  endtask

  function automatic logic [11:0] error_reg(input int kind, input int offset);
    return 12'(REG_ERROR_BASE + kind * ERROR_STRIDE + offset);
  endfunction

  function automatic logic [11:0] counter_reg(input int core, input int counter, input bit high);
    return 12'(REG_COUNTER_BASE + core * COUNTER_CORE_STRIDE + counter * COUNTER_STRIDE +
               (high ? 4 : 0));
  endfunction

  task automatic check_error_records();
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      logic [39:0] address;
      address = model_record_valid[kind] ? {model_record_addr[kind], 6'b0} : '0;
      expect_read(error_reg(kind, ERROR_ADDR_LO), address[31:0], $sformatf("error %0d low", kind));
      expect_read(error_reg(kind, ERROR_ADDR_HI), word_t'(address[39:32]), $sformatf(
                  "error %0d high", kind));
      expect_read(error_reg(kind, ERROR_COUNT), word_t'(model_record_count[kind]), $sformatf(
                  "error %0d count", kind));
      expect_read(error_reg(kind, ERROR_STATUS), word_t'(model_record_valid[kind]), $sformatf(
                  "error %0d status", kind));
    end
  endtask

  task automatic check_counters();
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        logic [47:0] value;
        value = 48'(model_counter[core][counter]);
        expect_read(counter_reg(core, counter, 0), value[31:0], $sformatf(
                    "core %0d counter %0d low", core, counter));
        expect_read(counter_reg(core, counter, 1), word_t'(value[47:32]), $sformatf(
                    "core %0d counter %0d high", core, counter));
      end
    end
  endtask

  task automatic idle_sidebands();
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ecc_valid[bankset][bank] = 1'b0;
        ecc_uncorrectable[bankset][bank] = 1'b0;
        ecc_addr[bankset][bank] = '0;
        parity_valid[bankset][bank] = 1'b0;
        parity_addr[bankset][bank] = '0;
      end
      fatal_valid[bankset] = 1'b0;
      fatal_addr[bankset]  = '0;
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      axi_valid[port] = 1'b0;
      axi_write[port] = 1'b0;
      axi_addr[port]  = '0;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      events[core] = '0;
    end
  endtask

  // one cycle of random error events, logged into the model in source order
  task automatic drive_error_cycle(input int density);
    bit        seen [ERROR_KINDS];
    cm_laddr_t first[ERROR_KINDS];
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      seen[kind] = 0;
    end
    @(negedge clk);
    idle_sidebands();
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if ($urandom_range(0, 99) < density) begin
          ecc_valid[bankset][bank] = 1'b1;
          ecc_uncorrectable[bankset][bank] = 1'($urandom);
          ecc_addr[bankset][bank] = {$urandom, $urandom};
        end
        if ($urandom_range(0, 99) < density) begin
          parity_valid[bankset][bank] = 1'b1;
          parity_addr[bankset][bank]  = {$urandom, $urandom};
        end
      end
    end
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      if ($urandom_range(0, 99) < density) begin
        fatal_valid[bankset] = 1'b1;
        fatal_addr[bankset]  = {$urandom, $urandom};
      end
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      if ($urandom_range(0, 99) < density) begin
        axi_valid[port] = 1'b1;
        axi_write[port] = 1'($urandom);
        axi_addr[port]  = {$urandom, $urandom};
      end
    end

    // lowest source index first: banks by bankset and bank, locators, memory ports
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (ecc_valid[bankset][bank]) begin
          log_error(ecc_uncorrectable[bankset][bank] ? ERROR_UNCORRECTABLE : ERROR_CORRECTABLE,
                    ecc_addr[bankset][bank]);
        end
        if (parity_valid[bankset][bank]) begin
          log_error(ERROR_TAG_PARITY, parity_addr[bankset][bank]);
        end
      end
    end
    for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      if (fatal_valid[bankset]) begin
        log_error(ERROR_LOCATOR_FATAL, fatal_addr[bankset]);
      end
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      if (axi_valid[port]) begin
        log_error(axi_write[port] ? ERROR_AXI_WRITE : ERROR_AXI_READ, axi_addr[port]);
      end
    end
    @(negedge clk);
    idle_sidebands();
  endtask

  function automatic void log_error(input cm_error_e kind, input cm_laddr_t address);
    if (!model_record_valid[kind]) begin
      model_record_valid[kind] = 1;
      model_record_addr[kind]  = address;
    end
    model_record_count[kind]++;
    model_irq_status[kind] = 1'b1;
  endfunction

  function automatic bit model_irq();
    return (model_irq_status & model_irq_enable) != 0;
  endfunction

  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  // tests
  task automatic test_pready_before_init();
    word_t       data;
    logic        slave_error;
    int unsigned waited;
    // a transfer started during the sweep completes only after it
    fork
      apb_access(REG_STATUS, 1'b0, '0, 4'h0, data, slave_error);
      begin
        waited = 0;
        repeat (INIT_CYCLES) begin
          @(posedge clk);
          if (pready) begin
            fail("pready high before init_done");
          end
          waited++;
        end
        init_done <= 1'b1;
      end
    join
    if (slave_error || data[STATUS_INIT_DONE] !== 1'b1) begin
      fail($sformatf("first status read %08h error %0b", data, slave_error));
    end
  endtask

  task automatic test_reset_values();
    expect_read(REG_ID, 32'h434D_4C32, "id");
    expect_read(REG_VERSION, 32'h0001_0000, "version");
    expect_read(REG_BUILD,
                word_t'(NUM_CORES | (NUM_BANKSETS << 4) | (NUM_MSHRS << 8) | (BANK_KB << 16)),
                "build");
    expect_read(REG_STATUS, 32'h1, "status");
    expect_read(REG_MIGRATION, model_migration, "migration");
    expect_read(REG_RATE, model_rate, "rate");
    expect_read(REG_PLACEMENT, 32'h0, "placement");
    if (config_out.placement_static !== 1'b0) fail("placement is not local after reset");
    apb_write(REG_PLACEMENT, 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read(REG_PLACEMENT, 32'h1, "placement after write");
    if (config_out.placement_static !== 1'b1) fail("placement is not static after its write");
    apb_write(REG_PLACEMENT, 32'h0, 4'hF, 1'b0);
    expect_read(REG_PLACEMENT, 32'h0, "placement after clear");
    expect_read(REG_COUNTER_CTRL, 32'h0, "counter control");
    expect_read(REG_MAINT_ADDR_LO, 32'h0, "maintenance address low");
    expect_read(REG_MAINT_ADDR_HI, 32'h0, "maintenance address high");
    expect_read(REG_MAINT_WAY, 32'h0, "maintenance way");
    expect_read(REG_MAINT_CMD, 32'h0, "maintenance command");
    expect_read(REG_MAINT_STATUS, 32'h0, "maintenance status");
    expect_read(REG_IRQ_STATUS, 32'h0, "interrupt status");
    expect_read(REG_IRQ_ENABLE, model_irq_enable, "interrupt enable");
    expect_read(REG_INJECT, 32'h0, "injection");
    check_error_records();
    check_counters();
    if (irq !== 1'b0) begin
      fail("interrupt asserted after reset");
    end
    if (config_out.migration_enable !== 1'b1 || config_out.yard_threshold !== 2'd2 ||
        config_out.hub_threshold !== 2'd2 || config_out.rate_tokens !== 4'd4 ||
        config_out.rate_period !== 16'd128) begin
      fail("configuration output reset values");
    end
  endtask

  task automatic check_config();
    if (config_out.migration_enable !== model_migration[0] ||
        config_out.yard_threshold !== model_migration[5:4] ||
        config_out.hub_threshold !== model_migration[9:8] ||
        config_out.rate_tokens !== model_rate[3:0] || config_out.rate_period !== model_rate[31:16]) begin
      fail("configuration output does not follow the registers");
    end
  endtask

  task automatic test_read_write();
    for (int round = 0; round < 200; round++) begin
      word_t       data;
      logic  [3:0] strobe;
      int          pick;
      data   = $urandom;
      strobe = 4'($urandom);
      pick   = $urandom_range(0, 6);
      case (pick)
        0: begin
          apb_write(REG_MIGRATION, data, strobe, 1'b0);
          model_migration = merge(model_migration, data, strobe, 32'h0000_0331);
        end
        1: begin
          apb_write(REG_RATE, data, strobe, 1'b0);
          model_rate = merge(model_rate, data, strobe, 32'hFFFF_000F);
        end
        2: begin
          apb_write(REG_MAINT_ADDR_LO, data, strobe, 1'b0);
          model_maint_lo = merge(model_maint_lo, data, strobe, 32'hFFFF_FFC0);
        end
        3: begin
          apb_write(REG_MAINT_ADDR_HI, data, strobe, 1'b0);
          model_maint_hi = merge(model_maint_hi, data, strobe, 32'h0000_00FF);
        end
        4: begin
          apb_write(REG_MAINT_WAY, data, strobe, 1'b0);
          model_maint_way = merge(model_maint_way, data, strobe, 32'h3F0F_00FF);
        end
        5: begin
          data[31] = 1'b0;
          apb_write(REG_MAINT_CMD, data, strobe, 1'b0);
          model_maint_cmd = merge(model_maint_cmd, data, strobe, 32'h0000_0033);
        end
        default: begin
          data[31] = 1'b0;
          apb_write(REG_INJECT, data, strobe, 1'b0);
          model_inject = merge(model_inject, data, strobe, 32'h003F_1FF3);
        end
      endcase
      expect_read(REG_MIGRATION, model_migration, "migration");
      expect_read(REG_RATE, model_rate, "rate");
      expect_read(REG_MAINT_ADDR_LO, model_maint_lo, "maintenance address low");
      expect_read(REG_MAINT_ADDR_HI, model_maint_hi, "maintenance address high");
      expect_read(REG_MAINT_WAY, model_maint_way, "maintenance way");
      expect_read(REG_MAINT_CMD, model_maint_cmd, "maintenance command");
      expect_read(REG_INJECT, model_inject, "injection");
      check_config();
    end

    // read-only registers ignore writes without an error
    apb_write(REG_ID, 32'hFFFF_FFFF, 4'hF, 1'b0);
    apb_write(REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read(REG_ID, 32'h434D_4C32, "id after write");
    expect_read(REG_STATUS, 32'h1, "status after write");
  endtask

  task automatic test_unmapped();
    logic  [11:0] holes[$];
    word_t        data;
    holes = '{
        12'h00C,
        12'h014,
        12'h02C,
        12'h034,
        12'h054,
        12'h068,
        12'h074,
        12'h080,
        12'h0FC,
        12'h160,
        12'h1FC,
        12'h238,
        12'h23C,
        12'h3F8,
        12'h400,
        12'hFFC,
        12'h001,
        12'h002,
        12'h203
    };
    foreach (holes[index]) begin
      apb_read(holes[index], data, 1'b1);
      apb_write(holes[index], $urandom, 4'hF, 1'b1);
    end
    for (int round = 0; round < 50; round++) begin
      logic [11:0] addr;
      addr = 12'($urandom_range(12'h400, 12'hFFF));
      apb_read(addr, data, 1'b1);
    end
    expect_read(REG_MIGRATION, model_migration, "migration after unmapped writes");
  endtask

  task automatic test_refused_writes();
    // a start with a reserved OP or TARGET, or a way outside the build, is refused
    for (int round = 0; round < 12; round++) begin
      word_t data;
      data = $urandom | 32'h8000_0000;
      case (round % 3)
        0: data[1:0] = 2'd3;
        1: data[5:4] = 2'd3;
        default: begin
          word_t bad_way;
          data[5:4] = 2'd1;
          data[1:0] = 2'($urandom_range(0, 2));
          bad_way   = word_t'($urandom_range(BANKS, 15)) << 24;
          apb_write(REG_MAINT_WAY, bad_way, 4'hF, 1'b0);
          model_maint_way = bad_way;
        end
      endcase
      apb_write(REG_MAINT_CMD, data, 4'hF, 1'b1);
      expect_read(REG_MAINT_CMD, model_maint_cmd, "maintenance command after a start");
      expect_read(REG_MAINT_STATUS, 32'h0, "maintenance status after a start");
    end
    apb_write(REG_MAINT_WAY, 32'h0, 4'hF, 1'b0);
    model_maint_way = 32'h0;

    // a start bit without its byte strobe is not a start
    apb_write(REG_MAINT_CMD, 32'h8000_0012, 4'h1, 1'b0);
    model_maint_cmd = merge(model_maint_cmd, 32'h8000_0012, 4'h1, 32'h0000_0033);
    expect_read(REG_MAINT_CMD, model_maint_cmd, "maintenance command without start strobe");
  endtask

  // locator model: takes requests with random readiness, returns the credit and later the done
  typedef struct {
    int unsigned due;
    cm_hdr_t hdr;
  } answer_t;

  answer_t     answers      [           $];
  cm_hdr_t     requests     [           $];
  bit          model_credit [NUM_BANKSETS];
  int unsigned dones_owed;
  int unsigned done_latency;

  // memory interfaces: the drain ends a random time after the request, and DONE must wait for it
  int unsigned drain_wait;
  bit          drain_ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_done <= 1'b0;
      drain_wait  = 0;
      drain_ended = 1'b0;
    end else if (!drain_request) begin
      drain_done <= 1'b0;
      drain_wait = $urandom_range(0, 40);
    end else begin
      if (!drain_done && !drain_ended && dones_owed != 0)
        fail("write-back drain requested before every locator answered");
      if (drain_wait == 0) drain_done <= 1'b1;
      else drain_wait--;
      drain_ended = drain_done;
    end
  end

  function automatic cm_hdr_t locator_answer(input int bankset, input cm_op_e op);
    cm_hdr_t hdr;
    hdr = '0;
    hdr.cls = CLASS_RSP;
    hdr.dst = EP_MAINT;
    hdr.src = EP_LOC_BASE + cm_ep_t'(bankset);
    hdr.op = op;
    hdr.credit = (op == OP_CREDIT) ? CREDIT_MAINT : cm_credit_e'(0);
    hdr.last = 1'b1;
    return hdr;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_tx_ready <= '0;
      ep_rx_valid <= 1'b0;
      ep_rx_flit  <= '0;
      answers.delete();
      dones_owed = 0;
      for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) model_credit[bankset] = 1'b1;
    end else begin
      if (ep_tx_valid[CLASS_REQ] && ep_tx_ready[CLASS_REQ]) begin
        cm_hdr_t hdr;
        int      bankset;
        answer_t answer;
        hdr = ep_tx_flit[CLASS_REQ].hdr;
        bankset = int'(hdr.dst) - int'(EP_LOC_BASE);
        if (hdr.cls != CLASS_REQ || hdr.op != OP_MAINT_REQ || hdr.src != EP_MAINT ||
            bankset < 0 || bankset >= NUM_BANKSETS || !hdr.last) begin
          fail($sformatf("malformed maintenance request op %0d dst %0d", hdr.op, hdr.dst));
        end else begin
          if (!model_credit[bankset])
            fail($sformatf("request to locator %0d without credit", bankset));
          model_credit[bankset] = 1'b0;
          requests.push_back(hdr);
          answer.due = cycle + $urandom_range(1, 12);
          answer.hdr = locator_answer(bankset, OP_CREDIT);
          answers.push_back(answer);
          answer.due = cycle + $urandom_range(done_latency / 2, done_latency);
          answer.hdr = locator_answer(bankset, OP_MAINT_DONE);
          answers.push_back(answer);
          dones_owed++;
        end
      end
      ep_tx_ready <= '0;
      ep_tx_ready[CLASS_REQ] <= ($urandom_range(0, 2) != 0);

      // one answer a cycle, the earliest due first
      ep_rx_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (answers[index]) begin
          if (answers[index].due <= cycle && (pick < 0 || answers[index].due < answers[pick].due))
            pick = index;
        end
        if (pick >= 0) begin
          int bankset;
          ep_rx_valid <= 1'b1;
          ep_rx_flit  <= '{hdr: answers[pick].hdr, data: '0};
          bankset = int'(answers[pick].hdr.src) - int'(EP_LOC_BASE);
          if (answers[pick].hdr.op == OP_CREDIT) model_credit[bankset] = 1'b1;
          else dones_owed--;
          answers.delete(pick);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ep_rx_valid && !ep_rx_ready[CLASS_RSP]) begin
      fail("maintenance endpoint refuses an answer");
    end
  end

  // requests that one operation must send, checked in any order
  task automatic check_requests(input int target, input int op, input cm_laddr_t line,
                                input word_t way_fields);
    int expected_count;
    bit seen[NUM_BANKSETS];
    expected_count = (target == 2) ? NUM_BANKSETS : 1;
    if (requests.size() != expected_count) begin
      fail($sformatf(
           "target %0d sent %0d requests, expected %0d", target, requests.size(), expected_count));
    end
    foreach (seen[bankset]) seen[bankset] = 0;
    foreach (requests[index]) begin
      cm_hdr_t hdr;
      int      bankset;
      hdr = requests[index];
      bankset = int'(hdr.dst) - int'(EP_LOC_BASE);
      if (hdr.maint != cm_maint_e'(op))
        fail($sformatf("request carries op %0d, expected %0d", hdr.maint, op));
      if (seen[bankset]) fail($sformatf("two requests to locator %0d", bankset));
      seen[bankset] = 1;
      case (target)
        0: begin
          if (hdr.addr != line || hdr.valid_line || hdr.keep || bankset != int'(line[1:0])) begin
            fail($sformatf(
                 "request by address to %0d for line %h, expected %h", bankset, hdr.addr, line));
          end
        end
        1: begin
          if (!hdr.valid_line || hdr.keep || bankset != int'(way_fields[29:28]) ||
              hdr.bank != way_fields[27:24] || hdr.way != way_fields[19:16] ||
              hdr.addr[9:2] != way_fields[7:0] || hdr.addr[1:0] != way_fields[29:28]) begin
            fail($sformatf(
                 "request by way to %0d: bank %0d way %0d set %0d",
                 bankset,
                 hdr.bank,
                 hdr.way,
                 hdr.addr[9:2]
                 ));
          end
        end
        default: begin
          if (!hdr.keep || hdr.valid_line) fail("flush request does not name every line");
        end
      endcase
    end
    requests.delete();
  endtask

  task automatic test_operations(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int        target;
      int        op;
      cm_laddr_t line;
      word_t     way_fields;
      word_t     status;
      int        polls;
      target = $urandom_range(0, 2);
      op = $urandom_range(0, 2);
      line = {$urandom, $urandom};
      way_fields = (word_t'($urandom_range(0, NUM_BANKSETS - 1)) << 28) |
          (word_t'($urandom_range(0, BANKS - 1)) << 24) | (word_t'($urandom_range(0, 15)) << 16) |
          word_t'($urandom_range(0, 255));
      done_latency = (round % 4 == 0) ? 200 : 30;
      apb_write(REG_MAINT_ADDR_LO, {line[25:0], 6'b0}, 4'hF, 1'b0);
      apb_write(REG_MAINT_ADDR_HI, word_t'(line[33:26]), 4'hF, 1'b0);
      apb_write(REG_MAINT_WAY, way_fields, 4'hF, 1'b0);
      model_maint_lo  = {line[25:0], 6'b0};
      model_maint_hi  = word_t'(line[33:26]);
      model_maint_way = way_fields;
      model_maint_cmd = word_t'(target << 4) | word_t'(op);
      apb_write(REG_MAINT_CMD, 32'h8000_0000 | model_maint_cmd, 4'hF, 1'b0);
      expect_read(REG_MAINT_CMD, model_maint_cmd, "maintenance command after a start");

      // a second start is refused while the first runs
      if (done_latency > 100) begin
        expect_read(REG_MAINT_STATUS, 32'h2, "maintenance status while busy");
        expect_read(REG_STATUS, 32'h3, "status while busy");
        apb_write(REG_MAINT_CMD, 32'h8000_0000, 4'hF, 1'b1);
      end

      polls = 0;
      do begin
        apb_read(REG_MAINT_STATUS, status, 1'b0);
        polls++;
        if (polls > 1000) fail("maintenance operation never completes");
      end while (!status[MAINT_STATUS_DONE] && polls <= 1000);
      if (status !== 32'h1) fail($sformatf("maintenance status %08h at completion", status));
      if (dones_owed != 0) fail("done before every locator answered");
      if (!drain_ended) fail("done before the write-back drain ended");
      drain_ended = 1'b0;
      check_requests(target, op, line, way_fields);
      model_irq_status[IRQ_MAINT_DONE] = 1'b1;
      settle();
      expect_read(REG_IRQ_STATUS, model_irq_status, "interrupt status after completion");
      if (irq !== model_irq()) fail("interrupt level after completion");

      apb_write(REG_MAINT_STATUS, 32'h1, 4'h1, 1'b0);
      expect_read(REG_MAINT_STATUS, 32'h0, "maintenance status after the clear");
      if (round % 2 == 0) begin
        apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE, 4'hF, 1'b0);
        model_irq_status[IRQ_MAINT_DONE] = 1'b0;
      end
    end
    settle();
    if (requests.size() != 0 || answers.size() != 0) fail("locator traffic left over");
  endtask

  // injection pulses are watched for the whole test
  int unsigned inject_pulses;
  int          inject_expect_bankset;
  int          inject_expect_bank;
  inject_t     inject_expect;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (inject[bankset][bank].valid) begin
            inject_pulses++;
            if (bankset != inject_expect_bankset || bank != inject_expect_bank ||
                inject[bankset][bank].kind !== inject_expect.kind ||
                inject[bankset][bank].bit_index !== inject_expect.bit_index) begin
              fail($sformatf("injection pulse at bankset %0d bank %0d", bankset, bank));
            end
          end
        end
      end
    end
  end

  task automatic test_injection();
    for (int round = 0; round < 40; round++) begin
      word_t       data;
      int          kind;
      int          bank;
      int          bankset;
      int unsigned pulses_before;
      bit          legal;
      kind = $urandom_range(0, 3);
      bank = $urandom_range(0, 15);
      bankset = $urandom_range(0, 3);
      if (round < 30) begin
        bank = $urandom_range(0, BANKS - 1);
        bankset = $urandom_range(0, NUM_BANKSETS - 1);
      end
      legal = (bank < BANKS) && (bankset < NUM_BANKSETS);
      data = word_t'(kind) | (word_t'($urandom_range(0, 511)) << 4) | (word_t'(bank) << 16) |
          (word_t'(bankset) << 20) | 32'h8000_0000;
      inject_expect_bankset = bankset;
      inject_expect_bank = bank;
      inject_expect.kind = cm_inject_e'(kind);
      inject_expect.bit_index = data[12:4];
      pulses_before = inject_pulses;
      apb_write(REG_INJECT, data, 4'hF, !legal);
      if (legal) begin
        model_inject = data & 32'h003F_1FF3;
      end
      repeat (3) @(posedge clk);
      if (inject_pulses != pulses_before + (legal ? 1 : 0)) begin
        fail($sformatf("injection round %0d: %0d pulses", round, inject_pulses - pulses_before));
      end
      expect_read(REG_INJECT, model_inject, "injection fields");
    end
  endtask

  task automatic test_error_log();
    // sparse events first, then dense ones with several sources per cycle
    for (int round = 0; round < 60; round++) begin
      drive_error_cycle(round < 20 ? 2 : 12);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      if (round % 10 == 9) begin
        settle();
        check_error_records();
        expect_read(REG_IRQ_STATUS, model_irq_status, "interrupt status");
        if (irq !== model_irq()) begin
          fail("interrupt level");
        end
      end
    end

    // write-one-to-clear of single records
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      if (kind % 2 == 0) begin
        apb_write(error_reg(kind, ERROR_STATUS), 32'h1, 4'h1, 1'b0);
        model_record_valid[kind] = 0;
        model_record_count[kind] = 0;
      end else begin
        apb_write(error_reg(kind, ERROR_STATUS), 32'h0, 4'hF, 1'b0);
        apb_write(error_reg(kind, ERROR_COUNT), 32'hFFFF_FFFF, 4'hF, 1'b0);
      end
    end
    settle();
    check_error_records();

    // a new record captures the first address again
    drive_error_cycle(5);
    settle();
    check_error_records();
  endtask

  task automatic test_interrupt();
    // enable every source and check the level follows status and enable
    for (int round = 0; round < 30; round++) begin
      word_t enable;
      word_t clear;
      enable = word_t'($urandom) & 32'h0000_013F;
      apb_write(REG_IRQ_ENABLE, enable, 4'hF, 1'b0);
      model_irq_enable = enable;
      if (round % 3 == 0) begin
        drive_error_cycle(3);
      end
      settle();
      expect_read(REG_IRQ_STATUS, model_irq_status, "interrupt status");
      if (irq !== model_irq()) begin
        fail($sformatf("interrupt level round %0d", round));
      end
      clear = $urandom;
      apb_write(REG_IRQ_STATUS, clear, 4'hF, 1'b0);
      model_irq_status = model_irq_status & ~clear;
      settle();
      if (irq !== model_irq()) begin
        fail($sformatf("interrupt level after clear round %0d", round));
      end
    end
    expect_read(REG_IRQ_ENABLE, model_irq_enable, "interrupt enable");
  endtask

  task automatic test_counters(input int cycles);
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      for (int core = 0; core < NUM_CORES; core++) begin
        events[core] = '0;
        if ($urandom_range(0, 3) == 0) begin
          events[core].valid = 1'b1;
          events[core].op = cm_req_e'($urandom_range(0, 4));
          events[core].served = cm_served_e'($urandom_range(0, 3));
          events[core].latency = 16'($urandom);
          model_counter[core][events[core].served]++;
          model_counter[core][COUNTER_REQUESTS]++;
          if (events[core].op == REQ_READ_SHARED || events[core].op == REQ_READ_UNIQUE) begin
            model_counter[core][COUNTER_READS]++;
            model_counter[core][COUNTER_READ_LATENCY] += longint'(events[core].latency);
          end
        end
      end
    end
    @(negedge clk);
    idle_sidebands();
    settle();
    check_counters();
  endtask

  task automatic clear_counters();
    apb_write(REG_COUNTER_CTRL, 32'h1, 4'h1, 1'b0);
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        model_counter[core][counter] = 0;
      end
    end
    settle();
    check_counters();
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cycle = 0;
    errors = 0;
    inject_pulses = 0;
    inject_expect_bankset = -1;
    inject_expect_bank = -1;
    inject_expect = '0;
    rst_n = 1'b0;
    init_done = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    idle_sidebands();
    model_migration = 32'h0000_0221;
    model_rate = 32'h0080_0004;
    model_irq_enable = 32'h0000_002A;
    model_irq_status = 0;
    model_inject = 0;
    model_maint_way = 0;
    model_maint_cmd = 0;
    model_maint_lo = 0;
    model_maint_hi = 0;
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      model_record_valid[kind] = 0;
      model_record_addr[kind]  = '0;
      model_record_count[kind] = 0;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        model_counter[core][counter] = 0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    test_pready_before_init();
    test_reset_values();
    test_read_write();
    test_unmapped();
    test_refused_writes();
    test_operations(60);
    apb_write(REG_IRQ_ENABLE, 32'h0000_0100, 4'hF, 1'b0);
    model_irq_enable = 32'h0000_0100;
    test_operations(20);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    model_irq_status = 0;
    test_injection();
    test_error_log();
    test_interrupt();
    test_counters(3000);
    clear_counters();
    test_counters(500);

    if (ep_tx_valid !== '0 || ep_rx_ready !== 3'b100 || requests.size() != 0) begin
      fail("maintenance endpoint is not idle");
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
