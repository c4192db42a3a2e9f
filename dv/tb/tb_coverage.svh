typedef enum int {
  TB_EVICT_FROM_S,
  TB_EVICT_FROM_E,
  TB_WRITEBACK_FROM_E,
  TB_WRITEBACK_SILENT_M,
  TB_WRITEBACK_GRANTED_M
} tb_eviction_e;

typedef enum int {
  TB_ERR_POISON_DELIVERED,
  TB_ERR_READ_SLVERR,
  TB_ERR_READ_DECERR,
  TB_ERR_WRITE_SLVERR,
  TB_ERR_WRITE_DECERR,
  TB_ERR_POISONED_WRITE,
  TB_ERR_POISONED_READ
} tb_error_e;

class tb_coverage;

  // legal requests by the requester's state and the strongest state held by another core
  covergroup request_cg with function sample (int legal_case);
    cp_case: coverpoint legal_case {bins legal[] = {[0 : 16]}; bins other = {17};}
  endgroup

  covergroup served_cg with function sample (int core, int served);
    cp_core: coverpoint core {bins core[] = {[0 : 7]};}
    cp_served: coverpoint served {bins served[] = {[0 : 3]};}
    core_served: cross cp_core, cp_served;
  endgroup

  // request of the snooped core in flight to the line (0 none, 1 to 5 the request type plus one)
  covergroup snoop_cg with function sample (int op, int in_flight, int state, bit after_response);
    cp_op: coverpoint op {bins op[] = {[0 : 1]};}
    cp_in_flight: coverpoint in_flight {bins in_flight[] = {[0 : 5]};}
    cp_state: coverpoint state {bins state[] = {[0 : 3]};}
    cp_after_response: coverpoint after_response;
    op_in_flight: cross cp_op, cp_in_flight;
    op_state: cross cp_op, cp_state;
  endgroup

  // grants of read and Upgrade completions, lowered ones included, and completions sent again
  covergroup grant_cg with function sample (int grant_case, bit retried);
    cp_case: coverpoint grant_case {bins grant[] = {[0 : 9]};}
    cp_retried: coverpoint retried;
  endgroup

  covergroup eviction_cg with function sample (int kind);
    cp_kind: coverpoint kind {bins kind[] = {[0 : 4]};}
  endgroup

  covergroup error_cg with function sample (int kind);
    cp_kind: coverpoint kind {bins kind[] = {[0 : 6]};}
  endgroup

  covergroup memory_cg with function sample (int port, bit write, int latency);
    cp_port: coverpoint port {bins port[] = {[0 : 1]};}
    cp_write: coverpoint write;
    cp_latency: coverpoint latency {
      bins zero = {0}; bins short_wait = {[1 : 20]}; bins long_wait = {[21 : $]};
    }
  endgroup

  // 0 to 16 for the legal combinations of request, own state and others' state, 17 otherwise
  function int request_case(cm_req_e op, cm_mesi_e own, int others);
    case (op)
      REQ_READ_SHARED: if (own == MESI_I) return others;
      REQ_READ_UNIQUE: begin
        if (own == MESI_I) return 4 + others;
        if (own == MESI_S && others <= 1) return 8 + others;
      end
      REQ_UPGRADE: if (own == MESI_S && others <= 1) return 10 + others;
      REQ_WRITEBACK: begin
        if (own == MESI_E && others == 0) return 12;
        if (own == MESI_M && others == 0) return 13;
      end
      REQ_EVICT: begin
        if (own == MESI_S && others <= 1) return 14 + others;
        if (own == MESI_E && others == 0) return 16;
      end
      default: ;
    endcase
    return 17;
  endfunction

  // ReadShared E, S, I; ReadUnique M, S, I; Upgrade M without data, M with data, S, I
  function int grant_case(cm_req_e op, cm_mesi_e grant, bit has_data);
    case (op)
      REQ_READ_SHARED: return grant == MESI_E ? 0 : grant == MESI_S ? 1 : 2;
      REQ_READ_UNIQUE: return grant == MESI_M ? 3 : grant == MESI_S ? 4 : 5;
      default: begin
        if (grant == MESI_M) return has_data ? 7 : 6;
        return grant == MESI_S ? 8 : 9;
      end
    endcase
  endfunction

  longint unsigned lowered;
  longint unsigned retried;
  longint unsigned snoops_in_flight;

  function new();
    request_cg = new;
    served_cg = new;
    snoop_cg = new;
    grant_cg = new;
    eviction_cg = new;
    error_cg = new;
    memory_cg = new;
  endfunction
endclass
