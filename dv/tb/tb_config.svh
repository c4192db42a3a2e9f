class tb_config;
  int unsigned num_cores;
  int unsigned num_banksets;
  int unsigned bank_kb;
  int unsigned num_mshrs;
  bit [63:0] seed;

  // L1 agents
  int unsigned l1_lines = 16;
  int unsigned issue_percent = 30;
  int unsigned held_percent = 40;
  int unsigned load_percent = 45;
  int unsigned store_percent = 40;
  int unsigned upgrade_percent = 70;
  int unsigned writeback_from_e_percent = 30;
  int unsigned reissue_after_evict_percent = 20;
  int unsigned req_valid_percent = 100;
  int unsigned rsp_ready_percent = 100;
  int unsigned snp_ready_percent = 100;
  int unsigned wdata_valid_percent = 100;
  int unsigned max_outstanding = 40;

  // AXI memory
  int unsigned mem_latency_min = 10;
  int unsigned mem_latency_max = 40;
  int unsigned axi_ready_percent = 100;
  int unsigned axi_valid_percent = 100;
  int unsigned read_error_permille = 0;
  int unsigned write_error_permille = 0;
  bit fixed_latency = 0;
  int unsigned fixed_latency_cycles = 50;

  // limits
  bit trace;
  bit keep_history;
  int unsigned request_bound = 20000;
  int unsigned stall_bound = 20000;
  longint unsigned max_cycles = 2000000;

  function new(int unsigned num_cores, int unsigned num_banksets, int unsigned bank_kb,
               int unsigned num_mshrs, bit [63:0] seed);
    this.num_cores = num_cores;
    this.num_banksets = num_banksets;
    this.bank_kb = bank_kb;
    this.num_mshrs = num_mshrs;
    this.seed = seed;
  endfunction

  // random backpressure on every core and AXI channel
  function void backpressure();
    req_valid_percent   = 70;
    wdata_valid_percent = 70;
    rsp_ready_percent   = 60;
    snp_ready_percent   = 60;
    axi_ready_percent   = 60;
    axi_valid_percent   = 70;
  endfunction
endclass
