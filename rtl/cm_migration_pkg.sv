package cm_migration_pkg;

  import cm_pkg::*;

  localparam int unsigned SLOT_W = $clog2(MIGRATION_SLOTS);
  localparam int unsigned CANDIDATE_DEPTH = 4;
  localparam int unsigned SWAP_LINES = 2;

  typedef logic [SLOT_W-1:0] cm_mig_slot_t;
  typedef logic [MIGRATION_SLOTS-1:0] cm_mig_mask_t;

  // the two lines of a swap
  typedef enum logic {
    LINE_MOVING = 1'b0,
    LINE_VICTIM = 1'b1
  } cm_mig_line_e;

  // start request from the engine to its locator
  typedef struct packed {
    cm_mig_slot_t slot;
    cm_laddr_t line;
    cm_bank_t source;
    cm_way_t way;
    cm_bank_t destination;
  } cm_mig_start_t;

  // directory fields of a locked line
  typedef struct packed {
    cm_laddr_t addr;
    cm_way_t way;
    logic valid_line;
    cm_mesi_e state;
    cm_sharers_t sharers;
    logic dirty;
  } cm_mig_lock_t;

  // one beat of a buffered line as the locator reads it for an Install
  typedef struct packed {
    cm_mig_lock_t lock;
    logic poison;
    cm_data_t data;
  } cm_mig_beat_t;

endpackage
