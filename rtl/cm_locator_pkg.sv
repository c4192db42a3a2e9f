package cm_locator_pkg;

  import cm_pkg::*;

  // conflict queue, parity reports and parity evictions
  localparam int unsigned CONFLICT_DEPTH = 16;
  localparam int unsigned CONFLICT_W = $clog2(CONFLICT_DEPTH);
  localparam int unsigned PARITY_SLOTS = 2;
  localparam int unsigned PARITY_SLOT_W = $clog2(PARITY_SLOTS);
  localparam int unsigned PARITY_HOLDS = PARITY_SLOTS;
  localparam int unsigned MAINT_SLOTS = 8;
  localparam int unsigned MAINT_SLOT_W = $clog2(MAINT_SLOTS);

  // one pool per yard bank and hub sub-bank
  localparam int unsigned MAX_TARGETS = MAX_CORES + HUB_SUBBANKS;
  localparam int unsigned TARGET_W = $clog2(MAX_TARGETS);
  localparam int unsigned WB_RETURN_MAX = 4;
  localparam int unsigned PARITY_WB_RESERVE = 1;

  // write-back share, at most the whole buffer
  localparam int unsigned WB_SHARE_FULL = WB_BUFFER_DEPTH;
  localparam int unsigned WB_SHARE_HALF = WB_BUFFER_DEPTH / 2;
  localparam int unsigned WB_COUNT_W = $clog2(WB_SHARE_FULL + 1);

  typedef logic [CONFLICT_W-1:0] cm_loc_entry_t;
  typedef logic [PARITY_SLOT_W-1:0] cm_loc_slot_t;
  typedef logic [MAINT_SLOT_W-1:0] cm_loc_maint_slot_t;
  typedef logic [TARGET_W-1:0] cm_loc_target_t;
  typedef logic [WB_COUNT_W-1:0] cm_loc_wb_count_t;

  // operations that travel through the lookup pipeline
  typedef enum logic [1:0] {
    LOC_OP_REQUEST = 2'd0,
    LOC_OP_PARITY  = 2'd1,
    LOC_OP_MIGRATE = 2'd2,
    LOC_OP_MAINT   = 2'd3
  } cm_loc_kind_e;

  typedef struct packed {
    cm_loc_kind_e kind;
    cm_req_e req;
    cm_laddr_t addr;
    cm_core_t core;
    cm_txn_t txn;
    cm_bank_t bank;
    cm_way_t way;
    cm_maint_e maint;
    logic by_way;
    logic walk;
  } cm_loc_op_t;

  // the transient state a queued operation waits on
  typedef enum logic [2:0] {
    WAIT_MSHR_LINE = 3'd0,
    WAIT_MSHR_VICTIM = 3'd1,
    WAIT_PARITY = 3'd2,
    WAIT_MSHR_FREE = 3'd3,
    WAIT_NONE = 3'd4,
    WAIT_MIGRATION = 3'd5,
    WAIT_MAINT = 3'd6
  } cm_loc_wait_e;

  typedef struct packed {
    cm_loc_wait_e kind;
    cm_mshr_t index;
  } cm_loc_wait_t;

  // lookup result carried from compare to the action stage
  typedef enum logic [2:0] {
    RESULT_FORWARD = 3'd0,
    RESULT_MISS = 3'd1,
    RESULT_STALE = 3'd2,
    RESULT_WAIT = 3'd3,
    RESULT_EVICT = 3'd4,
    RESULT_DROP = 3'd5,
    RESULT_MIGRATE = 3'd6,
    RESULT_REFUSE = 3'd7
  } cm_loc_result_e;

  function automatic int unsigned loc_targets(input int unsigned num_cores);
    return num_cores + HUB_SUBBANKS;
  endfunction

  // command credit pool of a bank
  function automatic cm_loc_target_t loc_target(
      input cm_bank_t bank, input cm_laddr_t laddr, input int unsigned num_cores,
      input int unsigned num_banksets, input int unsigned bank_kb);
    int unsigned target;
    target = 32'(bank);
    if (target == num_cores) begin
      target = num_cores + 32'(addr_subbank(laddr, num_banksets, bank_kb));
    end
    return cm_loc_target_t'(target);
  endfunction

  // write-back buffer share of a bankset on its memory port
  function automatic cm_loc_wb_count_t loc_wb_share(input int unsigned num_banksets,
                                                    input cm_bankset_t bankset);
    case (num_banksets)
      2: return cm_loc_wb_count_t'(WB_SHARE_FULL);
      // port one serves bankset one alone
      3:
      return bankset_mem_port(
          bankset
      ) ? cm_loc_wb_count_t'(WB_SHARE_FULL) : cm_loc_wb_count_t'(WB_SHARE_HALF);
      default: return cm_loc_wb_count_t'(WB_SHARE_HALF);
    endcase
  endfunction

endpackage
