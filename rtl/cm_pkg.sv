package cm_pkg;

  // fixed geometry
  localparam int unsigned PADDR_W = 40;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LADDR_W = PADDR_W - LINE_OFFSET_W;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BEATS = 2;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned MAX_CORES = 8;
  localparam int unsigned MAX_BANKSETS = 4;
  localparam int unsigned CORE_W = 3;
  localparam int unsigned BANKSET_W = 2;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned MAX_SET_W = 8;
  localparam int unsigned MAX_TAG_W = 29;
  localparam int unsigned HUB_SUBBANKS = 4;
  localparam int unsigned SUBBANK_W = 2;

  // transaction resources
  localparam int unsigned ROB_DEPTH = 32;
  localparam int unsigned TXN_W = 5;
  localparam int unsigned MAX_MSHRS = 16;
  localparam int unsigned MSHR_W = 4;
  localparam int unsigned FILL_BUFFERS = 4;
  localparam int unsigned FILL_W = 2;
  localparam int unsigned TXN_TABLE_DEPTH = 8;
  localparam int unsigned MIGRATION_SLOTS = 4;

  // end-to-end credits
  localparam int unsigned YARD_REQ_CREDITS = 4;
  localparam int unsigned HUB_REQ_CREDITS = 2;
  localparam int unsigned LOC_REQ_CREDITS = 4;
  localparam int unsigned BANK_CMD_CREDITS = 4;
  localparam int unsigned WB_BUFFER_DEPTH = 16;

  // memory side
  localparam int unsigned MEM_PORTS = 2;
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned AXI_DATA_W = DATA_W;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_READS = 32;
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // configuration port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // mesh
  localparam int unsigned MESH_DIM = 4;
  localparam int unsigned ROUTERS = 16;
  localparam int unsigned ROUTER_W = 4;
  localparam int unsigned EP_W = 6;
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned VC_DEPTH = 4;

  // adapter intakes of an edge node
  localparam int unsigned CORE_INTAKES = 2;
  localparam int unsigned INTAKE_MESH = 0;
  localparam int unsigned INTAKE_LOCAL = 1;

  typedef logic [LADDR_W-1:0] cm_laddr_t;
  typedef logic [DATA_W-1:0] cm_data_t;
  typedef logic [WAY_W-1:0] cm_way_t;
  typedef logic [CORE_W-1:0] cm_core_t;
  typedef logic [BANKSET_W-1:0] cm_bankset_t;
  typedef logic [BANK_W-1:0] cm_bank_t;
  typedef logic [MAX_CORES-1:0] cm_sharers_t;
  typedef logic [TXN_W-1:0] cm_txn_t;
  typedef logic [MSHR_W-1:0] cm_mshr_t;
  typedef logic [FILL_W-1:0] cm_fill_t;
  typedef logic [SUBBANK_W-1:0] cm_subbank_t;
  typedef logic [EP_W-1:0] cm_ep_t;
  typedef logic [ROUTER_W-1:0] cm_router_t;

  // line state as seen by the bank directory and granted to cores
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } cm_mesi_e;

  // core requests
  typedef enum logic [2:0] {
    REQ_READ_SHARED = 3'd0,
    REQ_READ_UNIQUE = 3'd1,
    REQ_UPGRADE = 3'd2,
    REQ_WRITEBACK = 3'd3,
    REQ_EVICT = 3'd4
  } cm_req_e;

  // snoops to cores
  typedef enum logic {
    SNP_INVALIDATE = 1'b0,
    SNP_DOWNGRADE  = 1'b1
  } cm_snp_e;

  // where a request was served
  typedef enum logic [1:0] {
    SERVED_YARD = 2'd0,
    SERVED_HUB = 2'd1,
    SERVED_FAR = 2'd2,
    SERVED_MEMORY = 2'd3
  } cm_served_e;

  // upstream data beat kinds
  typedef enum logic {
    WDATA_WRITEBACK = 1'b0,
    WDATA_SNOOP = 1'b1
  } cm_wdata_e;

  // maintenance operations on a line or a way
  typedef enum logic [1:0] {
    MAINT_CLEAN = 2'd0,
    MAINT_INVALIDATE = 2'd1,
    MAINT_CLEAN_INVALIDATE = 2'd2
  } cm_maint_e;

  // credit pools returned by OP_CREDIT
  typedef enum logic [1:0] {
    CREDIT_LOC_REQ = 2'd0,
    CREDIT_BANK_CMD = 2'd1,
    CREDIT_FILL = 2'd2,
    CREDIT_MAINT = 2'd3
  } cm_credit_e;

  // mesh classes, one virtual channel each
  typedef enum logic [1:0] {
    CLASS_REQ = 2'd0,
    CLASS_SNP = 2'd1,
    CLASS_RSP = 2'd2
  } cm_class_e;

  // mesh message opcodes
  typedef enum logic [5:0] {
    // request class
    OP_REQ_NEAR = 6'd0,
    OP_REQ_FAR = 6'd1,
    OP_REQ_FWD = 6'd2,
    OP_ALLOCATE = 6'd3,
    OP_LOCK = 6'd4,
    OP_LOCK_VICTIM = 6'd5,
    OP_INSTALL = 6'd6,
    OP_RELEASE = 6'd7,
    OP_UNLOCK = 6'd8,
    OP_PARITY_EVICT = 6'd9,
    OP_MAINT_WAY = 6'd10,
    OP_MEM_READ = 6'd11,
    OP_MEM_WRITE = 6'd12,
    OP_MAINT_REQ = 6'd13,
    // snoop class
    OP_SNP_INVALIDATE = 6'd16,
    OP_SNP_DOWNGRADE = 6'd17,
    OP_FENCE = 6'd18,
    // response class
    OP_RSP_DATA = 6'd24,
    OP_RSP_ACK = 6'd25,
    OP_RSP_MISS = 6'd26,
    OP_RSP_RETRY = 6'd27,
    OP_RSP_PULL = 6'd28,
    OP_WB_DATA = 6'd29,
    OP_SNP_RSP = 6'd30,
    OP_FENCE_ACK = 6'd31,
    OP_INV_ORDERED = 6'd32,
    OP_CREDIT = 6'd33,
    OP_VICTIM = 6'd34,
    OP_VICTIM_DONE = 6'd35,
    OP_PARITY_ERR = 6'd36,
    OP_FILL = 6'd37,
    OP_WB_ACK = 6'd38,
    OP_LOCK_DATA = 6'd39,
    OP_NACK = 6'd40,
    OP_CANDIDATE = 6'd41,
    OP_CMD_DONE = 6'd42,
    OP_MAINT_DONE = 6'd43
  } cm_op_e;

  // flit header
  // Header fields beyond the obvious ones:
  // OP_ALLOCATE carries the requester (core, txn, req) and in state the granted state, E for a
  // ReadShared and M for a ReadUnique, which the fill bank gives with every forwarded fill beat.
  // OP_VICTIM carries credit = CREDIT_BANK_CMD when it returns the command credit of its Allocate
  // or LockVictim. An Allocate that parks returns its credit at once in an OP_CREDIT, and its
  // later victim report carries any other credit value. The state and dirty bit of a valid victim
  // in OP_VICTIM tell the locator whether its write-back credit can return with the report.
  typedef struct packed {
    cm_class_e cls;
    cm_router_t route;
    cm_ep_t dst;
    cm_ep_t src;
    cm_op_e op;
    cm_laddr_t addr;
    cm_req_e req;
    cm_core_t core;
    cm_txn_t txn;
    cm_mshr_t mshr;
    cm_fill_t fill;
    cm_way_t way;
    cm_bank_t bank;
    cm_mesi_e state;
    cm_sharers_t sharers;
    cm_credit_e credit;
    cm_maint_e maint;
    logic owner;
    logic keep;
    logic dirty;
    logic valid_line;
    logic miss;
    logic beat;
    logic last;
    logic poison;
  } cm_hdr_t;

  typedef struct packed {
    cm_hdr_t  hdr;
    cm_data_t data;
  } cm_flit_t;

  localparam int unsigned HDR_W = $bits(cm_hdr_t);
  localparam int unsigned FLIT_W = $bits(cm_flit_t);

  // core port channels
  typedef struct packed {
    cm_req_e   op;
    cm_laddr_t addr;
  } cm_core_req_t;

  typedef struct packed {
    cm_snp_e op;
    cm_laddr_t addr;
    logic owner;
  } cm_core_snp_t;

  typedef struct packed {
    logic dirty;
    logic keep;
  } cm_core_snp_rsp_t;

  typedef struct packed {
    cm_data_t data;
    logic poison;
    logic has_data;
    logic last;
    cm_mesi_e grant;
    cm_served_e served;
    cm_ep_t node;
  } cm_core_rsp_t;

  typedef struct packed {
    cm_wdata_e kind;
    cm_data_t data;
    logic poison;
    logic last;
  } cm_core_wdata_t;

  // sidebands
  typedef struct packed {
    logic valid;
    cm_bankset_t bankset;
    cm_mshr_t mshr;
  } cm_fill_sent_t;

  typedef struct packed {
    logic valid;
    cm_laddr_t addr;
    cm_mshr_t mshr;
    cm_fill_t fill;
    cm_bank_t bank;
  } cm_miss_read_t;

  typedef struct packed {
    logic valid;
    cm_req_e op;
    cm_served_e served;
    logic [15:0] latency;
  } cm_event_t;

  // error injection from maintenance
  typedef enum logic [1:0] {
    INJECT_DATA_SINGLE = 2'd0,
    INJECT_DATA_DOUBLE = 2'd1,
    INJECT_TAG_PARITY  = 2'd2,
    INJECT_TAG_EMPTY   = 2'd3
  } cm_inject_e;

  localparam int unsigned INJECT_BIT_W = 9;

  // one-shot flip on the next data write, tag install or line removal of the bank, bit_index over
  // both beats
  typedef struct packed {
    logic valid;
    cm_inject_e kind;
    logic [INJECT_BIT_W-1:0] bit_index;
  } cm_inject_t;

  // mesh node map, router = 4 * y + x
  localparam cm_router_t ROUTER_MEM0 = 4'd0;
  localparam cm_router_t ROUTER_MAINT = 4'd3;
  localparam cm_router_t ROUTER_SPARE = 4'd12;
  localparam cm_router_t ROUTER_MEM1 = 4'd15;

  // edge routers and their center routers by core slot
  localparam cm_router_t [7:0] SLOT_ROUTER = {4'd4, 4'd8, 4'd13, 4'd14, 4'd11, 4'd7, 4'd2, 4'd1};
  localparam cm_router_t [7:0] SLOT_CENTER = {4'd5, 4'd9, 4'd9, 4'd10, 4'd10, 4'd6, 4'd6, 4'd5};

  // hub bank and locator placement by bankset
  localparam cm_router_t [3:0] HUB_ROUTER = {4'd9, 4'd6, 4'd10, 4'd5};

  localparam cm_router_t [1:0] MEM_ROUTER = {ROUTER_MEM1, ROUTER_MEM0};
  localparam cm_router_t [1:0] MEM_CENTER = {4'd10, 4'd5};
  localparam cm_router_t MAINT_CENTER = 4'd6;

  // endpoint numbering
  localparam cm_ep_t EP_CORE_BASE = 6'd0;
  localparam cm_ep_t EP_YARD_BASE = 6'd8;
  localparam cm_ep_t EP_HUB_BASE = 6'd40;
  localparam cm_ep_t EP_LOC_BASE = 6'd44;
  localparam cm_ep_t EP_MIG_BASE = 6'd48;
  localparam cm_ep_t EP_MEM_BASE = 6'd52;
  localparam cm_ep_t EP_MAINT = 6'd54;
  localparam cm_ep_t EP_NONE = 6'd63;

  function automatic cm_ep_t ep_core(input cm_core_t core);
    return EP_CORE_BASE + cm_ep_t'(core);
  endfunction

  function automatic cm_ep_t ep_yard(input cm_core_t core, input cm_bankset_t bankset);
    return EP_YARD_BASE + cm_ep_t'({core, bankset});
  endfunction

  function automatic cm_ep_t ep_hub(input cm_bankset_t bankset);
    return EP_HUB_BASE + cm_ep_t'(bankset);
  endfunction

  function automatic cm_ep_t ep_locator(input cm_bankset_t bankset);
    return EP_LOC_BASE + cm_ep_t'(bankset);
  endfunction

  function automatic cm_ep_t ep_migration(input cm_bankset_t bankset);
    return EP_MIG_BASE + cm_ep_t'(bankset);
  endfunction

  function automatic cm_ep_t ep_mem(input logic port);
    return EP_MEM_BASE + cm_ep_t'(port);
  endfunction

  function automatic logic ep_is_core(input cm_ep_t ep);
    return ep < EP_YARD_BASE;
  endfunction

  function automatic logic ep_is_yard(input cm_ep_t ep);
    return ep >= EP_YARD_BASE && ep < EP_HUB_BASE;
  endfunction

  // hub banks, locators and migration engines sit behind the hub switch
  function automatic logic ep_in_hub(input cm_ep_t ep);
    return ep >= EP_HUB_BASE && ep < EP_MEM_BASE;
  endfunction

  function automatic logic ep_is_mem(input cm_ep_t ep);
    return ep == EP_MEM_BASE || ep == EP_MEM_BASE + 6'd1;
  endfunction

  // core of a core or yard endpoint
  function automatic cm_core_t ep_owner_core(input cm_ep_t ep);
    return ep_is_core(ep) ? CORE_W'(ep - EP_CORE_BASE) : CORE_W'((ep - EP_YARD_BASE) >> 2);
  endfunction

  // a four-core build places its cores on every other slot
  function automatic logic [2:0] core_slot(input cm_core_t core, input int unsigned num_cores);
    return (num_cores == 4) ? {core[1:0], 1'b0} : core;
  endfunction

  // router of an endpoint outside the hub region
  function automatic cm_router_t ep_router(input cm_ep_t ep, input int unsigned num_cores);
    cm_router_t router;
    router = ROUTER_SPARE;
    if (ep_is_core(ep) || ep_is_yard(ep)) begin
      router = SLOT_ROUTER[core_slot(ep_owner_core(ep), num_cores)];
    end else if (ep == EP_MEM_BASE) begin
      router = ROUTER_MEM0;
    end else if (ep == EP_MEM_BASE + 6'd1) begin
      router = ROUTER_MEM1;
    end else if (ep == EP_MAINT) begin
      router = ROUTER_MAINT;
    end
    return router;
  endfunction

  // center router through which an endpoint enters and leaves the hub region
  function automatic cm_router_t ep_center(input cm_ep_t ep, input int unsigned num_cores);
    cm_router_t router;
    router = MAINT_CENTER;
    if (ep_is_core(ep) || ep_is_yard(ep)) begin
      router = SLOT_CENTER[core_slot(ep_owner_core(ep), num_cores)];
    end else if (ep == EP_MEM_BASE) begin
      router = MEM_CENTER[0];
    end else if (ep == EP_MEM_BASE + 6'd1) begin
      router = MEM_CENTER[1];
    end
    return router;
  endfunction

  // address decode
  function automatic int unsigned bankset_field_w(input int unsigned num_banksets);
    return (num_banksets == 2) ? 1 : 2;
  endfunction

  function automatic int unsigned set_w(input int unsigned bank_kb);
    return $clog2(bank_kb);
  endfunction

  // three banksets keep the bankset field in the tag so that no two lines alias
  function automatic int unsigned tag_w(input int unsigned num_banksets,
                                        input int unsigned bank_kb);
    int unsigned width;
    width = LADDR_W - set_w(bank_kb);
    if (num_banksets != 3) begin
      width = width - bankset_field_w(num_banksets);
    end
    return width;
  endfunction

  // line address modulo 3, as a sum of base-4 digits
  function automatic logic [1:0] mod3(input cm_laddr_t laddr);
    logic [5:0] digit_sum;
    logic [3:0] fold;
    logic [2:0] fold2;
    digit_sum = '0;
    for (int unsigned digit = 0; digit < LADDR_W / 2; digit++) begin
      digit_sum = digit_sum + 6'(laddr[2*digit+:2]);
    end
    fold  = 4'(digit_sum[1:0]) + 4'(digit_sum[3:2]) + 4'(digit_sum[5:4]);
    fold2 = 3'(fold[1:0]) + 3'(fold[3:2]);
    case (fold2)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4, 3'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic cm_bankset_t addr_bankset(input cm_laddr_t laddr,
                                               input int unsigned num_banksets);
    cm_bankset_t bankset;
    case (num_banksets)
      2: bankset = {1'b0, laddr[0]};
      3: bankset = mod3(laddr);
      default: bankset = laddr[1:0];
    endcase
    return bankset;
  endfunction

  function automatic logic [MAX_SET_W-1:0] addr_set(
      input cm_laddr_t laddr, input int unsigned num_banksets, input int unsigned bank_kb);
    logic [MAX_SET_W-1:0] mask;
    mask = MAX_SET_W'((1 << set_w(bank_kb)) - 1);
    return MAX_SET_W'(laddr >> bankset_field_w(num_banksets)) & mask;
  endfunction

  function automatic logic [MAX_TAG_W-1:0] addr_tag(
      input cm_laddr_t laddr, input int unsigned num_banksets, input int unsigned bank_kb);
    cm_laddr_t   high;
    int unsigned field_w;
    field_w = bankset_field_w(num_banksets);
    high = laddr >> (field_w + set_w(bank_kb));
    if (num_banksets == 3) begin
      high = (high << 2) | cm_laddr_t'(laddr[1:0]);
    end
    return high[MAX_TAG_W-1:0];
  endfunction

  // rebuild a line address from the bank's view of it
  function automatic cm_laddr_t addr_join(
      input logic [MAX_TAG_W-1:0] tag, input logic [MAX_SET_W-1:0] set, input cm_bankset_t bankset,
      input int unsigned num_banksets, input int unsigned bank_kb);
    cm_laddr_t   laddr;
    cm_laddr_t   tag_bits;
    cm_laddr_t   set_bits;
    int unsigned field_w;
    field_w  = bankset_field_w(num_banksets);
    tag_bits = cm_laddr_t'(tag);
    set_bits = cm_laddr_t'(set);
    if (num_banksets == 3) begin
      laddr = ((tag_bits >> 2) << (field_w + set_w(bank_kb))) | (set_bits << field_w) |
          (tag_bits & cm_laddr_t'(3));
    end else begin
      laddr = (tag_bits << (field_w + set_w(bank_kb))) | (set_bits << field_w) |
          cm_laddr_t'(bankset) & cm_laddr_t'((1 << field_w) - 1);
    end
    return laddr;
  endfunction

  // static placement, bank NUM_CORES is the hub bank
  // verilog_format: off
  localparam logic [63:0][3:0] STATIC_BANK_NINE = {
    4'd0, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2,
    4'd1, 4'd0, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4, 4'd3,
    4'd2, 4'd1, 4'd0, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4,
    4'd3, 4'd2, 4'd1, 4'd0, 4'd8, 4'd7, 4'd6, 4'd5,
    4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd8, 4'd7, 4'd6,
    4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd8, 4'd7,
    4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd8,
    4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0
  };
  localparam logic [63:0][3:0] STATIC_BANK_FIVE = {
    4'd3, 4'd2, 4'd1, 4'd0, 4'd4, 4'd3, 4'd2, 4'd1,
    4'd0, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd4, 4'd3,
    4'd2, 4'd1, 4'd0, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0,
    4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd4, 4'd3, 4'd2,
    4'd1, 4'd0, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd4,
    4'd3, 4'd2, 4'd1, 4'd0, 4'd4, 4'd3, 4'd2, 4'd1,
    4'd0, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd4, 4'd3,
    4'd2, 4'd1, 4'd0, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0
  };
  // verilog_format: on

  function automatic cm_bank_t static_bank(input cm_laddr_t laddr, input int unsigned num_cores,
                                           input int unsigned num_banksets,
                                           input int unsigned bank_kb);
    logic [MAX_TAG_W-1:0] tag;
    logic [5:0] index;
    // Every six-bit group of the tag is folded in, so that streams whose regions are aligned far
    // apart still land on different banks.
    tag   = addr_tag(laddr, num_banksets, bank_kb);
    index = 6'(addr_set(laddr, num_banksets, bank_kb));
    for (int unsigned group = 0; group < MAX_TAG_W; group += 6) begin
      index = index ^ 6'(tag >> group);
    end
    return (num_cores == 4) ? STATIC_BANK_FIVE[index] : STATIC_BANK_NINE[index];
  endfunction

  function automatic logic bankset_mem_port(input cm_bankset_t bankset);
    return bankset[0];
  endfunction

  function automatic cm_subbank_t addr_subbank(
      input cm_laddr_t laddr, input int unsigned num_banksets, input int unsigned bank_kb);
    return SUBBANK_W'(addr_set(laddr, num_banksets, bank_kb));
  endfunction

  // endpoint of bank number bank in a bankset
  function automatic cm_ep_t ep_bank(input cm_bank_t bank, input cm_bankset_t bankset,
                                     input int unsigned num_cores);
    return (bank == cm_bank_t'(num_cores)) ? ep_hub(bankset) : ep_yard(cm_core_t'(bank), bankset);
  endfunction

  function automatic cm_served_e served_by(input cm_ep_t ep, input cm_core_t core,
                                           input logic miss);
    cm_served_e served;
    if (miss) begin
      served = SERVED_MEMORY;
    end else if (ep >= EP_HUB_BASE && ep < EP_LOC_BASE) begin
      served = SERVED_HUB;
    end else if (ep_is_yard(ep) && ep_owner_core(ep) == core) begin
      served = SERVED_YARD;
    end else begin
      served = SERVED_FAR;
    end
    return served;
  endfunction

  // messages that carry data travel as two flits
  function automatic logic op_has_data(input cm_op_e op, input logic dirty);
    case (op)
      OP_RSP_DATA, OP_WB_DATA, OP_FILL, OP_MEM_WRITE, OP_LOCK_DATA, OP_INSTALL: return 1'b1;
      OP_SNP_RSP: return dirty;
      default: return 1'b0;
    endcase
  endfunction

  function automatic cm_class_e op_class(input cm_op_e op);
    if (op < OP_SNP_INVALIDATE) begin
      return CLASS_REQ;
    end else if (op < OP_RSP_DATA) begin
      return CLASS_SNP;
    end
    return CLASS_RSP;
  endfunction

endpackage
