package cm_bank_pkg;

  import cm_pkg::*;

  // sub-bank resources
  localparam int unsigned ENTRIES = TXN_TABLE_DEPTH;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned CHECK_W = 32;
  localparam int unsigned CODEWORD_W = DATA_W + CHECK_W;
  localparam int unsigned BUFFER_W = DATA_W + 1;
  localparam int unsigned PLRU_W = WAYS - 1;
  localparam int unsigned CORE_QUEUE_DEPTH = 4;
  localparam int unsigned LOC_QUEUE_DEPTH = 4;
  localparam int unsigned MEM_QUEUE_DEPTH = 2;
  localparam int unsigned MIG_QUEUE_DEPTH = 4;

  typedef logic [ENTRY_W-1:0] cm_entry_t;
  typedef logic [MAX_SET_W-1:0] cm_set_t;
  typedef logic [MAX_TAG_W-1:0] cm_tag_t;
  typedef logic [WAYS-1:0] cm_ways_t;
  typedef logic [BEATS-1:0] cm_beats_t;
  typedef cm_data_t [BEATS-1:0] cm_line_t;

  // directory fields of one way
  typedef struct packed {
    cm_mesi_e state;
    cm_sharers_t sharers;
    logic dirty;
    logic sticky;
    logic [1:0] migration;
  } cm_dir_t;

  typedef cm_dir_t [WAYS-1:0] cm_dir_row_t;

  // request as held in the input queues and the transaction table
  typedef struct packed {
    cm_op_e op;
    cm_req_e req;
    cm_laddr_t addr;
    cm_core_t core;
    cm_txn_t txn;
    cm_way_t way;
    cm_mshr_t mshr;
    cm_fill_t fill;
    cm_maint_e maint;
    logic valid_line;
    cm_mesi_e grant;
  } cm_bank_req_t;

  typedef enum logic [1:0] {
    SOURCE_NEAR  = 2'd0,
    SOURCE_CMD   = 2'd1,
    SOURCE_TABLE = 2'd2
  } cm_bank_source_e;

  // pass that an entry asks for when ready
  typedef enum logic [2:0] {
    STEP_REQUEST = 3'd0,
    STEP_GRANT = 3'd1,
    STEP_PULL_WRITE = 3'd2,
    STEP_WRITEBACK = 3'd3,
    STEP_VICTIM_DONE = 3'd4,
    STEP_INSTALL = 3'd5,
    STEP_CMD_DONE = 3'd6,
    STEP_LOCK_DATA = 3'd7
  } cm_bank_step_e;

  typedef enum logic [2:0] {
    ENTRY_WAIT   = 3'd0,
    ENTRY_READY  = 3'd1,
    ENTRY_ISSUED = 3'd2,
    ENTRY_SNOOP  = 3'd3,
    ENTRY_PULL   = 3'd4,
    ENTRY_WBACK  = 3'd5,
    ENTRY_FILL   = 3'd6,
    ENTRY_PARK   = 3'd7
  } cm_entry_state_e;

  typedef struct packed {
    logic valid;
    cm_entry_state_e state;
    cm_bank_step_e step;
    cm_bank_req_t req;
    cm_entry_t wait_on;
    logic has_successor;
    logic pinned;
    cm_laddr_t victim_addr;
    logic victim_valid;
    cm_sharers_t keep;
    logic data_returned;
  } cm_bank_entry_t;

  // pass descriptor from issue to decision
  typedef struct packed {
    logic valid;
    cm_bank_source_e source;
    cm_bank_step_e step;
    cm_entry_t entry;
    cm_bank_req_t req;
  } cm_bank_pass_t;

  typedef enum logic [1:0] {
    DATA_NONE  = 2'd0,
    DATA_READ  = 2'd1,
    DATA_WRITE = 2'd2
  } cm_data_op_e;

  // where message data and written data come from
  typedef enum logic [1:0] {
    PAYLOAD_RAM = 2'd0,
    PAYLOAD_LINE = 2'd1,
    PAYLOAD_FILL = 2'd2,
    PAYLOAD_INSTALL = 2'd3
  } cm_payload_e;

  typedef struct packed {
    cm_op_e op;
    cm_req_e req;
    cm_laddr_t addr;
    cm_core_t core;
    cm_txn_t txn;
    cm_mesi_e state;
    logic miss;
    cm_sharers_t targets;
  } cm_core_hdr_t;

  typedef struct packed {
    cm_core_hdr_t hdr;
    cm_beats_t poison;
    cm_line_t data;
  } cm_core_msg_t;

  // one fill beat on its way to the requester of its Allocate
  typedef struct packed {
    cm_laddr_t addr;
    cm_req_e req;
    cm_core_t core;
    cm_txn_t txn;
    cm_mesi_e grant;
    logic beat;
    logic poison;
    cm_data_t data;
  } cm_forward_beat_t;

  typedef struct packed {
    cm_op_e op;
    cm_laddr_t addr;
    cm_way_t way;
    cm_mshr_t mshr;
    cm_fill_t fill;
    logic valid_line;
    cm_mesi_e state;
    logic dirty;
    cm_sharers_t sharers;
    cm_credit_e credit;
  } cm_loc_msg_t;

  typedef struct packed {
    cm_laddr_t addr;
    cm_beats_t poison;
    cm_line_t  data;
  } cm_mem_msg_t;

  // message to the migration engine; data only for OP_LOCK_DATA of a valid line
  typedef struct packed {
    cm_op_e op;
    cm_laddr_t addr;
    cm_way_t way;
    cm_mshr_t mshr;
    cm_bank_t bank;
    logic valid_line;
    cm_mesi_e state;
    cm_sharers_t sharers;
    logic dirty;
  } cm_mig_hdr_t;

  typedef struct packed {
    cm_mig_hdr_t hdr;
    cm_beats_t poison;
    cm_line_t data;
  } cm_mig_msg_t;

  // directory fields that travel with a line
  typedef struct packed {
    cm_mesi_e state;
    cm_sharers_t sharers;
    logic dirty;
  } cm_line_dir_t;

  // decision carried from the tag stage through the data stages
  typedef struct packed {
    logic valid;
    cm_set_t set;
    cm_way_t way;
    logic dir_write;
    cm_dir_row_t dir_row;
    logic tag_write;
    logic tag_valid;
    logic tag_repair;
    cm_tag_t tag;
    cm_data_op_e data_op;
    cm_payload_e payload;
    logic core_push;
    cm_core_hdr_t core_hdr;
    logic loc_push;
    cm_loc_msg_t loc_msg;
    logic mem_push;
    cm_laddr_t mem_addr;
    logic mig_push;
    cm_mig_hdr_t mig_hdr;
  } cm_bank_action_t;

  // the part of a decision that the last stage still needs
  typedef struct packed {
    logic valid;
    cm_data_op_e data_op;
    cm_payload_e payload;
    logic core_push;
    cm_core_hdr_t core_hdr;
    logic loc_push;
    cm_loc_msg_t loc_msg;
    logic mem_push;
    cm_laddr_t mem_addr;
    logic mig_push;
    cm_mig_hdr_t mig_hdr;
  } cm_bank_send_t;

  // coherence engine job
  typedef struct packed {
    cm_laddr_t addr;
    cm_sharers_t snoop;
    logic downgrade;
    logic owner;
    cm_sharers_t fence;
    cm_sharers_t ordered;
  } cm_job_t;

  function automatic cm_sharers_t core_bit(input cm_core_t core);
    return cm_sharers_t'(1) << core;
  endfunction

  function automatic logic mesi_owned(input cm_mesi_e state);
    return state == MESI_E || state == MESI_M;
  endfunction

endpackage
