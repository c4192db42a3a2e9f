typedef enum int {
  TB_LOAD,
  TB_STORE,
  TB_EVICT
} tb_op_kind_e;

// how a store from S or an eviction from E is sent
typedef enum int {
  TB_PREFER_ANY,
  TB_PREFER_UPGRADE,
  TB_PREFER_READ_UNIQUE,
  TB_PREFER_EVICT,
  TB_PREFER_WRITEBACK
} tb_prefer_e;

typedef class tb_request;

// one load, store or eviction of an L1 agent
class tb_op;
  tb_op_kind_e kind;
  tb_addr_t addr;
  tb_prefer_e prefer;
  bit done;
  bit aborted;
  bit hit;
  tb_line_t value;
  bit [63:0] stored;
  tb_request requests[$];

  function new(tb_op_kind_e kind, tb_addr_t addr, tb_prefer_e prefer = TB_PREFER_ANY);
    this.kind   = kind;
    this.addr   = addr;
    this.prefer = prefer;
  endfunction

  function tb_request last_request();
    if (requests.size() == 0) return null;
    return requests[$];
  endfunction
endclass

class tb_request;
  static int unsigned next_id;
  int unsigned id;
  int unsigned core;
  cm_req_e op;
  tb_addr_t addr;
  tb_op cause;
  bit retry;
  int unsigned snoops_seen;
  bit new_line;
  cm_mesi_e state_at_issue;
  int unsigned reads_at_accept;
  tb_line_t writeback_value;

  bit accepted;
  bit done;
  longint unsigned queue_cycle;
  longint unsigned present_cycle;
  longint unsigned accept_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned first_present_cycle;
  longint unsigned done_cycle;

  int unsigned beats;
  bit has_data;
  cm_mesi_e grant;
  cm_served_e served;
  bit [EP_W-1:0] node;
  tb_line_t value;

  function new(int unsigned core, cm_req_e op, tb_addr_t addr, tb_op cause);
    id = next_id++;
    this.core = core;
    this.op = op;
    this.addr = addr;
    this.cause = cause;
    queue_cycle = tb_cycle;
  endfunction

  function bit is_read();
    return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_UPGRADE;
  endfunction

  function string describe();
    return $sformatf("core %0d %s line %h (request %0d)", core, tb_req_name(op), addr, id);
  endfunction
endclass
