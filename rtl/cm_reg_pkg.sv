package cm_reg_pkg;

  import cm_pkg::*;

  typedef logic [APB_ADDR_W-1:0] cm_reg_addr_t;
  typedef logic [APB_DATA_W-1:0] cm_reg_data_t;

  // identification
  localparam cm_reg_addr_t REG_ID = 12'h000;
  localparam cm_reg_addr_t REG_VERSION = 12'h004;
  localparam cm_reg_addr_t REG_BUILD = 12'h008;
  localparam cm_reg_data_t ID_VALUE = 32'h434D_4C32;
  localparam cm_reg_data_t VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned BUILD_CORES_LSB = 0;
  localparam int unsigned BUILD_BANKSETS_LSB = 4;
  localparam int unsigned BUILD_MSHRS_LSB = 8;
  localparam int unsigned BUILD_BANK_KB_LSB = 16;
  localparam int unsigned BUILD_CORES_W = 4;
  localparam int unsigned BUILD_BANKSETS_W = 4;
  localparam int unsigned BUILD_MSHRS_W = 5;
  localparam int unsigned BUILD_BANK_KB_W = 16;

  // status
  localparam cm_reg_addr_t REG_STATUS = 12'h010;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_MAINT_BUSY = 1;

  // control
  localparam cm_reg_addr_t REG_MIGRATION = 12'h020;
  localparam cm_reg_addr_t REG_RATE = 12'h024;
  localparam cm_reg_addr_t REG_PLACEMENT = 12'h028;
  localparam cm_reg_addr_t REG_COUNTER_CTRL = 12'h030;
  localparam int unsigned MIGRATION_ENABLE = 0;
  localparam int unsigned MIGRATION_YARD_LSB = 4;
  localparam int unsigned MIGRATION_HUB_LSB = 8;
  localparam int unsigned THRESHOLD_W = 2;
  localparam int unsigned RATE_TOKENS_LSB = 0;
  localparam int unsigned RATE_TOKENS_W = 4;
  localparam int unsigned RATE_PERIOD_LSB = 16;
  localparam int unsigned RATE_PERIOD_W = 16;
  localparam int unsigned COUNTER_CLEAR = 0;
  localparam int unsigned PLACEMENT_STATIC = 0;
  localparam cm_reg_data_t MIGRATION_RESET = 32'h0000_0221;
  localparam cm_reg_data_t RATE_RESET = 32'h0080_0004;
  localparam cm_reg_data_t PLACEMENT_RESET = 32'h0000_0000;

  // maintenance operations
  localparam cm_reg_addr_t REG_MAINT_ADDR_LO = 12'h040;
  localparam cm_reg_addr_t REG_MAINT_ADDR_HI = 12'h044;
  localparam cm_reg_addr_t REG_MAINT_WAY = 12'h048;
  localparam cm_reg_addr_t REG_MAINT_CMD = 12'h04C;
  localparam cm_reg_addr_t REG_MAINT_STATUS = 12'h050;
  localparam int unsigned MAINT_WAY_SET_LSB = 0;
  localparam int unsigned MAINT_WAY_WAY_LSB = 16;
  localparam int unsigned MAINT_WAY_BANK_LSB = 24;
  localparam int unsigned MAINT_WAY_BANKSET_LSB = 28;
  localparam int unsigned MAINT_WAY_SET_W = MAX_SET_W;
  localparam int unsigned MAINT_WAY_WAY_W = WAY_W;
  localparam int unsigned MAINT_WAY_BANK_W = BANK_W;
  localparam int unsigned MAINT_WAY_BANKSET_W = BANKSET_W;
  localparam int unsigned MAINT_CMD_OP_LSB = 0;
  localparam int unsigned MAINT_CMD_OP_W = 2;
  localparam int unsigned MAINT_CMD_TARGET_LSB = 4;
  localparam int unsigned MAINT_CMD_TARGET_W = 2;
  localparam int unsigned MAINT_CMD_START = 31;
  localparam int unsigned MAINT_STATUS_DONE = 0;
  localparam int unsigned MAINT_STATUS_BUSY = 1;

  typedef enum logic [1:0] {
    MAINT_TARGET_ADDRESS = 2'd0,
    MAINT_TARGET_WAY = 2'd1,
    MAINT_TARGET_FLUSH = 2'd2
  } cm_maint_target_e;

  // interrupt
  localparam cm_reg_addr_t REG_IRQ_STATUS = 12'h060;
  localparam cm_reg_addr_t REG_IRQ_ENABLE = 12'h064;
  localparam int unsigned IRQ_MAINT_DONE = 8;
  localparam cm_reg_data_t IRQ_ENABLE_RESET = 32'h0000_002A;

  // error injection
  localparam cm_reg_addr_t REG_INJECT = 12'h070;
  localparam int unsigned INJECT_KIND_LSB = 0;
  localparam int unsigned INJECT_BIT_LSB = 4;
  localparam int unsigned INJECT_BANK_LSB = 16;
  localparam int unsigned INJECT_BANKSET_LSB = 20;
  localparam int unsigned INJECT_ARM = 31;
  localparam int unsigned INJECT_KIND_W = 2;
  localparam int unsigned INJECT_BANK_W = 4;
  localparam int unsigned INJECT_BANKSET_W = 2;

  // error log, one record of four registers per kind
  localparam cm_reg_addr_t REG_ERROR_BASE = 12'h100;
  localparam int unsigned ERROR_STRIDE = 16;
  localparam int unsigned ERROR_ADDR_LO = 0;
  localparam int unsigned ERROR_ADDR_HI = 4;
  localparam int unsigned ERROR_COUNT = 8;
  localparam int unsigned ERROR_STATUS = 12;
  localparam int unsigned ERROR_STATUS_VALID = 0;

  typedef enum logic [2:0] {
    ERROR_CORRECTABLE = 3'd0,
    ERROR_UNCORRECTABLE = 3'd1,
    ERROR_TAG_PARITY = 3'd2,
    ERROR_LOCATOR_FATAL = 3'd3,
    ERROR_AXI_READ = 3'd4,
    ERROR_AXI_WRITE = 3'd5
  } cm_error_e;

  localparam int unsigned ERROR_KINDS = 6;

  // per-core counters, 48 bits each as a low and a high word
  localparam cm_reg_addr_t REG_COUNTER_BASE = 12'h200;
  localparam int unsigned COUNTER_CORE_STRIDE = 64;
  localparam int unsigned COUNTER_STRIDE = 8;
  localparam int unsigned COUNTER_W = 48;

  typedef enum logic [2:0] {
    COUNTER_YARD_HITS = 3'd0,
    COUNTER_HUB_HITS = 3'd1,
    COUNTER_FAR_HITS = 3'd2,
    COUNTER_MISSES = 3'd3,
    COUNTER_REQUESTS = 3'd4,
    COUNTER_READS = 3'd5,
    COUNTER_READ_LATENCY = 3'd6
  } cm_counter_e;

  localparam int unsigned COUNTERS = 7;

  typedef logic [COUNTER_W-1:0] cm_counter_t;

  // configuration driven from the control registers
  typedef struct packed {
    logic                     migration_enable;
    logic [THRESHOLD_W-1:0]   yard_threshold;
    logic [THRESHOLD_W-1:0]   hub_threshold;
    logic [RATE_TOKENS_W-1:0] rate_tokens;
    logic [RATE_PERIOD_W-1:0] rate_period;
    logic                     placement_static;
  } cm_config_t;

endpackage
