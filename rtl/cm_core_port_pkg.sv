package cm_core_port_pkg;

  import cm_pkg::*;

  // adapter storage
  localparam int unsigned WB_BUFFERS = 4;
  localparam int unsigned WB_BUFFER_W = 2;
  localparam int unsigned SNOOP_QUEUE_DEPTH = 4;
  localparam int unsigned ORDERED_QUEUE_DEPTH = 8;
  localparam int unsigned SNOOP_CONTEXTS = 4;
  localparam int unsigned SNOOP_RSP_ENTRIES = 2;
  localparam int unsigned FENCE_ENTRIES = 4;
  localparam int unsigned RSP_FIFO_DEPTH = 3;
  localparam int unsigned STAMP_W = 16;

  typedef logic [STAMP_W-1:0] cm_stamp_t;
  typedef logic [WB_BUFFER_W-1:0] cm_wb_buffer_t;
  typedef logic [ROB_DEPTH-1:0] cm_slot_mask_t;

  // one data beat with its poison bit
  typedef struct packed {
    logic poison;
    cm_data_t data;
  } cm_beat_t;

  // the request of this core that a snoop is ordered against
  typedef struct packed {
    logic found;
    cm_req_e op;
    logic sent;
    logic answered;
    logic arriving;
    logic present;
    logic older_missing;
    cm_mesi_e grant;
    logic given;
  } cm_snoop_match_t;

  // a snoop waiting for delivery to the core
  typedef struct packed {
    cm_snp_e op;
    cm_laddr_t addr;
    logic owner;
    logic ordered;
    cm_ep_t src;
  } cm_snoop_entry_t;

  // a snoop delivered to the core and not yet answered
  typedef struct packed {
    cm_ep_t dst;
    cm_laddr_t addr;
    logic keep_override;
    logic keep;
    logic strip;
  } cm_snoop_context_t;

  // a pulled WriteBack waiting to send its data
  typedef struct packed {
    cm_wb_buffer_t buffer;
    cm_ep_t dst;
  } cm_pull_job_t;

endpackage
