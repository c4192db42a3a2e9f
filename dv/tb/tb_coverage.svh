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

  // cover points of the verification plan that the ports show, with their hit counts
  string points[$];
  longint unsigned hits[string];
  int unsigned num_mshrs;

  // memory traffic per line, bankset and port, for the transient and full conditions
  int unsigned reads_pending[tb_addr_t];
  int unsigned reads_issued[tb_addr_t];
  bit writes_pending[tb_addr_t];
  bit waits_for_b[tb_addr_t];
  int unsigned bankset_reads[4];
  int unsigned port_writes[MEM_PORTS];
  int unsigned most_bankset_reads;
  int unsigned most_port_writes;

  function new();
    tb_active_coverage = this;
    request_cg = new;
    served_cg = new;
    snoop_cg = new;
    grant_cg = new;
    eviction_cg = new;
    error_cg = new;
    memory_cg = new;
    for (int legal_case = 0; legal_case < 17; legal_case++) declare(state_bin(legal_case));
    declare("transient.miss");
    declare("transient.victim_writeback");
    declare("transient.read_from_writeback_buffer");
    declare("transient.read_after_b");
    declare("transient.snoop_on_request");
    declare("transient.snoop_on_writeback");
    declare("transient.grant_lowered_to_s");
    declare("transient.grant_lowered_to_i");
    declare("transient.sent_again_below_m");
    declare("full.reorder_buffer");
    declare("full.writeback_line_buffers");
    declare("full.miss_registers");
    declare("full.axi_writes");
    declare("reset.traffic");
  endfunction

  local function void declare(string name);
    points.push_back(name);
    hits[name] = 0;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) tb_fail({"cover point ", name, " is not declared"});
    hits[name]++;
  endfunction

  function string state_bin(int legal_case);
    string states[4] = '{"I", "S", "E", "M"};
    if (legal_case < 4) return {"state.ReadShared.I.", states[legal_case]};
    if (legal_case < 8) return {"state.ReadUnique.I.", states[legal_case-4]};
    if (legal_case < 10) return {"state.ReadUnique.S.", states[legal_case-8]};
    if (legal_case < 12) return {"state.Upgrade.S.", states[legal_case-10]};
    if (legal_case == 12) return "state.WriteBack.E.I";
    if (legal_case == 13) return "state.WriteBack.M.I";
    if (legal_case < 16) return {"state.Evict.S.", states[legal_case-14]};
    return "state.Evict.E.I";
  endfunction

  // a request accepted by the block, with the memory traffic of its line at that moment
  function void request_accepted(tb_addr_t addr, int legal_case);
    if (legal_case < 17) hit(state_bin(legal_case));
    if (reads_pending.exists(addr) && reads_pending[addr] != 0) hit("transient.miss");
    if (writes_pending.exists(addr)) begin
      hit("transient.victim_writeback");
      waits_for_b[addr] = 1'b1;
    end
  endfunction

  function int unsigned read_count(tb_addr_t addr);
    return reads_issued.exists(addr) ? reads_issued[addr] : 0;
  endfunction

  function void axi_read_start(int unsigned port, int unsigned bankset, tb_addr_t addr);
    if (waits_for_b.exists(addr)) begin
      hit("transient.read_after_b");
      waits_for_b.delete(addr);
    end
    if (!reads_pending.exists(addr)) reads_pending[addr] = 0;
    reads_pending[addr]++;
    reads_issued[addr] = read_count(addr) + 1;
    bankset_reads[bankset]++;
    if (bankset_reads[bankset] > most_bankset_reads) most_bankset_reads = bankset_reads[bankset];
    if (bankset_reads[bankset] >= num_mshrs) hit("full.miss_registers");
  endfunction

  function void axi_read_end(int unsigned port, int unsigned bankset, tb_addr_t addr);
    reads_pending[addr]--;
    bankset_reads[bankset]--;
  endfunction

  function void axi_write_start(int unsigned port, tb_addr_t addr);
    writes_pending[addr] = 1'b1;
    port_writes[port]++;
    if (port_writes[port] > most_port_writes) most_port_writes = port_writes[port];
    if (port_writes[port] >= WB_BUFFER_DEPTH) hit("full.axi_writes");
  endfunction

  function void axi_write_end(int unsigned port, tb_addr_t addr);
    writes_pending.delete(addr);
    port_writes[port]--;
  endfunction

  // transactions outstanding at a reset are abandoned
  function void reset();
    reads_pending.delete();
    writes_pending.delete();
    waits_for_b.delete();
    foreach (bankset_reads[index]) bankset_reads[index] = 0;
    foreach (port_writes[index]) port_writes[index] = 0;
  endfunction

  // Every bin with its count. The run fails at its end when a bin whose name starts with one of
  // the comma-separated prefixes in require was not hit.
  function void report(string require);
    string prefixes[$];
    string missed[$];
    int unsigned covered;
    int first = 0;
    for (int index = 0; index <= require.len(); index++) begin
      if (index == require.len() || require[index] == ",") begin
        if (index > first) prefixes.push_back(require.substr(first, index - 1));
        first = index + 1;
      end
    end
    covered = 0;
    foreach (points[index]) begin
      tb_note($sformatf("cover %s %0d", points[index], hits[points[index]]));
      if (hits[points[index]] != 0) covered++;
      else missed.push_back(points[index]);
    end
    tb_note($sformatf("cover points hit: %0d of %0d", covered, points.size()));
    tb_note($sformatf(
            "most AXI reads outstanding for one bankset %0d of %0d, most writes waiting for B on one port %0d of %0d",
            most_bankset_reads, num_mshrs, most_port_writes, WB_BUFFER_DEPTH));
    foreach (missed[index]) begin
      foreach (prefixes[prefix]) begin
        if (missed[index].substr(0, prefixes[prefix].len() - 1) == prefixes[prefix]) begin
          tb_fail_at_end({"required cover point not hit: ", missed[index]});
        end
      end
    end
  endfunction
endclass
