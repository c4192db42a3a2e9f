`timescale 1ns / 1ps

module tb_bank;

  import cm_pkg::*;
  import cm_bank_pkg::*;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned NUM_BANKSETS = 2;
  localparam int unsigned BANK_KB = 32;
  localparam int unsigned BANKSET = 0;
  localparam int unsigned HUB = NUM_CORES;
  localparam int unsigned EPS = 1 + HUB_SUBBANKS;
  localparam int unsigned SETS = BANK_KB;
  localparam int unsigned LOCATOR = NUM_CORES;
  localparam int unsigned MEMORY = NUM_CORES + 1;
  localparam int unsigned MIGRATION = NUM_CORES + 2;
  localparam int unsigned AGENTS = NUM_CORES + 3;
  localparam int unsigned SLOTS = MIGRATION_SLOTS;
  localparam int unsigned KEYS = AGENTS * NUM_CLASSES;
  localparam int unsigned TXNS = 32;
  localparam int unsigned MAX_OUTSTANDING = 6;
  localparam int unsigned MSHRS = 16;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned REQUEST_TIMEOUT = 5000;
  localparam int unsigned PARITY_EMPTY_SET = 30;
  localparam int unsigned REPAIR_TAG = 'h7000;
  localparam cm_ep_t YARD_EP = ep_bank(cm_bank_t'(0), cm_bankset_t'(BANKSET), NUM_CORES);
  localparam cm_ep_t HUB_EP = ep_bank(cm_bank_t'(HUB), cm_bankset_t'(BANKSET), NUM_CORES);
  localparam cm_ep_t LOCATOR_EP = ep_locator(cm_bankset_t'(BANKSET));
  localparam cm_ep_t MEMORY_EP = ep_mem(bankset_mem_port(cm_bankset_t'(BANKSET)));
  localparam cm_ep_t MIGRATION_EP = ep_migration(cm_bankset_t'(BANKSET));

  // clock, reset and the two banks

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                   [NUM_CLASSES-1:0] tx_valid         [         EPS];
  cm_flit_t                                 tx_flit          [         EPS] [NUM_CLASSES];
  logic                   [NUM_CLASSES-1:0] tx_ready         [         EPS];
  logic                                     rx_valid         [         EPS];
  cm_flit_t                                 rx_flit          [         EPS];
  logic                   [NUM_CLASSES-1:0] rx_ready         [         EPS];

  logic                   [NUM_CLASSES-1:0] yard_tx_valid    [           1];
  cm_flit_t                                 yard_tx_flit     [           1] [NUM_CLASSES];
  logic                   [NUM_CLASSES-1:0] yard_tx_ready    [           1];
  logic                                     yard_rx_valid    [           1];
  cm_flit_t                                 yard_rx_flit     [           1];
  logic                   [NUM_CLASSES-1:0] yard_rx_ready    [           1];
  logic                   [NUM_CLASSES-1:0] hub_tx_valid     [HUB_SUBBANKS];
  cm_flit_t                                 hub_tx_flit      [HUB_SUBBANKS] [NUM_CLASSES];
  logic                   [NUM_CLASSES-1:0] hub_tx_ready     [HUB_SUBBANKS];
  logic                                     hub_rx_valid     [HUB_SUBBANKS];
  cm_flit_t                                 hub_rx_flit      [HUB_SUBBANKS];
  logic                   [NUM_CLASSES-1:0] hub_rx_ready     [HUB_SUBBANKS];

  logic                                     init_done        [           2];
  logic                                     ecc_valid        [           2];
  logic                                     ecc_uncorrectable[           2];
  cm_laddr_t                                ecc_addr         [           2];
  logic                                     parity_valid     [           2];
  cm_laddr_t                                parity_addr      [           2];
  cm_inject_t                               inject           [           2];
  cm_reg_pkg::cm_config_t                   bank_config;

  cm_bank #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .HUB         (1'b0)
  ) u_yard (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .bankset_i          (cm_bankset_t'(BANKSET)),
      .bank_i             (cm_bank_t'(0)),
      .config_i           (bank_config),
      .ep_tx_valid_o      (yard_tx_valid),
      .ep_tx_flit_o       (yard_tx_flit),
      .ep_tx_ready_i      (yard_tx_ready),
      .ep_rx_valid_i      (yard_rx_valid),
      .ep_rx_flit_i       (yard_rx_flit),
      .ep_rx_ready_o      (yard_rx_ready),
      .init_done_o        (init_done[0]),
      .ecc_valid_o        (ecc_valid[0]),
      .ecc_uncorrectable_o(ecc_uncorrectable[0]),
      .ecc_addr_o         (ecc_addr[0]),
      .parity_valid_o     (parity_valid[0]),
      .parity_addr_o      (parity_addr[0]),
      .inject_i           (inject[0])
  );

  cm_bank #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .HUB         (1'b1)
  ) u_hub (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .bankset_i          (cm_bankset_t'(BANKSET)),
      .bank_i             (cm_bank_t'(HUB)),
      .config_i           (bank_config),
      .ep_tx_valid_o      (hub_tx_valid),
      .ep_tx_flit_o       (hub_tx_flit),
      .ep_tx_ready_i      (hub_tx_ready),
      .ep_rx_valid_i      (hub_rx_valid),
      .ep_rx_flit_i       (hub_rx_flit),
      .ep_rx_ready_o      (hub_rx_ready),
      .init_done_o        (init_done[1]),
      .ecc_valid_o        (ecc_valid[1]),
      .ecc_uncorrectable_o(ecc_uncorrectable[1]),
      .ecc_addr_o         (ecc_addr[1]),
      .parity_valid_o     (parity_valid[1]),
      .parity_addr_o      (parity_addr[1]),
      .inject_i           (inject[1])
  );

  // endpoint 0 is the yard bank, endpoints 1 to 4 the hub sub-banks
  always_comb begin
    tx_valid[0] = yard_tx_valid[0];
    tx_flit[0] = yard_tx_flit[0];
    rx_ready[0] = yard_rx_ready[0];
    yard_tx_ready[0] = tx_ready[0];
    yard_rx_valid[0] = rx_valid[0];
    yard_rx_flit[0] = rx_flit[0];
    for (int sub = 0; sub < HUB_SUBBANKS; sub++) begin
      tx_valid[1+sub] = hub_tx_valid[sub];
      tx_flit[1+sub] = hub_tx_flit[sub];
      rx_ready[1+sub] = hub_rx_ready[sub];
      hub_tx_ready[sub] = tx_ready[1+sub];
      hub_rx_valid[sub] = rx_valid[1+sub];
      hub_rx_flit[sub] = rx_flit[1+sub];
    end
  end

  class bank_env;

    // bank ports as seen at the last clock edge
    logic       [NUM_CLASSES-1:0] tx_valid         [EPS];
    cm_flit_t                     tx_flit          [EPS] [NUM_CLASSES];
    logic       [NUM_CLASSES-1:0] tx_ready         [EPS];
    logic       [NUM_CLASSES-1:0] rx_ready         [EPS];
    logic                         init_done        [  2];
    logic                         ecc_valid        [  2];
    logic                         ecc_uncorrectable[  2];
    cm_laddr_t                    ecc_addr         [  2];
    logic                         parity_valid     [  2];
    cm_inject_t                   inject_out       [  2];
    bit                           probe_request;
    int                           probe_ep;
    int                           probe_beat;
    int                           probe_index;
    logic       [ CODEWORD_W-1:0] probe_word;
    event                         tick;

    // test state

    typedef struct {
      cm_flit_t flit;
      int       due;
    } timed_t;

    typedef struct {
      bit        valid;
      bit        raw;
      cm_req_e   req;
      cm_laddr_t addr;
      bit        near_sent[EPS];
      bit        near_answered[EPS];
      int        near_missing;
      int        near_probes;
      int        misses;
      bit        served;
      bit        answered;
      bit        far_pending;
      bit        pulled;
      bit        allocated;
      bit        miss;
      bit        beat_open;
      int        retries;
      bit        others;
      int        issued;
      cm_op_e    final_op;
      cm_mesi_e  final_state;
      cm_line_t  data;
      cm_beats_t poison;
    } request_t;

    typedef struct {
      bit        active;
      cm_laddr_t addr;
      int        ep;
      int        fill;
      int        core;
      int        txn;
      int        way;
      cm_laddr_t victim;
      bit        victim_valid;
      bit        victim_done;
      bit        fill_sent;
      int        fill_at;
    } mshr_t;

    typedef struct {
      int        core;
      int        txn;
      cm_laddr_t addr;
    } far_t;

    typedef struct {
      cm_flit_t  flit;
      int        not_before;
      bit        has_data;
      cm_line_t  data;
      cm_beats_t poison;
    } command_t;

    // one answer to a Lock or LockVictim as the migration engine sees it
    typedef struct {
      int        ep;
      int        cycle;
      cm_flit_t  head;
      cm_line_t  data;
      cm_beats_t poison;
    } lock_answer_t;

    // a migration slot, driven by the directed tests in the roles of locator and engine
    typedef struct {
      bit           active;
      cm_laddr_t    line;
      int           source;
      int           source_way;
      int           target;
      bit           victim_in;
      int           target_way;
      bit           victim_valid;
      cm_laddr_t    victim;
      bit           source_answered;
      bit           source_locked;
      lock_answer_t source_data;
      bit           target_answered;
      bit           target_nack;
      lock_answer_t target_data;
      int           dones;
      int           dones_expected;
      bit           random;
      bit           doomed_victim;
    } migration_t;

    typedef struct {
      int        core;
      cm_req_e   req;
      cm_laddr_t addr;
      bit        raw;
      int        tag;
    } directed_t;

    typedef struct {
      int       ep;
      cm_flit_t flit;
    } snoop_t;

    typedef enum int {
      TRANSIENT_MISS = 1,
      TRANSIENT_VICTIM = 2,
      TRANSIENT_PARITY = 3,
      TRANSIENT_MAINT = 4,
      TRANSIENT_MIGRATING = 5
    } transient_e;

    int                     cycle;
    int                     seed;
    int                     stretch;
    int                     errors;

    // delivery queues, ordered per source, destination and class
    timed_t                 to_bank                  [       EPS] [        KEYS] [     $];
    int                     to_bank_last             [       EPS] [        KEYS];
    timed_t                 from_bank                [       EPS] [        KEYS] [     $];
    int                     from_bank_last           [       EPS] [        KEYS];
    timed_t                 locator_to_core          [ NUM_CORES] [           $];
    cm_flit_t               presented                [       EPS];
    bit                     presenting               [       EPS];

    // memory, golden copy and L1 caches
    cm_line_t               memory_data              [cm_laddr_t];
    cm_beats_t              memory_poison            [cm_laddr_t];
    cm_line_t               golden_data              [cm_laddr_t];
    cm_beats_t              golden_poison            [cm_laddr_t];
    cm_mesi_e               l1_state                 [ NUM_CORES] [  cm_laddr_t];
    cm_line_t               l1_data                  [ NUM_CORES] [  cm_laddr_t];
    cm_beats_t              l1_poison                [ NUM_CORES] [  cm_laddr_t];
    bit                     l1_writeback             [ NUM_CORES] [  cm_laddr_t];

    // adapters
    request_t               requests                 [ NUM_CORES] [        TXNS];
    int                     yard_credits;
    int                     hub_credits              [ NUM_CORES] [HUB_SUBBANKS];
    directed_t              directed_queue           [ NUM_CORES] [           $];
    snoop_t                 held_snoops              [ NUM_CORES] [           $];
    snoop_t                 fences                   [ NUM_CORES] [           $];
    int                     near_seen                [       EPS] [   NUM_CORES] [  TXNS];
    bit                     latency_seen             [       EPS] [   NUM_CORES] [  TXNS];

    // locator model
    int                     resident_ep              [cm_laddr_t];
    int                     resident_way             [cm_laddr_t];
    bit                     way_used                 [       EPS] [        SETS] [  WAYS];
    cm_laddr_t              way_line                 [       EPS] [        SETS] [  WAYS];
    bit                     way_reserved             [       EPS] [        SETS] [  WAYS];
    bit                     way_broken               [       EPS] [        SETS] [  WAYS];
    int                     repair_way               [cm_laddr_t];
    int                     parity_repairs;
    transient_e             transient                [cm_laddr_t];
    far_t                   conflicts                [         $];
    far_t                   far_queue                [         $];
    far_t                   miss_queue               [         $];
    command_t               commands                 [       EPS] [           $];
    int                     command_credits          [       EPS];
    bit                     fill_free                [       EPS] [FILL_BUFFERS];
    bit                     victim_pending           [       EPS] [        SETS];
    mshr_t                  mshrs                    [     MSHRS];
    snoop_t                 victim_reports           [         $];
    int                     victim_report_due        [         $];
    bit                     written_back             [cm_laddr_t];
    bit                     l2_dirty                 [cm_laddr_t];
    int                     write_count              [cm_laddr_t];
    int                     maint_kind               [cm_laddr_t];

    // last answer of each core
    cm_op_e                 last_op                  [ NUM_CORES];
    cm_mesi_e               last_state               [ NUM_CORES];
    bit                     last_pulled              [ NUM_CORES];
    int                     last_served_ep           [ NUM_CORES];

    // migration engine model and the migration policy of the specification
    cm_reg_pkg::cm_config_t config_out;
    migration_t             migrations               [     SLOTS];
    int                     lock_victim_slot         [       EPS] [        SETS];
    bit                     way_locked               [       EPS] [        SETS] [  WAYS];
    cm_flit_t               lock_flits               [       EPS] [           $];
    snoop_t                 candidates_seen          [         $];
    snoop_t                 candidates_expected      [         $];
    bit                     policy_checking;
    bit                     plru_checking;
    int                     plru_expected;
    bit                     line_sticky              [cm_laddr_t];
    int                     line_count               [cm_laddr_t];
    bit                     plru_tree                [       EPS] [        SETS] [WAYS-1];
    int                     nacks;
    int                     victim_nacks;
    int                     commits;
    int                     cancels;

    // memory write assembly and armed injections
    cm_flit_t               write_beat0              [       EPS];
    bit                     write_open               [       EPS];
    cm_inject_t             inject_pending           [         2];

    // test knobs
    int                     force_bank;
    int                     ready_percent;
    int                     max_delay;
    int                     memory_latency;
    int                     allocate_delay;
    int                     slow_core;
    int                     slow_cycles;
    int                     victim_delay;
    bit                     random_traffic;
    bit                     force_forward;
    bit                     random_migrations;
    int                     random_percent;
    bit                     hold_repairs;
    snoop_t                 held_repairs             [         $];
    int                     reports_without_credit;
    int                     early_fills;
    cm_laddr_t              pool                     [         $];

    // observations
    int                     yard_latency_min;
    int                     yard_latency_max;
    int                     hub_latency_min;
    int                     hub_latency_max;
    int                     latency_samples;
    int                     retry_count;
    int                     parity_reports;
    int                     parity_events;
    int                     ecc_events;
    int                     ecc_uncorrectable_events;
    cm_laddr_t              last_ecc_addr;
    int                     completed;
    int                     writebacks;
    int                     stale_acks;
    int                     downgrades;
    int                     fences_answered;

    cm_laddr_t              trace_addr;
    bit                     tracing;

    function void trace(input cm_laddr_t addr, input string message);
      if (tracing && addr == trace_addr) begin
        $display("[%0d] %h %s", cycle, addr, message);
      end
    endfunction

    function void fail(input string message);
      $error("[%0d] %s", cycle, message);
      errors++;
      if (errors > 10) begin
        $fatal(1, "too many errors");
      end
    endfunction

    function int pick(input int low, input int high);
      return (high <= low) ? low : low + int'($urandom_range(high - low, 0));
    endfunction

    function bit chance(input int percent);
      return int'($urandom_range(99, 0)) < percent;
    endfunction

    // address decode

    function int set_of(input cm_laddr_t addr);
      return int'(addr_set(addr, NUM_BANKSETS, BANK_KB));
    endfunction

    function int subbank_of(input cm_laddr_t addr);
      return int'(addr_subbank(addr, NUM_BANKSETS, BANK_KB));
    endfunction

    function int hub_ep(input cm_laddr_t addr);
      return 1 + subbank_of(addr);
    endfunction

    function int bank_ep(input int bank, input cm_laddr_t addr);
      return (bank == 0) ? 0 : hub_ep(addr);
    endfunction

    function cm_ep_t endpoint_id(input int ep);
      return (ep == 0) ? YARD_EP : HUB_EP;
    endfunction

    function cm_laddr_t make_addr(input int set, input int tag);
      return addr_join(MAX_TAG_W'(tag), MAX_SET_W'(set), cm_bankset_t'(BANKSET), NUM_BANKSETS,
                       BANK_KB);
    endfunction

    function cm_line_t initial_line(input cm_laddr_t addr);
      cm_line_t line;
      for (int word = 0; word < 8; word++) begin
        line[word/4][64*(word%4)+:64] = {32'(addr), 16'(word), 16'(addr >> 16)} ^ 64'h5a5a_0000_c3c3_0000;
      end
      return line;
    endfunction

    function void ensure_line(input cm_laddr_t addr);
      if (!golden_data.exists(addr)) begin
        golden_data[addr]   = initial_line(addr);
        golden_poison[addr] = '0;
        memory_data[addr]   = initial_line(addr);
        memory_poison[addr] = '0;
      end
    endfunction

    function cm_mesi_e state_of(input int core, input cm_laddr_t addr);
      return l1_state[core].exists(addr) ? l1_state[core][addr] : MESI_I;
    endfunction

    // data checks

    function void check_line(input string what, input cm_laddr_t addr, input cm_line_t data,
                             input cm_beats_t poison);
      ensure_line(addr);
      for (int beat = 0; beat < BEATS; beat++) begin
        if (golden_poison[addr][beat]) begin
          if (!poison[beat]) begin
            fail($sformatf("%s %h beat %0d returned clean, expected poison", what, addr, beat));
          end
        end else if (poison[beat]) begin
          fail($sformatf("%s %h beat %0d poisoned, expected clean", what, addr, beat));
        end else if (data[beat] != golden_data[addr][beat]) begin
          fail($sformatf("%s %h beat %0d data mismatch", what, addr, beat));
        end
      end
    endfunction

    // single writer or many readers, and every clean copy matches the golden copy
    function void check_coherence(input cm_laddr_t addr);
      int owners;
      int readers;
      trace(addr, $sformatf(
            "L1 states %0d %0d %0d %0d",
            state_of(
                0, addr
            ),
            state_of(
                1, addr
            ),
            state_of(
                2, addr
            ),
            state_of(
                3, addr
            )
            ));
      owners  = 0;
      readers = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        case (state_of(
            core, addr
        ))
          MESI_M, MESI_E: owners++;
          MESI_S: readers++;
          default: ;
        endcase
      end
      if (owners > 1 || (owners == 1 && readers > 0)) begin
        fail($sformatf("coherence broken for %h: %0d owners, %0d readers", addr, owners, readers));
      end
    endfunction

    // flit builders

    function cm_flit_t new_flit(input cm_class_e cls, input cm_ep_t src, input cm_ep_t dst,
                                input cm_op_e op, input cm_laddr_t addr);
      cm_flit_t flit;
      flit = '0;
      flit.hdr.cls = cls;
      flit.hdr.src = src;
      flit.hdr.dst = dst;
      flit.hdr.op = op;
      flit.hdr.addr = addr;
      flit.hdr.last = 1'b1;
      return flit;
    endfunction

    function void send_to_bank(input int ep, input int agent, input cm_flit_t flit,
                               input int delay);
      timed_t entry;
      int key;
      key = agent * NUM_CLASSES + int'(flit.hdr.cls);
      entry.flit = flit;
      entry.due = cycle + delay;
      if (entry.due < to_bank_last[ep][key]) begin
        entry.due = to_bank_last[ep][key];
      end
      to_bank_last[ep][key] = entry.due;
      to_bank[ep][key].push_back(entry);
    endfunction

    function void send_line(input int ep, input int agent, input cm_flit_t head,
                            input cm_line_t data, input cm_beats_t poison, input int delay);
      cm_flit_t flit;
      for (int beat = 0; beat < BEATS; beat++) begin
        flit = head;
        flit.hdr.beat = 1'(beat);
        flit.hdr.last = (beat == BEATS - 1);
        flit.hdr.poison = poison[beat];
        flit.data = data[beat];
        send_to_bank(ep, agent, flit, delay);
      end
    endfunction

    function int delay();
      return pick(0, max_delay);
    endfunction

    // adapters

    function bit line_busy(input int core, input cm_laddr_t addr);
      for (int txn = 0; txn < TXNS; txn++) begin
        if (requests[core][txn].valid && requests[core][txn].addr == addr) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function int outstanding(input int core);
      int count;
      count = 0;
      for (int txn = 0; txn < TXNS; txn++) begin
        count += int'(requests[core][txn].valid);
      end
      return count;
    endfunction

    function bit try_issue(input int core, input cm_req_e req, input cm_laddr_t addr,
                           input bit raw);
      int txn;
      int sub;
      cm_flit_t flit;
      if (line_busy(core, addr) || outstanding(core) >= MAX_OUTSTANDING) begin
        return 1'b0;
      end
      sub = subbank_of(addr);
      if (hub_credits[core][sub] == 0 || (core == 0 && yard_credits == 0)) begin
        return 1'b0;
      end
      txn = -1;
      for (int index = 0; index < TXNS; index++) begin
        if (!requests[core][index].valid && txn < 0) begin
          txn = index;
        end
      end
      if (txn < 0) begin
        return 1'b0;
      end
      ensure_line(addr);
      requests[core][txn] = '{
          default: '0,
          req: REQ_READ_SHARED,
          final_op: OP_RSP_ACK,
          final_state: MESI_I
      };
      requests[core][txn].valid = 1'b1;
      requests[core][txn].raw = raw;
      requests[core][txn].req = req;
      requests[core][txn].addr = addr;
      requests[core][txn].issued = cycle;
      requests[core][txn].others = other_holders(core, addr);

      flit = new_flit(CLASS_REQ, ep_core(cm_core_t'(core)), HUB_EP, OP_REQ_NEAR, addr);
      flit.hdr.req = req;
      flit.hdr.core = cm_core_t'(core);
      flit.hdr.txn = cm_txn_t'(txn);
      hub_credits[core][sub]--;
      requests[core][txn].near_sent[1+sub] = 1'b1;
      requests[core][txn].near_probes++;
      send_to_bank(1 + sub, core, flit, delay());
      if (core == 0) begin
        flit.hdr.dst = YARD_EP;
        yard_credits--;
        requests[core][txn].near_sent[0] = 1'b1;
        requests[core][txn].near_probes++;
        send_to_bank(0, core, flit, delay());
      end
      requests[core][txn].near_missing = requests[core][txn].near_probes;

      if (!raw) begin
        if (req == REQ_EVICT) begin
          l1_state[core][addr] = MESI_I;
        end else if (req == REQ_WRITEBACK) begin
          l1_writeback[core][addr] = 1'b1;
        end
      end
      return 1'b1;
    endfunction

    function void store(input int core, input cm_laddr_t addr);
      cm_line_t data;
      data = l1_data[core][addr];
      data[pick(0, 1)][64*pick(0, 3)+:64] = {$urandom, $urandom};
      l1_data[core][addr] = data;
      l1_state[core][addr] = MESI_M;
      golden_data[addr] = data;
    endfunction

    // a request whose answer travels to the core delays snoops that depend on it
    function bit must_hold(input int core, input cm_flit_t flit);
      for (int txn = 0; txn < TXNS; txn++) begin
        if (requests[core][txn].valid && requests[core][txn].addr == flit.hdr.addr &&
          !requests[core][txn].answered) begin
          if (requests[core][txn].req == REQ_READ_SHARED ||
            requests[core][txn].req == REQ_READ_UNIQUE ||
            (requests[core][txn].req == REQ_UPGRADE && flit.hdr.owner)) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function void answer_snoop(input int core, input int ep, input cm_flit_t flit);
      cm_laddr_t addr;
      cm_mesi_e  state;
      bit        dirty;
      bit        keep;
      int        extra;
      cm_flit_t  answer;
      addr  = flit.hdr.addr;
      state = state_of(core, addr);
      dirty = (state == MESI_M);
      keep  = 1'b0;
      if (flit.hdr.op == OP_SNP_DOWNGRADE) begin
        downgrades++;
        if (state != MESI_I && !(l1_writeback[core].exists(addr) && l1_writeback[core][addr])) begin
          keep = 1'b1;
        end
      end else if (flit.hdr.op == OP_SNP_INVALIDATE && !flit.hdr.owner && mesi_owned(state)) begin
        fail($sformatf("core %0d snooped as sharer while owning %h", core, addr));
      end
      l1_state[core][addr] = keep ? MESI_S : MESI_I;
      answer = new_flit(CLASS_RSP, ep_core(cm_core_t'(core)), flit.hdr.src, OP_SNP_RSP, addr);
      answer.hdr.core = cm_core_t'(core);
      answer.hdr.keep = keep;
      answer.hdr.dirty = dirty;
      extra = (core == slow_core) ? slow_cycles : 0;
      if (dirty) begin
        l2_dirty[addr] = 1'b1;
        send_line(ep, core, answer, l1_data[core][addr], l1_poison[core][addr], delay() + extra);
      end else begin
        send_to_bank(ep, core, answer, delay() + extra);
      end
      check_coherence(addr);
    endfunction

    function void go_far(input int core, input int txn);
      far_t far;
      far.core = core;
      far.txn = txn;
      far.addr = requests[core][txn].addr;
      requests[core][txn].far_pending = 1'b1;
      far_queue.push_back(far);
    endfunction

    function void retire_if_done(input int core, input int txn);
      if (requests[core][txn].answered && requests[core][txn].near_missing == 0) begin
        requests[core][txn].valid = 1'b0;
        completed++;
      end
    endfunction

    function void apply_answer(input int core, input int txn);
      cm_laddr_t addr;
      cm_mesi_e  previous;
      addr = requests[core][txn].addr;
      previous = state_of(core, addr);
      requests[core][txn].answered = 1'b1;
      last_op[core] = requests[core][txn].final_op;
      last_state[core] = requests[core][txn].final_state;
      last_pulled[core] = requests[core][txn].pulled;
      case (requests[core][txn].final_op)
        OP_RSP_DATA: begin
          if (requests[core][txn].req == REQ_READ_SHARED) begin
            if (requests[core][txn].final_state != MESI_E &&
              requests[core][txn].final_state != MESI_S) begin
              fail("ReadShared granted neither E nor S");
            end
          end else if (requests[core][txn].req == REQ_READ_UNIQUE ||
                     requests[core][txn].req == REQ_UPGRADE) begin
            if (requests[core][txn].final_state != MESI_M) begin
              fail("ReadUnique or Upgrade granted below M");
            end
          end else begin
            fail("data answer to a WriteBack or Evict");
          end
          if (requests[core][txn].miss != requests[core][txn].allocated) begin
            fail($sformatf(
                 "miss flag %0b for a request %0s allocated",
                 requests[core][txn].miss,
                 requests[core][txn].allocated ? "" : "not"
                 ));
          end
          check_line("data", addr, requests[core][txn].data, requests[core][txn].poison);
          l1_state[core][addr]  = requests[core][txn].final_state;
          l1_data[core][addr]   = requests[core][txn].data;
          l1_poison[core][addr] = requests[core][txn].poison;
        end
        OP_RSP_ACK: begin
          if (requests[core][txn].req == REQ_UPGRADE) begin
            if (requests[core][txn].final_state != MESI_M ||
              (previous != MESI_S && !requests[core][txn].raw)) begin
              fail($sformatf(
                   "Upgrade acknowledged with %0d while holding %0d",
                   requests[core][txn].final_state,
                   previous
                   ));
            end
            l1_state[core][addr] = MESI_M;
          end else if (requests[core][txn].req == REQ_WRITEBACK ||
                     requests[core][txn].req == REQ_EVICT) begin
            if (requests[core][txn].final_state != MESI_I) begin
              fail("WriteBack or Evict acknowledged with a state");
            end
            if (requests[core][txn].req == REQ_WRITEBACK && !requests[core][txn].raw) begin
              l1_writeback[core][addr] = 1'b0;
              l1_state[core][addr] = MESI_I;
            end
          end else begin
            fail("acknowledge for a read");
          end
        end
        default: fail("unexpected final answer");
      endcase
      check_coherence(addr);
    endfunction

    function void core_response(input int core, input int ep, input cm_flit_t flit);
      int txn;
      bit near;
      txn = int'(flit.hdr.txn);
      if (flit.hdr.op == OP_INV_ORDERED) begin
        answer_snoop(core, ep, flit);
        return;
      end
      if (!requests[core][txn].valid || requests[core][txn].addr != flit.hdr.addr) begin
        fail($sformatf("answer %0d for an idle txn %0d of core %0d", flit.hdr.op, txn, core));
        return;
      end
      near = 1'b0;
      if (ep >= 0 && requests[core][txn].near_sent[ep] && !requests[core][txn].near_answered[ep] &&
        !(flit.hdr.op == OP_RSP_DATA && flit.hdr.beat)) begin
        near = 1'b1;
        requests[core][txn].near_answered[ep] = 1'b1;
        requests[core][txn].near_missing--;
        if (ep == 0) begin
          yard_credits++;
        end else begin
          hub_credits[core][ep-1]++;
        end
      end
      case (flit.hdr.op)
        OP_RSP_MISS: begin
          if (!near) begin
            fail("Miss for a forwarded request");
          end
          requests[core][txn].misses++;
        end
        OP_RSP_RETRY: begin
          if (near) begin
            fail("Retry for a near probe");
          end
          retry_count++;
          requests[core][txn].retries++;
          go_far(core, txn);
        end
        OP_RSP_PULL: begin
          requests[core][txn].served = 1'b1;
          requests[core][txn].pulled = 1'b1;
          if (requests[core][txn].req != REQ_WRITEBACK || requests[core][txn].raw) begin
            fail("Pull for a request other than an owned WriteBack");
          end else begin
            cm_flit_t head;
            if (!l1_writeback[core][flit.hdr.addr] || state_of(core, flit.hdr.addr) != MESI_M) begin
              fail($sformatf("Pull for %h after the L1 gave the line away", flit.hdr.addr));
            end
            head = new_flit(CLASS_RSP, ep_core(cm_core_t'(core)), flit.hdr.src, OP_WB_DATA,
                            flit.hdr.addr);
            head.hdr.core = cm_core_t'(core);
            head.hdr.txn = flit.hdr.txn;
            send_line(ep, core, head, l1_data[core][flit.hdr.addr], l1_poison[core][flit.hdr.addr],
                      delay());
            l1_state[core][flit.hdr.addr] = MESI_I;
            l2_dirty[flit.hdr.addr] = 1'b1;
            writebacks++;
          end
        end
        OP_RSP_DATA: begin
          requests[core][txn].served = 1'b1;
          requests[core][txn].data[flit.hdr.beat] = flit.data;
          requests[core][txn].poison[flit.hdr.beat] = flit.hdr.poison;
          if (flit.hdr.beat != requests[core][txn].beat_open || flit.hdr.last != flit.hdr.beat) begin
            fail("data beats out of order");
          end
          requests[core][txn].beat_open = !flit.hdr.beat;
          if (flit.hdr.beat) begin
            requests[core][txn].final_op = OP_RSP_DATA;
            requests[core][txn].final_state = flit.hdr.state;
            requests[core][txn].miss = flit.hdr.miss;
            if (flit.hdr.miss) begin
              if (flit.hdr.state != ((requests[core][txn].req == REQ_READ_SHARED) ?
                                     MESI_E : MESI_M)) begin
                fail($sformatf("miss of core %0d granted %0d", core, flit.hdr.state));
              end
              if (miss_open(core, txn)) begin
                early_fills++;
              end
            end
            served(ep, core, txn);
            apply_answer(core, txn);
          end
        end
        OP_RSP_ACK: begin
          requests[core][txn].served = 1'b1;
          requests[core][txn].final_op = OP_RSP_ACK;
          requests[core][txn].final_state = flit.hdr.state;
          if (requests[core][txn].req == REQ_WRITEBACK && ep >= 0 &&
            !requests[core][txn].pulled && !requests[core][txn].raw &&
            l1_writeback[core][flit.hdr.addr] && state_of(
                  core, flit.hdr.addr
              ) == MESI_M) begin
            fail("WriteBack of an owned line acknowledged without Pull");
          end
          if (!requests[core][txn].pulled) begin
            stale_acks += int'(requests[core][txn].req == REQ_WRITEBACK);
          end
          if (ep >= 0) begin
            served(ep, core, txn);
          end
          apply_answer(core, txn);
        end
        default: fail($sformatf("unexpected response op %0d to core %0d", flit.hdr.op, core));
      endcase
      if (requests[core][txn].near_missing == 0 && !requests[core][txn].served &&
        !requests[core][txn].far_pending && requests[core][txn].misses ==
        requests[core][txn].near_probes) begin
        go_far(core, txn);
      end
      retire_if_done(core, txn);
    endfunction

    // the miss register of a request, still open while its line is not installed
    function bit miss_open(input int core, input int txn);
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (mshrs[mshr].active && mshrs[mshr].core == core && mshrs[mshr].txn == txn) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void core_snoop(input int core, input int ep, input cm_flit_t flit);
      snoop_t snoop;
      snoop.ep   = ep;
      snoop.flit = flit;
      if (flit.hdr.op == OP_FENCE) begin
        fences[core].push_back(snoop);
      end else if (held_snoops[core].size() != 0 || must_hold(core, flit)) begin
        held_snoops[core].push_back(snoop);
      end else begin
        answer_snoop(core, ep, flit);
      end
    endfunction

    function bit probe_pending(input int core, input cm_laddr_t addr);
      for (int txn = 0; txn < TXNS; txn++) begin
        if (requests[core][txn].valid && requests[core][txn].addr == addr &&
          requests[core][txn].near_missing != 0) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void adapter_step(input int core);
      snoop_t   snoop;
      cm_flit_t answer;
      while (held_snoops[core].size() != 0 && !must_hold(
          core, held_snoops[core][0].flit
      )) begin
        snoop = held_snoops[core].pop_front();
        answer_snoop(core, snoop.ep, snoop.flit);
      end
      for (int index = fences[core].size() - 1; index >= 0; index--) begin
        if (!probe_pending(core, fences[core][index].flit.hdr.addr)) begin
          snoop = fences[core][index];
          fences[core].delete(index);
          answer = new_flit(
              CLASS_RSP,
              ep_core(
                  cm_core_t'(core)
              ),
              snoop.flit.hdr.src,
              OP_FENCE_ACK,
              snoop.flit.hdr.addr
          );
          send_to_bank(snoop.ep, core, answer, delay());
          fences_answered++;
        end
      end
      while (locator_to_core[core].size() != 0 && locator_to_core[core][0].due <= cycle) begin
        core_response(core, -1, locator_to_core[core].pop_front().flit);
      end
      for (int txn = 0; txn < TXNS; txn++) begin
        if (requests[core][txn].valid && cycle - requests[core][txn].issued > REQUEST_TIMEOUT) begin
          fail($sformatf("core %0d txn %0d to %h timed out", core, txn, requests[core][txn].addr));
          requests[core][txn].issued = cycle;
        end
      end
    endfunction

    // random core behaviour from the L1 state
    function void random_core(input int core);
      cm_laddr_t addr;
      cm_mesi_e state;
      int choice;
      if (!chance(random_percent) || pool.size() == 0) begin
        return;
      end
      addr = pool[pick(0, pool.size()-1)];
      if (line_busy(core, addr)) begin
        return;
      end
      state  = state_of(core, addr);
      choice = pick(0, 99);
      case (state)
        MESI_I:
        void'(try_issue(core, (choice < 60) ? REQ_READ_SHARED : REQ_READ_UNIQUE, addr, 1'b0));
        MESI_S: begin
          if (choice < 45) begin
            void'(try_issue(core, REQ_UPGRADE, addr, 1'b0));
          end else if (choice < 75) begin
            void'(try_issue(core, REQ_EVICT, addr, 1'b0));
          end
        end
        MESI_E: begin
          if (choice < 35) begin
            store(core, addr);
          end else if (choice < 65) begin
            void'(try_issue(core, REQ_EVICT, addr, 1'b0));
          end
        end
        default: begin
          if (choice < 45) begin
            store(core, addr);
          end else if (choice < 75) begin
            void'(try_issue(core, REQ_WRITEBACK, addr, 1'b0));
          end
        end
      endcase
    endfunction

    // migration policy of the specification: where a line belongs and when it becomes a candidate

    function bit other_holders(input int core, input cm_laddr_t addr);
      for (int other = 0; other < NUM_CORES; other++) begin
        if (other != core && state_of(other, addr) != MESI_I) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void policy_reset(input cm_laddr_t addr, input bit sticky);
      line_sticky[addr] = sticky;
      line_count[addr]  = 0;
    endfunction

    function void policy_access(input int ep, input cm_laddr_t addr, input int core,
                                input bit others);
      bit shared;
      bit home;
      int threshold;
      snoop_t expected;
      if (!line_sticky.exists(addr)) begin
        policy_reset(addr, 1'b0);
      end
      shared = line_sticky[addr] || others;
      line_sticky[addr] = shared;
      home = (ep != 0) ? shared : (!shared && core == 0);
      if (home) begin
        line_count[addr] = 0;
        return;
      end
      threshold = int'((ep != 0) ? config_out.hub_threshold : config_out.yard_threshold);
      threshold = (threshold == 0) ? 1 : threshold;
      line_count[addr]++;
      if (line_count[addr] >= threshold) begin
        line_count[addr] = 0;
        if (config_out.migration_enable && policy_checking) begin
          expected.ep = ep;
          expected.flit = new_flit(CLASS_RSP, endpoint_id(ep), MIGRATION_EP, OP_CANDIDATE, addr);
          expected.flit.hdr.way = cm_way_t'(resident_way[addr]);
          expected.flit.hdr.bank = shared ? cm_bank_t'(HUB) : cm_bank_t'(core);
          candidates_expected.push_back(expected);
        end
      end
    endfunction

    // reference tree pseudo-LRU: each node points at its less recently used half
    function void plru_touch(input int ep, input int set, input int way);
      int node;
      bit upper;
      node = 0;
      for (int level = 0; level < WAY_W; level++) begin
        upper = way[WAY_W-1-level];
        plru_tree[ep][set][node] = !upper;
        node = 2 * node + (upper ? 2 : 1);
      end
    endfunction

    function int plru_victim(input int ep, input int set, input bit [WAYS-1:0] allowed);
      int node;
      int low;
      int size;
      bit upper;
      bit lower_ok;
      bit upper_ok;
      node = 0;
      low  = 0;
      size = WAYS;
      for (int level = 0; level < WAY_W; level++) begin
        size = size / 2;
        lower_ok = 1'b0;
        upper_ok = 1'b0;
        for (int way = 0; way < size; way++) begin
          lower_ok = lower_ok || allowed[low+way];
          upper_ok = upper_ok || allowed[low+size+way];
        end
        upper = plru_tree[ep][set][node];
        if (upper && !upper_ok) begin
          upper = 1'b0;
        end else if (!upper && !lower_ok) begin
          upper = 1'b1;
        end
        low  = upper ? low + size : low;
        node = 2 * node + (upper ? 2 : 1);
      end
      return low;
    endfunction

    // a served access as the bank's migration counter and replacement see it
    function void served(input int ep, input int core, input int txn);
      cm_laddr_t addr;
      addr = requests[core][txn].addr;
      last_served_ep[core] = ep;
      if (requests[core][txn].allocated || !resident_ep.exists(addr)) begin
        return;
      end
      // an Evict or WriteBack is no access for replacement or migration
      if (requests[core][txn].req inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
        plru_touch(ep, set_of(addr), resident_way[addr]);
        policy_access(ep, addr, core, requests[core][txn].others);
      end
    endfunction

    // migration engine model

    function int slot_of(input cm_flit_t flit);
      int slot;
      slot = int'(flit.hdr.mshr);
      if (slot >= SLOTS || !migrations[slot].active) begin
        fail($sformatf("answer %0d names an idle migration slot %0d", flit.hdr.op, slot));
        return -1;
      end
      return slot;
    endfunction

    function cm_bank_t bank_number(input int ep);
      return (ep == 0) ? cm_bank_t'(0) : cm_bank_t'(HUB);
    endfunction

    function void lock_answer(input lock_answer_t answer);
      int slot;
      cm_flit_t head;
      head = answer.head;
      slot = slot_of(head);
      if (slot < 0) begin
        return;
      end
      if (head.hdr.bank != bank_number(answer.ep)) begin
        fail("lock answer does not carry its bank number");
      end
      if (answer.ep == migrations[slot].source && !migrations[slot].source_answered &&
          head.hdr.addr == migrations[slot].line) begin
        migrations[slot].source_answered = 1'b1;
        migrations[slot].source_locked = (head.hdr.op == OP_LOCK_DATA);
        migrations[slot].source_data = answer;
        if (head.hdr.way != cm_way_t'(migrations[slot].source_way)) begin
          fail("lock answer names another way");
        end
        if (head.hdr.op == OP_NACK) begin
          nacks++;
        end else begin
          check_lock_data(answer, migrations[slot].line);
          way_locked[answer.ep][set_of(head.hdr.addr)][head.hdr.way] = 1'b1;
        end
      end else if (answer.ep == migrations[slot].target && !migrations[slot].target_answered) begin
        migrations[slot].target_answered = 1'b1;
        migrations[slot].target_data = answer;
        if (head.hdr.op == OP_NACK) begin
          // no way of the set could be chosen, so no victim report follows
          if (head.hdr.addr != migrations[slot].line || head.hdr.way != '0) begin
            fail("Nack of a LockVictim names another line or a way");
          end
          lock_victim_slot[answer.ep][set_of(migrations[slot].line)] = -1;
          migrations[slot].target_nack = 1'b1;
          migrations[slot].victim_in = 1'b1;
          migrations[slot].doomed_victim = 1'b1;
          victim_nacks++;
        end else if (head.hdr.op != OP_LOCK_DATA) begin
          fail("LockVictim answered without lock data");
        end else if (head.hdr.valid_line) begin
          check_lock_data(answer, head.hdr.addr);
        end else if (answer.data != '0 || answer.poison != '0 ||
                     head.hdr.addr != migrations[slot].line) begin
          fail("lock data of an empty way is not empty or names another line");
        end
      end else begin
        fail($sformatf("unexpected lock answer from endpoint %0d", answer.ep));
      end
    endfunction

    // lock data carries the one valid copy: golden data, and every L1 holder in the sharers
    function void check_lock_data(input lock_answer_t answer, input cm_laddr_t addr);
      bit owned;
      owned = 1'b0;
      if (answer.head.hdr.addr != addr) begin
        fail($sformatf("lock data for %h, expected %h", answer.head.hdr.addr, addr));
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (state_of(core, addr) != MESI_I && !answer.head.hdr.sharers[core]) begin
          fail($sformatf("lock data of %h misses the sharer bit of core %0d", addr, core));
        end
        owned = owned || mesi_owned(state_of(core, addr));
      end
      // an E or M owner may hold newer data than the L2 copy
      if (!owned) begin
        check_line("lock data", addr, answer.data, answer.poison);
      end
      if (owned && !mesi_owned(answer.head.hdr.state)) begin
        fail("lock data state below the owner's state");
      end
      if (!answer.head.hdr.dirty && answer.poison == '0 && !owned &&
          (memory_data[addr] != answer.data || memory_poison[addr] != '0)) begin
        fail("lock data clean but newer than memory");
      end
    endfunction

    function void migration_receive(input int ep, input cm_flit_t flit);
      lock_answer_t answer;
      case (flit.hdr.op)
        OP_CANDIDATE: begin
          snoop_t seen;
          seen.ep   = ep;
          seen.flit = flit;
          candidates_seen.push_back(seen);
          if (!config_out.migration_enable) begin
            fail("candidate raised while migration is disabled");
          end
        end
        OP_NACK: begin
          answer.ep = ep;
          answer.cycle = cycle;
          answer.head = flit;
          answer.data = '0;
          answer.poison = '0;
          lock_answer(answer);
        end
        OP_LOCK_DATA: begin
          lock_flits[ep].push_back(flit);
          if (!flit.hdr.last) begin
            return;
          end
          answer.ep = ep;
          answer.cycle = cycle;
          answer.head = flit;
          if (lock_flits[ep].size() != BEATS) begin
            fail($sformatf("lock data in %0d flits", lock_flits[ep].size()));
          end
          foreach (lock_flits[ep][index]) begin
            if (index < BEATS) begin
              answer.data[index]   = lock_flits[ep][index].data;
              answer.poison[index] = lock_flits[ep][index].hdr.poison;
            end
            if (lock_flits[ep][index].hdr.beat != 1'(index) ||
                lock_flits[ep][index].hdr.addr != flit.hdr.addr ||
                lock_flits[ep][index].hdr.state != flit.hdr.state ||
                lock_flits[ep][index].hdr.sharers != flit.hdr.sharers ||
                lock_flits[ep][index].hdr.valid_line != flit.hdr.valid_line) begin
              fail("lock data flits do not belong together");
            end
          end
          lock_flits[ep].delete();
          lock_answer(answer);
        end
        default: fail($sformatf("unexpected op %0d to the migration engine", flit.hdr.op));
      endcase
    endfunction

    // the victim report of a LockVictim
    function void migration_victim(input int ep, input cm_flit_t flit, input int slot);
      int set;
      int way;
      bit [WAYS-1:0] allowed;
      bit empty_way;
      set = set_of(migrations[slot].line);
      way = int'(flit.hdr.way);
      lock_victim_slot[ep][set] = -1;
      if (int'(flit.hdr.mshr) != slot || flit.hdr.bank != bank_number(ep)) begin
        fail("victim report of a LockVictim without its slot or bank");
      end
      if (flit.hdr.credit != CREDIT_BANK_CMD) begin
        fail("victim report of a LockVictim without its command credit");
      end
      if (way_locked[ep][set][way] || way_reserved[ep][set][way]) begin
        fail($sformatf("LockVictim chose the locked way %0d", way));
      end
      empty_way = 1'b0;
      for (int index = 0; index < WAYS; index++) begin
        allowed[index] = !way_locked[ep][set][index] && !way_reserved[ep][set][index];
        empty_way = empty_way || (allowed[index] && !way_used[ep][set][index] &&
                                  !way_broken[ep][set][index]);
      end
      if (empty_way != !flit.hdr.valid_line || (empty_way && way_used[ep][set][way])) begin
        fail("LockVictim did not take an empty way first");
      end
      if (!empty_way && plru_checking && way != plru_victim(ep, set, allowed)) begin
        fail($sformatf(
             "LockVictim chose way %0d, pseudo-LRU way is %0d", way, plru_victim(ep, set, allowed)
             ));
      end
      if (flit.hdr.valid_line && way_line[ep][set][way] != flit.hdr.addr) begin
        fail("LockVictim reported a line the way does not hold");
      end
      migrations[slot].victim_in = 1'b1;
      migrations[slot].target_way = way;
      migrations[slot].victim_valid = flit.hdr.valid_line;
      migrations[slot].victim = flit.hdr.addr;
      way_locked[ep][set][way] = 1'b1;
      if (flit.hdr.valid_line) begin
        if (transient.exists(flit.hdr.addr)) begin
          migrations[slot].doomed_victim = 1'b1;
        end else begin
          transient[flit.hdr.addr] = TRANSIENT_MIGRATING;
        end
      end
    endfunction

    function bit migration_done(input int ep, input cm_flit_t flit);
      int slot;
      slot = int'(flit.hdr.mshr);
      if (slot >= SLOTS || !migrations[slot].active ||
          migrations[slot].dones >= migrations[slot].dones_expected) begin
        return 1'b0;
      end
      if (flit.hdr.dirty || flit.hdr.bank != bank_number(ep)) begin
        fail("migration command done with dirty set or without its bank");
      end
      way_locked[ep][set_of(flit.hdr.addr)][flit.hdr.way] = 1'b0;
      migrations[slot].dones++;
      return 1'b1;
    endfunction

    function cm_flit_t migration_command(input int ep, input cm_op_e op, input cm_laddr_t addr,
                                         input int way, input int slot);
      cm_flit_t flit;
      flit = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), op, addr);
      flit.hdr.way = cm_way_t'(way);
      flit.hdr.mshr = cm_mshr_t'(slot);
      flit.hdr.bank = bank_number(ep);
      return flit;
    endfunction

    function void send_install(input int ep, input int slot, input cm_laddr_t addr, input int way,
                               input lock_answer_t answer);
      command_t command;
      command.flit = migration_command(ep, OP_INSTALL, addr, way, slot);
      command.flit.hdr.state = answer.head.hdr.state;
      command.flit.hdr.sharers = answer.head.hdr.sharers;
      command.flit.hdr.dirty = answer.head.hdr.dirty;
      command.not_before = cycle;
      command.has_data = 1'b1;
      command.data = answer.data;
      command.poison = answer.poison;
      commands[ep].push_back(command);
    endfunction

    // locator model

    function void send_command(input int ep, input cm_flit_t flit, input int hold);
      command_t command;
      command.flit = flit;
      command.not_before = cycle + hold;
      commands[ep].push_back(command);
    endfunction

    function void handle_far(input far_t far);
      cm_flit_t flit;
      request_t request;
      int ep;
      request = requests[far.core][far.txn];
      if (!request.valid || request.addr != far.addr) begin
        fail("far request for an idle txn");
        return;
      end
      requests[far.core][far.txn].far_pending = 1'b0;
      if (transient.exists(far.addr) && !(force_forward && resident_ep.exists(far.addr))) begin
        conflicts.push_back(far);
      end else if (resident_ep.exists(far.addr)) begin
        ep = resident_ep[far.addr];
        flit = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), OP_REQ_FWD, far.addr);
        flit.hdr.req = request.req;
        flit.hdr.core = cm_core_t'(far.core);
        flit.hdr.txn = cm_txn_t'(far.txn);
        flit.hdr.way = cm_way_t'(resident_way[far.addr]);
        flit.hdr.bank = (ep == 0) ? cm_bank_t'(0) : cm_bank_t'(HUB);
        send_command(ep, flit, 0);
      end else if (request.req == REQ_WRITEBACK || request.req == REQ_EVICT) begin
        timed_t entry;
        entry.flit =
            new_flit(CLASS_RSP, LOCATOR_EP, ep_core(cm_core_t'(far.core)), OP_RSP_ACK, far.addr);
        entry.flit.hdr.txn = cm_txn_t'(far.txn);
        entry.flit.hdr.core = cm_core_t'(far.core);
        entry.flit.hdr.state = MESI_I;
        entry.due = cycle + delay();
        locator_to_core[far.core].push_back(entry);
      end else begin
        transient[far.addr] = TRANSIENT_MISS;
        miss_queue.push_back(far);
      end
    endfunction

    function void replay(input cm_laddr_t addr);
      far_t pending[$];
      for (int index = 0; index < conflicts.size(); index++) begin
        if (conflicts[index].addr == addr) begin
          pending.push_back(conflicts[index]);
          conflicts.delete(index);
          index--;
        end
      end
      foreach (pending[index]) begin
        if (transient.exists(addr)) begin
          conflicts.push_back(pending[index]);
        end else begin
          handle_far(pending[index]);
        end
      end
    endfunction

    function bit try_allocate(input far_t far);
      int ep;
      int fill;
      int mshr;
      int set;
      cm_flit_t flit;
      ep  = (force_bank >= 0) ? bank_ep(force_bank, far.addr) : bank_ep(pick(0, 1) * HUB, far.addr);
      set = set_of(far.addr);
      if (victim_pending[ep][set] || lock_victim_slot[ep][set] >= 0) begin
        return 1'b0;
      end
      fill = -1;
      for (int index = 0; index < FILL_BUFFERS; index++) begin
        if (fill_free[ep][index] && fill < 0) begin
          fill = index;
        end
      end
      mshr = -1;
      for (int index = 0; index < MSHRS; index++) begin
        if (!mshrs[index].active && mshr < 0) begin
          mshr = index;
        end
      end
      if (fill < 0 || mshr < 0) begin
        return 1'b0;
      end
      fill_free[ep][fill] = 1'b0;
      victim_pending[ep][set] = 1'b1;
      mshrs[mshr] = '{default: '0};
      mshrs[mshr].active = 1'b1;
      mshrs[mshr].addr = far.addr;
      mshrs[mshr].ep = ep;
      mshrs[mshr].fill = fill;
      mshrs[mshr].core = far.core;
      mshrs[mshr].txn = far.txn;
      mshrs[mshr].way = -1;
      mshrs[mshr].fill_at = cycle + memory_latency + pick(0, memory_latency);
      requests[far.core][far.txn].allocated = 1'b1;
      flit = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), OP_ALLOCATE, far.addr);
      flit.hdr.req = requests[far.core][far.txn].req;
      flit.hdr.core = cm_core_t'(far.core);
      flit.hdr.txn = cm_txn_t'(far.txn);
      flit.hdr.mshr = cm_mshr_t'(mshr);
      flit.hdr.fill = cm_fill_t'(fill);
      flit.hdr.state = (flit.hdr.req == REQ_READ_SHARED) ? MESI_E : MESI_M;
      send_command(ep, flit, allocate_delay);
      return 1'b1;
    endfunction

    function void try_free(input int mshr);
      cm_laddr_t addr;
      int set;
      if (!mshrs[mshr].active || !mshrs[mshr].fill_sent || !mshrs[mshr].victim_done) begin
        return;
      end
      addr = mshrs[mshr].addr;
      set = set_of(addr);
      mshrs[mshr].active = 1'b0;
      resident_ep[addr] = mshrs[mshr].ep;
      resident_way[addr] = mshrs[mshr].way;
      way_used[mshrs[mshr].ep][set][mshrs[mshr].way] = 1'b1;
      way_reserved[mshrs[mshr].ep][set][mshrs[mshr].way] = 1'b0;
      way_line[mshrs[mshr].ep][set][mshrs[mshr].way] = addr;
      transient.delete(addr);
      replay(addr);
    endfunction

    function void victim_report(input int ep, input cm_flit_t flit);
      int mshr;
      int set;
      int way;
      bit empty_way;
      mshr = int'(flit.hdr.mshr);
      if (lock_victim_slot[ep][set_of(flit.hdr.addr)] >= 0) begin
        migration_victim(ep, flit, lock_victim_slot[ep][set_of(flit.hdr.addr)]);
        return;
      end
      if (!mshrs[mshr].active || mshrs[mshr].ep != ep || mshrs[mshr].way >= 0) begin
        fail("victim report for an unknown allocation");
        return;
      end
      set = set_of(mshrs[mshr].addr);
      way = int'(flit.hdr.way);
      victim_pending[ep][set] = 1'b0;
      mshrs[mshr].way = way;
      mshrs[mshr].victim_valid = flit.hdr.valid_line;
      if (way_reserved[ep][set][way] || way_locked[ep][set][way]) begin
        fail("victim way already being filled or locked");
      end
      plru_touch(ep, set, way);
      policy_reset(mshrs[mshr].addr, 1'b0);
      empty_way = 1'b0;
      for (int index = 0; index < WAYS; index++) begin
        if (!way_used[ep][set][index] && !way_reserved[ep][set][index] &&
            !way_locked[ep][set][index] && !way_broken[ep][set][index]) begin
          empty_way = 1'b1;
        end
      end
      if (flit.hdr.valid_line) begin
        if (!way_used[ep][set][way] || way_line[ep][set][way] != flit.hdr.addr) begin
          fail($sformatf("victim %h does not match the way held", flit.hdr.addr));
        end
        if (empty_way) begin
          fail("valid victim chosen while an invalid way was free");
        end
        // copies only shrink while the victim is locked, so every holder must be in the report
        for (int core = 0; core < NUM_CORES; core++) begin
          if (state_of(core, flit.hdr.addr) != MESI_I && !flit.hdr.sharers[core]) begin
            fail($sformatf("victim %h held by core %0d without its sharer bit", flit.hdr.addr, core
                 ));
          end
        end
        mshrs[mshr].victim = flit.hdr.addr;
        resident_ep.delete(flit.hdr.addr);
        resident_way.delete(flit.hdr.addr);
        way_used[ep][set][way]   = 1'b0;
        transient[flit.hdr.addr] = TRANSIENT_VICTIM;
      end else begin
        if (way_used[ep][set][way]) begin
          fail("invalid victim reported for a used way");
        end
        mshrs[mshr].victim_done = 1'b1;
      end
      way_reserved[ep][set][way] = 1'b1;
      try_free(mshr);
    endfunction

    function void victim_done(input cm_flit_t flit);
      int mshr;
      mshr = int'(flit.hdr.mshr);
      if (!mshrs[mshr].active || !mshrs[mshr].victim_valid || mshrs[mshr].victim_done ||
        mshrs[mshr].victim != flit.hdr.addr) begin
        fail("unexpected VictimDone");
        return;
      end
      // write-backs are consumed by the report that follows them
      if (flit.hdr.dirty != (written_back.exists(
              flit.hdr.addr
          ) && written_back[flit.hdr.addr])) begin
        fail($sformatf("VictimDone dirty %0b without a matching write-back", flit.hdr.dirty));
      end
      written_back[flit.hdr.addr] = 1'b0;
      mshrs[mshr].victim_done = 1'b1;
      transient.delete(flit.hdr.addr);
      replay(flit.hdr.addr);
      try_free(mshr);
    endfunction

    function void command_credit(input int ep, input cm_laddr_t addr);
      int target;
      target = (ep == 0) ? 0 : hub_ep(addr);
      if (target != ep) begin
        fail("command credit from the wrong sub-bank");
      end
      command_credits[target]++;
      if (command_credits[target] > BANK_CMD_CREDITS) begin
        fail("command credit overflow");
      end
    endfunction

    function void locator_receive(input int ep, input cm_flit_t flit);
      int mshr;
      cm_laddr_t line;
      case (flit.hdr.op)
        OP_VICTIM: begin
          snoop_t report;
          report.ep   = ep;
          report.flit = flit;
          victim_reports.push_back(report);
          victim_report_due.push_back(cycle + victim_delay);
          if (flit.hdr.credit == CREDIT_BANK_CMD) begin
            command_credit(ep, flit.hdr.addr);
          end else begin
            reports_without_credit++;
          end
        end
        OP_VICTIM_DONE: begin
          snoop_t report;
          report.ep   = ep;
          report.flit = flit;
          victim_reports.push_back(report);
          victim_report_due.push_back(cycle + victim_delay);
        end
        OP_CREDIT: begin
          if (flit.hdr.credit == CREDIT_FILL) begin
            if (fill_free[ep][flit.hdr.fill]) begin
              fail("fill credit returned twice");
            end
            fill_free[ep][flit.hdr.fill] = 1'b1;
          end else if (flit.hdr.credit == CREDIT_BANK_CMD) begin
            command_credit(ep, flit.hdr.addr);
          end else begin
            fail("unexpected credit kind");
          end
        end
        OP_PARITY_ERR: begin
          int set;
          parity_reports++;
          set = set_of(flit.hdr.addr);
          if (flit.hdr.bank != ((ep == 0) ? cm_bank_t'(0) : cm_bank_t'(HUB))) begin
            fail("parity report names the wrong bank");
          end
          if (way_used[ep][set][flit.hdr.way]) begin
            line = way_line[ep][set][flit.hdr.way];
            if (!transient.exists(line)) begin
              cm_flit_t command;
              transient[line] = TRANSIENT_PARITY;
              command = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), OP_PARITY_EVICT, line);
              command.hdr.way = flit.hdr.way;
              command.hdr.valid_line = 1'b1;
              send_command(ep, command, 0);
            end
          end else begin
            // an empty way is repaired under an address that names its bank and way
            line = make_addr(set, REPAIR_TAG + ep * WAYS + int'(flit.hdr.way));
            if (!repair_way.exists(line)) begin
              cm_flit_t command;
              repair_way[line] = int'(flit.hdr.way);
              command = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), OP_PARITY_EVICT, line);
              command.hdr.way = flit.hdr.way;
              if (hold_repairs) begin
                held_repairs.push_back('{ep: ep, flit: command});
              end else begin
                send_command(ep, command, 0);
              end
            end
          end
        end
        OP_CMD_DONE: begin
          int set;
          if (migration_done(ep, flit)) begin
            return;
          end
          line = flit.hdr.addr;
          set  = set_of(line);
          if (repair_way.exists(line)) begin
            if (int'(flit.hdr.way) != repair_way[line] || flit.hdr.dirty) begin
              fail("parity repair answered for another way or with a write-back");
            end
            way_broken[ep][set][repair_way[line]] = 1'b0;
            repair_way.delete(line);
            parity_repairs++;
            return;
          end
          if (!transient.exists(
                  line
              ) ||
                  (transient[line] != TRANSIENT_PARITY && transient[line] != TRANSIENT_MAINT)) begin
            fail($sformatf("command done for %h with nothing pending", line));
            return;
          end
          if (transient[line] == TRANSIENT_PARITY || maint_kind[line] != int'(MAINT_CLEAN)) begin
            if (transient[line] == TRANSIENT_PARITY) begin
              bit wrote;
              wrote = written_back.exists(line) && written_back[line];
              if (flit.hdr.dirty != wrote) begin
                fail($sformatf(
                     "parity eviction of %h done with dirty %0b, write-back %0b",
                     line,
                     flit.hdr.dirty,
                     wrote
                     ));
              end
              if (!wrote) begin
                if (l2_dirty.exists(line) && l2_dirty[line]) begin
                  fail($sformatf("parity eviction of dirty line %h wrote nothing", line));
                end
                // memory now holds the only copy, with its own poison
                golden_poison[line] = memory_poison[line];
              end
              check_line("memory after the parity eviction", line, memory_data[line],
                         memory_poison[line]);
              written_back[line] = 1'b0;
            end
            resident_ep.delete(line);
            resident_way.delete(line);
            way_used[ep][set][flit.hdr.way] = 1'b0;
          end
          transient.delete(line);
          replay(line);
        end
        default: fail($sformatf("unexpected op %0d to the locator", flit.hdr.op));
      endcase
    endfunction

    function void locator_step();
      far_t far;
      while (victim_reports.size() != 0 && victim_report_due[0] <= cycle) begin
        snoop_t report;
        report = victim_reports.pop_front();
        void'(victim_report_due.pop_front());
        if (report.flit.hdr.op == OP_VICTIM) begin
          victim_report(report.ep, report.flit);
        end else begin
          victim_done(report.flit);
        end
      end
      while (far_queue.size() != 0) begin
        handle_far(far_queue.pop_front());
      end
      for (int index = 0; index < miss_queue.size(); index++) begin
        if (try_allocate(miss_queue[index])) begin
          miss_queue.delete(index);
          index--;
        end
      end
      for (int ep = 0; ep < EPS; ep++) begin
        if (commands[ep].size() != 0 && command_credits[ep] > 0 &&
          commands[ep][0].not_before <= cycle) begin
          command_t command;
          command = commands[ep].pop_front();
          command_credits[ep]--;
          if (command.has_data) begin
            send_line(ep, LOCATOR, command.flit, command.data, command.poison, delay());
          end else begin
            send_to_bank(ep, LOCATOR, command.flit, delay());
          end
        end
      end
    endfunction

    // memory model

    function void memory_step();
      cm_flit_t head;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (mshrs[mshr].active && !mshrs[mshr].fill_sent && mshrs[mshr].fill_at <= cycle) begin
          ensure_line(mshrs[mshr].addr);
          head = new_flit(CLASS_RSP, MEMORY_EP, endpoint_id(mshrs[mshr].ep), OP_FILL,
                          mshrs[mshr].addr);
          head.hdr.mshr = cm_mshr_t'(mshr);
          head.hdr.fill = cm_fill_t'(mshrs[mshr].fill);
          send_line(mshrs[mshr].ep, MEMORY, head, memory_data[mshrs[mshr].addr],
                    memory_poison[mshrs[mshr].addr], delay());
          l2_dirty[mshrs[mshr].addr] = 1'b0;
          mshrs[mshr].fill_sent = 1'b1;
          try_free(mshr);
        end
      end
    endfunction

    function bit modified_anywhere(input cm_laddr_t addr);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (mesi_owned(state_of(core, addr))) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void memory_receive(input int ep, input cm_flit_t flit);
      cm_laddr_t addr;
      cm_line_t  data;
      cm_beats_t poison;
      cm_flit_t  ack;
      if (flit.hdr.op != OP_MEM_WRITE) begin
        fail("unexpected request to memory");
        return;
      end
      if (!flit.hdr.beat) begin
        if (write_open[ep]) begin
          fail("write-back beat 0 twice");
        end
        write_beat0[ep] = flit;
        write_open[ep]  = 1'b1;
        return;
      end
      if (!write_open[ep] || flit.hdr.last != 1'b1) begin
        fail("write-back beat 1 out of order");
      end
      write_open[ep] = 1'b0;
      addr = flit.hdr.addr;
      if (write_beat0[ep].hdr.addr != addr) begin
        fail("write-back beats of different lines");
      end
      data   = {flit.data, write_beat0[ep].data};
      poison = {flit.hdr.poison, write_beat0[ep].hdr.poison};
      ensure_line(addr);
      if (transient.exists(addr) && transient[addr] == TRANSIENT_PARITY) begin
        // a parity eviction writes the data that an L1 returned or the dirty L2 copy
        if (!(l2_dirty.exists(addr) && l2_dirty[addr])) begin
          fail($sformatf("parity eviction wrote back %h, which is clean", addr));
        end
        check_line("parity write-back", addr, data, poison);
      end else if (!modified_anywhere(addr)) begin
        check_line("write-back", addr, data, poison);
      end
      memory_data[addr] = data;
      memory_poison[addr] = poison;
      written_back[addr] = 1'b1;
      l2_dirty[addr] = 1'b0;
      write_count[addr] = write_count.exists(addr) ? write_count[addr] + 1 : 1;
      ack = new_flit(CLASS_RSP, MEMORY_EP, flit.hdr.src, OP_WB_ACK, addr);
      send_to_bank(ep, MEMORY, ack, delay() + pick(0, memory_latency));
    endfunction

    // bank outputs

    function void sample_outputs();
      timed_t entry;
      int agent;
      int key;
      cm_flit_t flit;
      for (int ep = 0; ep < EPS; ep++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (!tx_valid[ep][cls]) begin
            continue;
          end
          flit = tx_flit[ep][cls];
          if (cls == CLASS_RSP && flit.hdr.op == OP_RSP_DATA && !flit.hdr.beat &&
            near_seen[ep][flit.hdr.core][flit.hdr.txn] > 0 &&
            !latency_seen[ep][flit.hdr.core][flit.hdr.txn]) begin
            int latency;
            latency = cycle - near_seen[ep][flit.hdr.core][flit.hdr.txn];
            latency_seen[ep][flit.hdr.core][flit.hdr.txn] = 1'b1;
            latency_samples++;
            if (ep == 0) begin
              yard_latency_min = (latency < yard_latency_min) ? latency : yard_latency_min;
              yard_latency_max = (latency > yard_latency_max) ? latency : yard_latency_max;
            end else begin
              hub_latency_min = (latency < hub_latency_min) ? latency : hub_latency_min;
              hub_latency_max = (latency > hub_latency_max) ? latency : hub_latency_max;
            end
          end
          if (!tx_ready[ep][cls]) begin
            continue;
          end
          trace(flit.hdr.addr, $sformatf(
                "ep%0d tx op %0d dst %0d core %0d txn %0d state %0d beat %0d keep %0b dirty %0b owner %0b",
                ep,
                flit.hdr.op,
                flit.hdr.dst,
                flit.hdr.core,
                flit.hdr.txn,
                flit.hdr.state,
                flit.hdr.beat,
                flit.hdr.keep,
                flit.hdr.dirty,
                flit.hdr.owner
                ));
          if (flit.hdr.cls != cm_class_e'(cls) || flit.hdr.src != endpoint_id(ep)) begin
            fail("flit on the wrong class or with the wrong source");
          end
          if (op_class(flit.hdr.op) != cm_class_e'(cls)) begin
            fail($sformatf("op %0d sent on class %0d", flit.hdr.op, cls));
          end
          if (ep_is_core(flit.hdr.dst)) begin
            agent = int'(flit.hdr.dst);
            if (agent >= NUM_CORES) begin
              fail("flit to an absent core");
              continue;
            end
          end else if (flit.hdr.dst == LOCATOR_EP) begin
            agent = LOCATOR;
          end else if (flit.hdr.dst == MEMORY_EP) begin
            agent = MEMORY;
          end else if (flit.hdr.dst == MIGRATION_EP) begin
            agent = MIGRATION;
          end else begin
            fail($sformatf("flit to unknown endpoint %0d", flit.hdr.dst));
            continue;
          end
          key = agent * NUM_CLASSES + cls;
          entry.flit = flit;
          entry.due = cycle + delay();
          if (entry.due < from_bank_last[ep][key]) begin
            entry.due = from_bank_last[ep][key];
          end
          from_bank_last[ep][key] = entry.due;
          from_bank[ep][key].push_back(entry);
        end
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (ecc_valid[bank]) begin
          ecc_events++;
          ecc_uncorrectable_events += int'(ecc_uncorrectable[bank]);
          last_ecc_addr = ecc_addr[bank];
        end
        parity_events += int'(parity_valid[bank]);
      end
    endfunction

    function void deliver();
      cm_flit_t flit;
      int agent;
      for (int ep = 0; ep < EPS; ep++) begin
        for (int key = 0; key < KEYS; key++) begin
          while (from_bank[ep][key].size() != 0 && from_bank[ep][key][0].due <= cycle) begin
            flit  = from_bank[ep][key].pop_front().flit;
            agent = key / NUM_CLASSES;
            if (agent == LOCATOR) begin
              locator_receive(ep, flit);
            end else if (agent == MEMORY) begin
              memory_receive(ep, flit);
            end else if (agent == MIGRATION) begin
              migration_receive(ep, flit);
            end else if (flit.hdr.cls == CLASS_SNP) begin
              core_snoop(agent, ep, flit);
            end else begin
              core_response(agent, ep, flit);
            end
          end
        end
      end
    endfunction

    // one flit per endpoint per cycle, only in a class the bank is ready for
    function void choose_inputs();
      int candidates[$];
      int key;
      for (int ep = 0; ep < EPS; ep++) begin
        candidates.delete();
        presenting[ep] = 1'b0;
        for (key = 0; key < KEYS; key++) begin
          if (to_bank[ep][key].size() != 0 && to_bank[ep][key][0].due <= cycle &&
            rx_ready[ep][key%NUM_CLASSES]) begin
            candidates.push_back(key);
          end
        end
        if (candidates.size() != 0) begin
          key = candidates[pick(0, candidates.size()-1)];
          presented[ep] = to_bank[ep][key].pop_front().flit;
          presenting[ep] = 1'b1;
          trace(presented[ep].hdr.addr, $sformatf(
                "ep%0d rx op %0d src %0d req %0d core %0d txn %0d way %0d keep %0b dirty %0b beat %0d",
                ep,
                presented[ep].hdr.op,
                presented[ep].hdr.src,
                presented[ep].hdr.req,
                presented[ep].hdr.core,
                presented[ep].hdr.txn,
                presented[ep].hdr.way,
                presented[ep].hdr.keep,
                presented[ep].hdr.dirty,
                presented[ep].hdr.beat
                ));
          if (presented[ep].hdr.op == OP_REQ_NEAR) begin
            near_seen[ep][presented[ep].hdr.core][presented[ep].hdr.txn] = cycle + 1;
            latency_seen[ep][presented[ep].hdr.core][presented[ep].hdr.txn] = 1'b0;
          end
        end
      end
    endfunction

    bit busy_flag;

    function bit quiet();
      for (int core = 0; core < NUM_CORES; core++) begin
        if (outstanding(
                core
            ) != 0 || directed_queue[core].size() != 0 || held_snoops[core].size() != 0 ||
                fences[core].size() != 0 || locator_to_core[core].size() != 0) begin
          return 1'b0;
        end
      end
      for (int ep = 0; ep < EPS; ep++) begin
        if (commands[ep].size() != 0 || tx_valid[ep] != '0 || presenting[ep]) begin
          return 1'b0;
        end
        for (int key = 0; key < KEYS; key++) begin
          if (to_bank[ep][key].size() != 0 || from_bank[ep][key].size() != 0) begin
            return 1'b0;
          end
        end
      end
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (mshrs[mshr].active) begin
          return 1'b0;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (migrations[slot].active && migrations[slot].random) begin
          return 1'b0;
        end
      end
      // a line held by a migration stays transient until the test commits or cancels it
      foreach (transient[addr]) begin
        if (transient[addr] != TRANSIENT_MIGRATING) begin
          return 1'b0;
        end
      end
      return far_queue.size() == 0 && miss_queue.size() == 0 && conflicts.size() == 0 &&
        victim_reports.size() == 0;
    endfunction

    // directed sequences

    task wait_cycles(input int count);
      repeat (count) @(tick);
    endtask

    task wait_quiet();
      int start;
      start = cycle;
      wait_cycles(3);
      while (busy_flag) begin
        @(tick);
        if (cycle - start > 50000) begin
          $fatal(1, "traffic did not drain");
        end
      end
      wait_cycles(2);
    endtask

    task request(input int core, input cm_req_e req, input cm_laddr_t addr, input bit raw = 1'b0);
      directed_t item;
      item.core = core;
      item.req  = req;
      item.addr = addr;
      item.raw  = raw;
      directed_queue[core].push_back(item);
    endtask

    task run(input int core, input cm_req_e req, input cm_laddr_t addr, input bit raw = 1'b0);
      request(core, req, addr, raw);
      wait_quiet();
    endtask

    task expect_answer(input string what, input int core, input cm_op_e op, input cm_mesi_e state,
                       input bit pulled = 1'b0);
      if (last_op[core] != op || last_state[core] != state || last_pulled[core] != pulled) begin
        fail($sformatf(
             "%s: core %0d got op %0d state %0d pull %0b, expected op %0d state %0d pull %0b",
             what,
             core,
             last_op[core],
             last_state[core],
             last_pulled[core],
             op,
             state,
             pulled
             ));
      end
    endtask

    task expect_state(input string what, input int core, input cm_laddr_t addr,
                      input cm_mesi_e state);
      if (state_of(core, addr) != state) begin
        fail($sformatf(
             "%s: core %0d holds %0d, expected %0d", what, core, state_of(core, addr), state));
      end
    endtask

    // a line made resident in the chosen bank with no L1 copy
    task make_resident(input int bank, input cm_laddr_t addr);
      int saved;
      saved = force_bank;
      force_bank = bank;
      run(1, REQ_READ_SHARED, addr);
      force_bank = saved;
      run(1, REQ_EVICT, addr);
      if (!resident_ep.exists(addr) || (bank == 0) != (resident_ep[addr] == 0)) begin
        fail($sformatf("line %h not resident where placed", addr));
      end
    endtask

    // every request type against every directory state
    task directed_states(input int bank, input int set);
      cm_laddr_t addr;
      int tag;
      string where;
      where = (bank == 0) ? "yard" : "hub";
      tag   = 100;

      // ReadShared: no copy -> E, sharers -> S, owner -> downgrade and S
      addr  = make_addr(set, tag++);
      make_resident(bank, addr);
      run(2, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared from I"}, 2, OP_RSP_DATA, MESI_E);
      run(3, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared from E"}, 3, OP_RSP_DATA, MESI_S);
      expect_state("owner downgraded", 2, addr, MESI_S);
      run(1, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared from S"}, 1, OP_RSP_DATA, MESI_S);

      // Upgrade with the requester bit set
      run(1, REQ_UPGRADE, addr);
      expect_answer({where, " Upgrade from S"}, 1, OP_RSP_ACK, MESI_M);
      expect_state("sharer invalidated", 2, addr, MESI_I);
      expect_state("sharer invalidated", 3, addr, MESI_I);
      store(1, addr);

      // ReadShared against a modified owner
      run(2, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared from M"}, 2, OP_RSP_DATA, MESI_S);
      expect_state("modified owner downgraded", 1, addr, MESI_S);

      // ReadUnique against sharers, then against a modified owner
      run(3, REQ_READ_UNIQUE, addr);
      expect_answer({where, " ReadUnique from S"}, 3, OP_RSP_DATA, MESI_M);
      expect_state("sharer invalidated", 1, addr, MESI_I);
      expect_state("sharer invalidated", 2, addr, MESI_I);
      store(3, addr);
      run(2, REQ_READ_UNIQUE, addr);
      expect_answer({where, " ReadUnique from M"}, 2, OP_RSP_DATA, MESI_M);
      expect_state("owner invalidated", 3, addr, MESI_I);
      store(2, addr);

      // Upgrade whose requester bit is clear is served as ReadUnique
      run(1, REQ_UPGRADE, addr, 1'b1);
      expect_answer({where, " Upgrade without the bit"}, 1, OP_RSP_DATA, MESI_M);
      expect_state("previous owner invalidated", 2, addr, MESI_I);
      store(1, addr);

      // WriteBack from the owner, then stale ones
      run(1, REQ_WRITEBACK, addr);
      expect_answer({where, " WriteBack from M"}, 1, OP_RSP_ACK, MESI_I, 1'b1);
      run(3, REQ_WRITEBACK, addr, 1'b1);
      expect_answer({where, " stale WriteBack"}, 3, OP_RSP_ACK, MESI_I);
      run(3, REQ_EVICT, addr, 1'b1);
      expect_answer({where, " stale Evict"}, 3, OP_RSP_ACK, MESI_I);

      // ReadUnique from I, Evict from E and from S
      run(2, REQ_READ_UNIQUE, addr);
      expect_answer({where, " ReadUnique from I"}, 2, OP_RSP_DATA, MESI_M);
      run(2, REQ_WRITEBACK, addr);
      expect_answer({where, " WriteBack after ReadUnique"}, 2, OP_RSP_ACK, MESI_I, 1'b1);
      run(3, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared after write-back"}, 3, OP_RSP_DATA, MESI_E);
      run(3, REQ_EVICT, addr);
      expect_answer({where, " Evict from E"}, 3, OP_RSP_ACK, MESI_I);
      run(3, REQ_READ_SHARED, addr);
      run(1, REQ_READ_SHARED, addr);
      run(1, REQ_EVICT, addr);
      expect_answer({where, " Evict from S"}, 1, OP_RSP_ACK, MESI_I);
      run(2, REQ_READ_UNIQUE, addr);
      expect_answer({where, " ReadUnique after Evict"}, 2, OP_RSP_DATA, MESI_M);
      expect_state("last sharer invalidated", 3, addr, MESI_I);
      run(2, REQ_WRITEBACK, addr);

      // E silently written and then read by another core
      run(1, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared after owner Evict"}, 1, OP_RSP_DATA, MESI_E);
      store(1, addr);
      run(3, REQ_READ_SHARED, addr);
      expect_answer({where, " ReadShared from silent M"}, 3, OP_RSP_DATA, MESI_S);
      run(1, REQ_EVICT, addr);
      run(3, REQ_EVICT, addr);
    endtask

    // fills one set of a bank so that every later allocation there needs a victim
    task fill_set(input int bank, input int set, input int first_tag, input int lines,
                  input bit far_only = 1'b0);
      int saved;
      saved = force_bank;
      force_bank = bank;
      for (int index = 0; index < lines; index++) begin
        request(far_only ? 1 + index % 3 : index % NUM_CORES, REQ_READ_SHARED, make_addr(
                set, first_tag + index));
        if (index % 4 == 3) begin
          wait_quiet();
        end
      end
      wait_quiet();
      force_bank = saved;
    endtask

    task directed_victims();
      cm_laddr_t hot;
      int previous;
      int saved;

      // a victim held E and silently written by its L1
      hot = make_addr(3, 300);
      saved = force_bank;
      force_bank = 0;
      run(1, REQ_READ_SHARED, hot);
      expect_answer("victim setup", 1, OP_RSP_DATA, MESI_E);
      store(1, hot);
      force_bank = saved;
      previous   = writebacks;
      fill_set(0, 3, 301, 32);
      if (state_of(1, hot) != MESI_I) begin
        fail("silently written victim still held by its L1");
      end
      if (!write_count.exists(hot)) begin
        fail("dirty data of the silently written victim was not written back");
      end
      run(2, REQ_READ_SHARED, hot);
      expect_answer("reread of the evicted line", 2, OP_RSP_DATA, MESI_E);

      // the same in the hub, where the fence goes to every core
      hot = make_addr(6, 300);
      force_bank = HUB;
      run(3, REQ_READ_UNIQUE, hot);
      store(3, hot);
      force_bank = saved;
      fill_set(HUB, 6, 301, 32);
      if (state_of(3, hot) != MESI_I) begin
        fail("hub victim still held by its L1");
      end
      run(0, REQ_READ_SHARED, hot);
      expect_answer("reread of the hub victim", 0, OP_RSP_DATA, MESI_E);
    endtask

    task directed_fill_first();
      int saved_delay;
      saved_delay = allocate_delay;
      allocate_delay = 60;
      memory_latency = 0;
      force_bank = HUB;
      run(2, REQ_READ_SHARED, make_addr(9, 400));
      expect_answer("fill before Allocate", 2, OP_RSP_DATA, MESI_E);
      force_bank = 0;
      run(0, REQ_READ_UNIQUE, make_addr(9, 401));
      expect_answer("fill before Allocate in the yard", 0, OP_RSP_DATA, MESI_M);
      allocate_delay = saved_delay;
      memory_latency = 8;
      force_bank = -1;
    endtask

    // forwarded requests that meet the victim choice in the yard command queue
    task directed_retry();
      int previous;
      previous = retry_count;
      fill_set(0, 12, 500, 16);
      victim_delay = 80;
      force_bank   = 0;
      request(1, REQ_READ_SHARED, make_addr(12, 520));
      wait_cycles(2);
      for (int index = 0; index < 16; index++) begin
        // a core that near-probes only the hub and does not hold the line
        request((index % 4 == 0) ? 1 : ((index % 4 == 1) ? 2 : ((index % 4 == 2) ? 3 : 1)),
                REQ_READ_SHARED, make_addr(12, 500 + index));
      end
      wait_quiet();
      victim_delay = 0;
      force_bank   = -1;
      if (retry_count == previous) begin
        fail("no forwarded request met the victim choice");
      end
    endtask

    // two sharers upgrade in the same cycle
    task directed_upgrades();
      cm_laddr_t addr;
      addr = make_addr(14, 600);
      make_resident(HUB, addr);
      run(1, REQ_READ_SHARED, addr);
      run(2, REQ_READ_SHARED, addr);
      request(1, REQ_UPGRADE, addr);
      request(2, REQ_UPGRADE, addr);
      wait_quiet();
      if (!((last_op[1] == OP_RSP_ACK && last_op[2] == OP_RSP_DATA) ||
          (last_op[2] == OP_RSP_ACK && last_op[1] == OP_RSP_DATA))) begin
        fail("two Upgrades: expected one acknowledge and one data grant");
      end
      if (last_state[1] != MESI_M || last_state[2] != MESI_M) begin
        fail("two Upgrades: both must end in M");
      end
      if (!((state_of(1, addr) == MESI_M) ^ (state_of(2, addr) == MESI_M))) begin
        fail("two Upgrades: exactly one core must hold M");
      end
    endtask

    // owners that answer snoops late fill the transaction table with waiters
    task directed_table_full(input int bank, input int owner);
      cm_laddr_t lines[4];
      int previous;
      int saved;
      previous = rejects;
      saved = force_bank;
      for (int index = 0; index < 4; index++) begin
        lines[index] = make_addr(4 * index + 1 + ((bank == 0) ? 1 : 0), 1100);
        force_bank   = bank;
        run(owner, REQ_READ_UNIQUE, lines[index]);
        store(owner, lines[index]);
      end
      slow_core = owner;
      slow_cycles = 300;

      // allocations that wait for slow fills hold entries too
      memory_latency = 250;
      for (int index = 0; index < 4; index++) begin
        request(owner, REQ_READ_SHARED, make_addr(4 * index + 17 + ((bank == 0) ? 1 : 0), 1100));
      end
      wait_cycles(20);
      for (int index = 0; index < 4; index++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (core != owner) begin
            request(core, REQ_READ_SHARED, lines[index]);
          end
        end
      end
      wait_quiet();
      slow_core = -1;
      memory_latency = 8;
      force_bank = saved;
      if (rejects == previous) begin
        fail("the transaction table never filled");
      end
      for (int index = 0; index < 4; index++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (state_of(core, lines[index]) != MESI_S) begin
            fail("every core should share the line after the waiters drain");
          end
          request(core, REQ_EVICT, lines[index]);
        end
        wait_quiet();
      end
    endtask

    // the stored codeword must differ from the written data in exactly the injected bits
    task check_flip(input cm_laddr_t addr, input int bank, input int bit_index, input bit double);
      cm_data_t expected;
      int set;
      set = set_of(addr);
      probe_ep = bank_ep(bank, addr);
      probe_beat = bit_index / DATA_W;
      probe_index = ((bank == 0) ? set : set / HUB_SUBBANKS) * WAYS + resident_way[addr];
      probe_request = 1'b1;
      wait_cycles(2);
      expected = golden_data[addr][probe_beat];
      expected[bit_index%DATA_W] = !expected[bit_index%DATA_W];
      if (double) begin
        expected[(bit_index%DATA_W)^1] = !expected[(bit_index%DATA_W)^1];
      end
      if (probe_request) begin
        fail("stored line not read");
      end
      if (probe_word[DATA_W-1:0] !== expected) begin
        fail($sformatf("injected flip of bit %0d not found in the stored line", bit_index));
      end
    endtask

    // a line of bank 0 stored with a single-bit flip
    task make_flipped(input cm_laddr_t addr, input int bit_index);
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_DATA_SINGLE, bit_index: 9'(bit_index)};
      wait_cycles(2);
      make_resident(0, addr);
      check_flip(addr, 0, bit_index, 1'b0);
    endtask

    // a correctable and an uncorrectable data error
    task directed_ecc();
      cm_laddr_t addr;
      int previous;
      int previous_bad;

      addr = make_addr(17, 700);
      previous = ecc_events;
      inject_pending[1] = '{valid: 1'b1, kind: INJECT_DATA_SINGLE, bit_index: 9'd165};
      wait_cycles(2);
      make_resident(HUB, addr);
      check_flip(addr, HUB, 165, 1'b0);
      run(2, REQ_READ_SHARED, addr);
      expect_answer("read after a single-bit error", 2, OP_RSP_DATA, MESI_E);
      if (ecc_events == previous || last_ecc_addr != addr) begin
        fail("correctable error not reported");
      end
      run(2, REQ_EVICT, addr);

      addr = make_addr(18, 700);
      previous = ecc_events;
      previous_bad = ecc_uncorrectable_events;
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_DATA_DOUBLE, bit_index: 9'd428};
      wait_cycles(2);
      make_resident(0, addr);
      check_flip(addr, 0, 428, 1'b1);
      golden_poison[addr][1] = 1'b1;
      run(3, REQ_READ_SHARED, addr);
      expect_answer("read after a double-bit error", 3, OP_RSP_DATA, MESI_E);
      if (ecc_uncorrectable_events == previous_bad || last_ecc_addr != addr) begin
        fail("uncorrectable error not reported");
      end
      store(3, addr);
      run(3, REQ_WRITEBACK, addr);
      run(1, REQ_READ_SHARED, addr);
      expect_answer("poison kept through a write-back", 1, OP_RSP_DATA, MESI_E);
      run(1, REQ_EVICT, addr);

      // a WriteBack from the L1 replaces the flipped line
      addr = make_addr(20, 700);
      make_flipped(addr, 77);
      previous = ecc_events;
      run(3, REQ_READ_SHARED, addr);
      if (ecc_events - previous != 1 || last_ecc_addr != addr) begin
        fail($sformatf("read of a flipped line logged %0d errors", ecc_events - previous));
      end
      store(3, addr);
      run(3, REQ_WRITEBACK, addr);
      previous = ecc_events;
      run(1, REQ_READ_SHARED, addr);
      expect_answer("read after a write-back of the corrected line", 1, OP_RSP_DATA, MESI_E);
      if (ecc_events != previous) begin
        fail("write-back of the corrected line left the error in the bank");
      end
      run(1, REQ_EVICT, addr);
    endtask

    // a tag parity error on a forwarded hit and on a victim, and what its eviction writes
    task directed_parity();
      cm_laddr_t addr;
      int previous;
      int saved;
      int writes;

      // forwarded hit: the line lives in the yard, core 1 reaches it through the locator
      addr = make_addr(20, 800);
      previous = parity_reports;
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_PARITY, bit_index: 9'd0};
      wait_cycles(2);
      saved = force_bank;
      force_bank = 0;
      run(2, REQ_READ_SHARED, addr);
      force_bank = saved;
      store(2, addr);
      writes = write_count.exists(addr) ? write_count[addr] : 0;
      run(1, REQ_READ_SHARED, addr);
      if (parity_reports == previous) begin
        fail("parity error on a forwarded hit not reported");
      end
      if (!write_count.exists(addr) || write_count[addr] != writes + 1) begin
        fail("parity eviction did not write back the data that the L1 returned");
      end
      expect_answer("read after the parity eviction", 1, OP_RSP_DATA, MESI_E);
      expect_state("parity eviction invalidated the writer", 2, addr, MESI_I);

      // same, with a clean L1 copy: memory already holds the line, so nothing is written
      addr = make_addr(21, 800);
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_PARITY, bit_index: 9'd0};
      wait_cycles(2);
      force_bank = 0;
      run(2, REQ_READ_SHARED, addr);
      force_bank = saved;
      previous   = parity_reports;
      run(3, REQ_READ_SHARED, addr);
      if (parity_reports == previous) begin
        fail("parity error of a clean line not reported");
      end
      if (write_count.exists(addr)) begin
        fail("parity eviction of a clean line wrote it back");
      end
      expect_answer("clean read after the parity eviction", 3, OP_RSP_DATA, MESI_E);
      expect_state("parity eviction invalidated the reader", 2, addr, MESI_I);

      // dirty in the hub with no L1 copy, then moved into the yard by an Install that takes the
      // flip: the eviction writes the stored data
      addr = make_addr(31, 800);
      force_bank = HUB;
      run(2, REQ_READ_UNIQUE, addr);
      force_bank = saved;
      store(2, addr);
      run(2, REQ_WRITEBACK, addr);
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_PARITY, bit_index: 9'd0};
      wait_cycles(2);
      migrate_start(0, addr, 0);
      migration_commit(0);
      writes   = write_count.exists(addr) ? write_count[addr] : 0;
      previous = parity_reports;
      run(0, REQ_READ_SHARED, addr);
      if (parity_reports == previous) begin
        fail("parity error of a moved dirty line not reported");
      end
      if (!write_count.exists(addr) || write_count[addr] != writes + 1) begin
        fail("parity eviction did not write back the dirty L2 copy");
      end
      expect_answer("read after the dirty parity eviction", 0, OP_RSP_DATA, MESI_E);
      run(0, REQ_EVICT, addr);

      // victim choice: only cores without a near probe to the yard fill the set, so the
      // allocation is the first access that sees the error
      addr = make_addr(22, 800);
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_PARITY, bit_index: 9'd0};
      wait_cycles(2);
      force_bank = 0;
      run(1, REQ_READ_SHARED, addr);
      force_bank = saved;
      previous   = parity_reports;
      fill_set(0, 22, 801, 18, 1'b1);
      if (parity_reports == previous) begin
        fail("parity error on a victim candidate not reported");
      end
      expect_state("parity eviction invalidated the holder", 1, addr, MESI_I);
    endtask

    // an empty way in tag parity error is repaired, logged once and used again by fills
    task directed_parity_empty();
      cm_laddr_t addr;
      int reports;
      int events;
      int repairs;
      int way;
      int saved;
      addr = make_addr(PARITY_EMPTY_SET, 810);
      saved = force_bank;
      force_bank = 0;
      run(1, REQ_READ_SHARED, addr);
      force_bank = saved;
      way = resident_way[addr];
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_EMPTY, bit_index: 9'd0};
      wait_cycles(2);
      maintain(addr, MAINT_INVALIDATE);
      way_broken[0][PARITY_EMPTY_SET][way] = 1'b1;
      reports = parity_reports;
      events = parity_events;
      repairs = parity_repairs;
      fill_set(0, PARITY_EMPTY_SET, 811, WAYS, 1'b1);
      wait_quiet();
      if (parity_reports != reports + 1 || parity_events != events + 1) begin
        fail($sformatf(
             "empty way in error reported %0d and logged %0d times",
             parity_reports - reports,
             parity_events - events
             ));
      end
      if (parity_repairs != repairs + 1) begin
        fail("empty way in error not repaired");
      end
      for (int index = 0; index < WAYS; index++) begin
        if (!way_used[0][PARITY_EMPTY_SET][index]) begin
          fail($sformatf("way %0d unused after the set was filled", index));
        end
      end
      for (int index = 0; index < WAYS; index++) begin
        if (resident_ep.exists(make_addr(PARITY_EMPTY_SET, 811 + index)) == 0) begin
          fail($sformatf("line %0d of the refilled set not resident", index));
        end
      end
    endtask

    // Allocates that park hold no command credit. Four sets of the yard bank are left with one
    // usable way each, the other fifteen failing tag parity and their repair held, and a migration
    // locks that way. An Allocate to each set then parks, and the Release of a migration's commit
    // needs a command credit of the yard to free the way.
    localparam int unsigned PARKED_SETS = BANK_CMD_CREDITS;

    task directed_parked_credits();
      int sets[PARKED_SETS];
      cm_laddr_t lines[PARKED_SETS];
      cm_laddr_t misses[PARKED_SETS];
      int saved;
      int previous;
      int early;
      int start;
      sets = '{1, 4, 13, 27};
      saved = force_bank;
      hold_repairs = 1'b1;
      for (int index = 0; index < PARKED_SETS; index++) begin
        for (int way = 0; way < WAYS - 1; way++) begin
          cm_laddr_t spoiled;
          spoiled = make_addr(sets[index], 4000 + way);
          force_bank = 0;
          run(1, REQ_READ_SHARED, spoiled);
          run(1, REQ_EVICT, spoiled);
          inject_pending[0] = '{valid: 1'b1, kind: INJECT_TAG_EMPTY, bit_index: 9'(way)};
          wait_cycles(2);
          way_broken[0][sets[index]][resident_way[spoiled]] = 1'b1;
          maintain(spoiled, MAINT_INVALIDATE);
        end
        lines[index] = make_addr(sets[index], 4100);
        make_resident(0, lines[index]);
        misses[index] = make_addr(sets[index], 4200);
      end
      force_bank = saved;

      // every usable way locked by a migration toward the hub
      for (int slot = 0; slot < PARKED_SETS; slot++) begin
        migrate_start(slot, lines[slot], HUB);
        migration_wait_locked(slot);
      end
      if (command_credits[0] != BANK_CMD_CREDITS) begin
        fail("command credits of the yard not home after the locks");
      end

      // one miss per set, each Allocate with nothing to choose
      previous = reports_without_credit;
      early = early_fills;
      force_bank = 0;
      for (int index = 0; index < PARKED_SETS; index++) begin
        request(index, REQ_READ_SHARED, misses[index]);
      end
      start = cycle;
      wait_cycles(2);
      while (!answered_all() || command_credits[0] != BANK_CMD_CREDITS) begin
        @(tick);
        if (cycle - start > REQUEST_TIMEOUT) begin
          fail("parked Allocates kept their command credits or their data");
          break;
        end
      end
      force_bank = saved;
      if (early_fills - early != PARKED_SETS) begin
        fail($sformatf(
             "%0d of %0d fills reached the core before a way was chosen",
             early_fills - early,
             PARKED_SETS
             ));
      end
      for (int index = 0; index < PARKED_SETS; index++) begin
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (mshrs[mshr].active && mshrs[mshr].addr == misses[index] && mshrs[mshr].way >= 0) begin
            fail($sformatf("Allocate to set %0d chose a way while every way was taken", sets[index]
                 ));
          end
        end
      end

      // each commit releases the locked way through the yard's command queue
      for (int slot = 0; slot < PARKED_SETS; slot++) begin
        migration_commit(slot);
      end
      wait_quiet();
      if (reports_without_credit - previous != PARKED_SETS) begin
        fail($sformatf(
             "%0d victim reports of parked Allocates came without the credit, expected %0d",
             reports_without_credit - previous,
             PARKED_SETS
             ));
      end
      for (int index = 0; index < PARKED_SETS; index++) begin
        if (!resident_ep.exists(misses[index]) || resident_ep[misses[index]] != 0) begin
          fail($sformatf("parked miss %h not installed in the yard", misses[index]));
        end
      end

      // the install left the requester as the one owner
      for (int index = 0; index < PARKED_SETS; index++) begin
        run((index + 1) % NUM_CORES, REQ_READ_SHARED, misses[index]);
        expect_answer("read after a parked miss", (index + 1) % NUM_CORES, OP_RSP_DATA, MESI_S);
        expect_state("parked miss requester downgraded", index, misses[index], MESI_S);
        run(index, REQ_EVICT, misses[index]);
        run((index + 1) % NUM_CORES, REQ_EVICT, misses[index]);
      end
      hold_repairs = 1'b0;
      foreach (held_repairs[index]) begin
        send_command(held_repairs[index].ep, held_repairs[index].flit, 0);
      end
      held_repairs.delete();
      wait_quiet();

      // a bank reports one failing way at a time, found by any pass through its set
      for (int index = 0; index < PARKED_SETS; index++) begin
        for (int round = 0; round < WAYS + 2 && broken_ways(0, sets[index]) != 0; round++) begin
          run(0, REQ_READ_SHARED, make_addr(sets[index], 4300 + round));
          run(0, REQ_EVICT, make_addr(sets[index], 4300 + round));
        end
        if (broken_ways(0, sets[index]) != 0) begin
          fail($sformatf(
               "%0d failing ways of set %0d not repaired", broken_ways(0, sets[index]), sets[index]
               ));
        end
      end
    endtask

    function int broken_ways(input int ep, input int set);
      int count;
      count = 0;
      for (int way = 0; way < WAYS; way++) begin
        count += int'(way_broken[ep][set][way]);
      end
      return count;
    endfunction

    function bit answered_all();
      for (int core = 0; core < NUM_CORES; core++) begin
        if (outstanding(core) != 0 || directed_queue[core].size() != 0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // maintenance on a way
    task maintain(input cm_laddr_t addr, input cm_maint_e kind);
      cm_flit_t command;
      int ep;
      ep = resident_ep[addr];
      transient[addr] = TRANSIENT_MAINT;
      maint_kind[addr] = int'(kind);
      written_back[addr] = 1'b0;
      command = new_flit(CLASS_REQ, LOCATOR_EP, endpoint_id(ep), OP_MAINT_WAY, addr);
      command.hdr.way = cm_way_t'(resident_way[addr]);
      command.hdr.maint = kind;
      send_command(ep, command, 0);
      wait_quiet();
    endtask

    task directed_maintenance();
      cm_laddr_t addr;
      addr = make_addr(25, 900);
      make_resident(HUB, addr);
      run(1, REQ_READ_UNIQUE, addr);
      store(1, addr);
      run(1, REQ_WRITEBACK, addr);
      maintain(addr, MAINT_CLEAN);
      if (!written_back[addr]) begin
        fail("clean did not write the dirty line back");
      end
      maintain(addr, MAINT_CLEAN);
      if (written_back[addr]) begin
        fail("clean wrote back a line that is no longer dirty");
      end
      run(2, REQ_READ_SHARED, addr);
      run(3, REQ_READ_SHARED, addr);
      maintain(addr, MAINT_INVALIDATE);
      expect_state("invalidate reached the L1", 2, addr, MESI_I);
      expect_state("invalidate reached the L1", 3, addr, MESI_I);
      if (resident_ep.exists(addr)) begin
        fail("invalidated line still resident");
      end
      addr = make_addr(26, 900);
      make_resident(0, addr);
      run(2, REQ_READ_UNIQUE, addr);
      store(2, addr);
      maintain(addr, MAINT_CLEAN_INVALIDATE);
      if (!written_back[addr] || state_of(2, addr) != MESI_I) begin
        fail("clean and invalidate lost the L1 data");
      end
      run(3, REQ_READ_SHARED, addr);
    endtask

    // migration: the test plays the locator and the migration engine

    function void migration_start(input int slot, input cm_laddr_t line, input int source,
                                  input int way, input int target);
      migrations[slot] = '{default: '0};
      migrations[slot].active = 1'b1;
      migrations[slot].line = line;
      migrations[slot].source = source;
      migrations[slot].source_way = way;
      migrations[slot].target = target;
      transient[line] = TRANSIENT_MIGRATING;
      send_command(source, migration_command(source, OP_LOCK, line, way, slot), 0);
      if (target >= 0) begin
        lock_victim_slot[target][set_of(line)] = slot;
        send_command(target, migration_command(target, OP_LOCK_VICTIM, line, 0, slot), 0);
      end
    endfunction

    function void migrate_start(input int slot, input cm_laddr_t line, input int target_bank);
      migration_start(slot, line, resident_ep[line], resident_way[line], bank_ep(target_bank, line
                      ));
    endfunction

    task migration_wait_locked(input int slot);
      int start;
      start = cycle;
      while (!migrations[slot].source_answered || (migrations[slot].target >= 0 &&
             (!migrations[slot].target_answered || !migrations[slot].victim_in))) begin
        @(tick);
        if (cycle - start > REQUEST_TIMEOUT) begin
          fail($sformatf("migration slot %0d never locked", slot));
          return;
        end
      end
    endtask

    task migration_wait_done(input int slot);
      int start;
      start = cycle;
      while (migrations[slot].dones < migrations[slot].dones_expected) begin
        @(tick);
        if (cycle - start > REQUEST_TIMEOUT) begin
          fail($sformatf("migration slot %0d commands never done", slot));
          break;
        end
      end
      migrations[slot].active = 1'b0;
    endtask

    function void place(input int ep, input int way, input cm_laddr_t line, input bit valid);
      way_used[ep][set_of(line)][way] = valid;
      way_line[ep][set_of(line)][way] = line;
      if (valid) begin
        resident_ep[line]  = ep;
        resident_way[line] = way;
        policy_reset(line, ep != 0);
        plru_touch(ep, set_of(line), way);
      end
    endfunction

    // Install both lines, or the moving line and a Release when the victim way was empty
    function void commit_now(input int slot);
      migration_t m;
      m = migrations[slot];
      if (!m.source_locked || !m.target_answered || m.target_nack) begin
        fail("commit without both lock answers");
        return;
      end
      send_install(m.target, slot, m.line, m.target_way, m.source_data);
      if (m.victim_valid) begin
        send_install(m.source, slot, m.victim, m.source_way, m.target_data);
      end else begin
        send_command(m.source, migration_command(m.source, OP_RELEASE, m.line, m.source_way, slot),
                     0);
      end
      migrations[slot].dones_expected = 2;
      commits++;
      resident_ep.delete(m.line);
      way_used[m.source][set_of(m.line)][m.source_way] = 1'b0;
      place(m.target, m.target_way, m.line, 1'b1);
      transient.delete(m.line);
      if (m.victim_valid) begin
        place(m.source, m.source_way, m.victim, 1'b1);
        transient.delete(m.victim);
        replay(m.victim);
      end
      replay(m.line);
    endfunction

    // Unlock every way that answered with lock data
    function void cancel_now(input int slot);
      migration_t m;
      m = migrations[slot];
      if (m.target >= 0 && !m.target_nack) begin
        send_command(m.target, migration_command(
                     m.target, OP_UNLOCK, m.target_data.head.hdr.addr, m.target_way, slot), 0);
        migrations[slot].dones_expected++;
      end
      if (m.source_locked) begin
        send_command(m.source, migration_command(m.source, OP_UNLOCK, m.line, m.source_way, slot),
                     0);
        migrations[slot].dones_expected++;
      end
      if (!m.doomed_victim) begin
        transient.delete(m.victim);
        replay(m.victim);
      end
      transient.delete(m.line);
      replay(m.line);
      cancels++;
    endfunction

    task migration_commit(input int slot);
      migration_wait_locked(slot);
      commit_now(slot);
      migration_wait_done(slot);
    endtask

    task migration_cancel(input int slot);
      migration_wait_locked(slot);
      cancel_now(slot);
      migration_wait_done(slot);
    endtask

    function bit queued_for(input cm_laddr_t addr);
      foreach (conflicts[index]) begin
        if (conflicts[index].addr == addr) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // random migrations beside random traffic, committed or cancelled as a locator would
    function void migration_step();
      for (int slot = 0; slot < SLOTS; slot++) begin
        migration_t m;
        m = migrations[slot];
        if (!m.active || !m.random) begin
          continue;
        end
        if (m.dones_expected != 0) begin
          if (m.dones == m.dones_expected) begin
            migrations[slot].active = 1'b0;
          end
        end else if (m.source_answered && m.target_answered && m.victim_in) begin
          if (!m.source_locked || m.doomed_victim || queued_for(
                  m.line
              ) || (m.victim_valid && queued_for(
                  m.victim
              )) || chance(
                  30
              )) begin
            cancel_now(slot);
          end else begin
            commit_now(slot);
          end
        end
      end
      if (random_migrations && chance(3) && pool.size() != 0) begin
        cm_laddr_t line;
        int slot;
        int source;
        int target;
        int set;
        line = pool[pick(0, pool.size()-1)];
        slot = -1;
        for (int index = 0; index < SLOTS; index++) begin
          if (!migrations[index].active && slot < 0) begin
            slot = index;
          end
        end
        if (slot < 0 || !resident_ep.exists(
                line
            ) || transient.exists(
                line
            ) || queued_for(
                line
            )) begin
          return;
        end
        source = resident_ep[line];
        target = (source == 0) ? hub_ep(line) : 0;
        set = set_of(line);
        if (victim_pending[source][set] || victim_pending[target][set] ||
            lock_victim_slot[target][set] >= 0) begin
          return;
        end
        migrate_start(slot, line, (target == 0) ? 0 : HUB);
        migrations[slot].random = 1'b1;
      end
    endfunction

    task expect_served(input string what, input int core, input int ep);
      if (last_served_ep[core] != ep) begin
        fail($sformatf(
             "%s: core %0d served by endpoint %0d, expected %0d",
             what,
             core,
             last_served_ep[core],
             ep
             ));
      end
    endtask

    task expect_fences(input string what, input int start, input int expected);
      if (fences_answered - start != expected) begin
        fail($sformatf(
             "%s: %0d fences answered, expected %0d", what, fences_answered - start, expected));
      end
    endtask

    // one line of a set made resident in order, so the reference pseudo-LRU sees every touch
    task fill_in_order(input int bank, input int set, input int first_tag, input int lines);
      int saved;
      saved = force_bank;
      force_bank = bank;
      for (int index = 0; index < lines; index++) begin
        run(1 + index % 3, REQ_READ_SHARED, make_addr(set, first_tag + index));
        run(1 + index % 3, REQ_EVICT, make_addr(set, first_tag + index));
      end
      force_bank = saved;
    endtask

    task directed_migration();
      cm_laddr_t line;
      cm_laddr_t other;
      cm_laddr_t victim;
      int fences;
      int previous;
      int hub_fences;
      int saved;
      int way;
      hub_fences = NUM_CORES;
      saved = force_bank;

      // move from the yard into an empty hub way, with the owner's state carried along
      line = make_addr(0, 3000);
      make_resident(0, line);
      run(2, REQ_READ_SHARED, line);
      expect_served("line in its static yard", 2, 0);
      fences = fences_answered;
      migrate_start(0, line, HUB);
      migration_wait_locked(0);
      expect_fences("Lock in the yard", fences, 1);
      if (migrations[0].victim_valid || migrations[0].target_data.head.hdr.valid_line) begin
        fail("empty hub set gave a valid victim");
      end
      if (migrations[0].source_data.head.hdr.state != MESI_E ||
          migrations[0].source_data.head.hdr.sharers != core_bit(
              cm_core_t'(2)
          )) begin
        fail("lock data does not carry the directory of the line");
      end
      migration_commit(0);
      run(3, REQ_READ_SHARED, line);
      expect_answer("read after the move", 3, OP_RSP_DATA, MESI_S);
      expect_served("moved line", 3, hub_ep(line));
      expect_state("directory moved with the line", 2, line, MESI_S);
      run(0, REQ_READ_SHARED, line);
      expect_served("moved line, core of the old yard", 0, hub_ep(line));

      // a full hub set: the pseudo-LRU hub line spills to the yard slot the new line leaves
      fill_in_order(HUB, 24, 3100, WAYS);
      line = make_addr(24, 3200);
      make_resident(0, line);
      run(1, REQ_READ_SHARED, line);
      run(2, REQ_READ_SHARED, line);
      fences = fences_answered;
      plru_checking = 1'b1;
      migrate_start(1, line, HUB);
      migration_wait_locked(1);
      plru_checking = 1'b0;
      expect_fences("Lock in the yard and LockVictim in the hub", fences, 1 + hub_fences);
      if (!migrations[1].victim_valid) begin
        fail("full hub set gave no victim");
      end
      victim = migrations[1].victim;
      migration_commit(1);
      run(3, REQ_READ_UNIQUE, line);
      expect_answer("write after the swap", 3, OP_RSP_DATA, MESI_M);
      expect_served("swapped line", 3, hub_ep(line));
      expect_state("sharers invalidated from the hub", 1, line, MESI_I);
      store(3, line);
      run(0, REQ_READ_SHARED, victim);
      expect_served("spilled hub line", 0, 0);
      run(0, REQ_EVICT, victim);

      // a locked way is never the victim, and a Lock of a locked or absent line is refused
      other = make_addr(24, 3201);
      make_resident(0, other);
      way = plru_victim(hub_ep(other), 24, '1);
      victim = way_line[hub_ep(other)][24][way];
      migration_start(1, victim, hub_ep(other), way, -1);
      migration_wait_locked(1);
      plru_checking = 1'b1;
      migrate_start(2, other, HUB);
      migration_wait_locked(2);
      plru_checking = 1'b0;
      if (migrations[2].target_way == way) begin
        fail("LockVictim took the way locked by another migration");
      end
      previous = nacks;
      migration_start(3, victim, hub_ep(other), way, -1);
      migration_wait_locked(3);
      migrations[3].active = 1'b0;
      transient[victim] = TRANSIENT_MIGRATING;
      migration_start(3, make_addr(24, 3299), hub_ep(other), 5, -1);
      migration_wait_locked(3);
      migrations[3].active = 1'b0;
      transient.delete(make_addr(24, 3299));
      if (nacks - previous != 2) begin
        fail("Lock of a locked line and of an absent line must be refused");
      end
      migration_cancel(2);
      migration_cancel(1);
      run(2, REQ_READ_SHARED, victim);
      expect_answer("read after Unlock", 2, OP_RSP_DATA, MESI_E);
      expect_served("line unlocked in place", 2, hub_ep(other));
      run(2, REQ_READ_SHARED, other);
      expect_served("line unlocked in its yard", 2, 0);

      // a Lock waits for the open transaction of its line
      line = make_addr(8, 3300);
      force_bank = HUB;
      run(1, REQ_READ_UNIQUE, line);
      force_bank = saved;
      store(1, line);
      slow_core   = 1;
      slow_cycles = 200;
      request(2, REQ_READ_SHARED, line);
      wait_cycles(20);
      migrate_start(0, line, 0);
      migration_wait_locked(0);
      slow_core = -1;
      if (last_op[2] != OP_RSP_DATA || state_of(2, line) != MESI_S) begin
        fail("Lock answered before the open transaction of its line ended");
      end
      if (!migrations[0].source_data.head.hdr.dirty) begin
        fail("lock data after a dirty snoop answer is not dirty");
      end
      migration_commit(0);
      wait_quiet();
      run(3, REQ_READ_UNIQUE, line);
      expect_answer("write after the move to the yard", 3, OP_RSP_DATA, MESI_M);
      expect_served("line moved to the yard", 3, 0);
      run(3, REQ_WRITEBACK, line);

      // near probes miss and forwarded requests retry while the line is locked
      line = make_addr(15, 3400);
      make_resident(0, line);
      migrate_start(0, line, HUB);
      migration_wait_locked(0);
      previous = retry_count;
      force_forward = 1'b1;
      request(2, REQ_READ_SHARED, line);
      while (retry_count == previous) begin
        @(tick);
      end
      force_forward = 1'b0;
      request(0, REQ_READ_UNIQUE, line);
      wait_cycles(100);
      if (outstanding(0) == 0 || outstanding(2) == 0) begin
        fail("a request to a locked line completed before the commit");
      end
      migration_commit(0);
      wait_quiet();
      if (!((last_served_ep[0] == hub_ep(line)) && (last_served_ep[2] == hub_ep(line)))) begin
        fail("requests held by the migration were not served at the new location");
      end
      // the two held requests are served in either order, so core 0 may be left with S
      run(0, (state_of(0, line) == MESI_M) ? REQ_WRITEBACK : REQ_EVICT, line);
    endtask

    // accesses by one core, each read followed by its Evict or WriteBack
    task use_line(input int core, input cm_laddr_t line, input int times, input bit write);
      for (int index = 0; index < times; index++) begin
        run(core, write ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
        run(core, write ? REQ_WRITEBACK : REQ_EVICT, line);
      end
    endtask

    task share_line(input cm_laddr_t line, input int first, input int second);
      run(first, REQ_READ_SHARED, line);
      run(second, REQ_READ_SHARED, line);
      run(first, REQ_EVICT, line);
      run(second, REQ_EVICT, line);
    endtask

    // candidates at the thresholds, compared with the policy model
    task directed_candidates();
      cm_laddr_t line;
      policy_checking = 1'b1;
      config_out.migration_enable = 1'b1;
      config_out.yard_threshold = 2'd2;
      config_out.hub_threshold = 2'd3;
      wait_cycles(2);

      // private to another core in the yard, then shared
      line = make_addr(16, 3500);
      make_resident(0, line);
      use_line(2, line, 3, 1'b0);
      share_line(line, 1, 3);
      use_line(0, line, 2, 1'b0);

      // private in the hub, and shared in the hub where it belongs
      line = make_addr(16, 3501);
      make_resident(HUB, line);
      use_line(3, line, 4, 1'b1);
      share_line(line, 1, 2);
      use_line(0, line, 3, 1'b0);

      // lines that migrations installed: the hub one keeps its sticky bit, the yard one loses it
      use_line(0, make_addr(0, 3000), 3, 1'b0);
      use_line(2, make_addr(8, 3300), 2, 1'b0);

      // a threshold of 0 acts as 1
      config_out.yard_threshold = 2'd0;
      wait_cycles(2);
      use_line(2, line, 1, 1'b0);
      line = make_addr(16, 3502);
      make_resident(0, line);
      use_line(2, line, 1, 1'b0);

      config_out = '0;
      policy_checking = 1'b0;
      wait_cycles(2);
      if (candidates_seen.size() != candidates_expected.size()) begin
        fail($sformatf(
             "%0d candidates raised, the policy expects %0d",
             candidates_seen.size(),
             candidates_expected.size()
             ));
      end
      for (
          int index = 0;
          index < candidates_seen.size() && index < candidates_expected.size();
          index++
      ) begin
        if (candidates_seen[index].ep != candidates_expected[index].ep ||
            candidates_seen[index].flit.hdr.addr != candidates_expected[index].flit.hdr.addr ||
            candidates_seen[index].flit.hdr.way != candidates_expected[index].flit.hdr.way ||
            candidates_seen[index].flit.hdr.bank != candidates_expected[index].flit.hdr.bank) begin
          fail($sformatf(
               "candidate %0d: %h way %0d to bank %0d from %0d, expected %h way %0d to bank %0d from %0d",
               index,
               candidates_seen[index].flit.hdr.addr,
               candidates_seen[index].flit.hdr.way,
               candidates_seen[index].flit.hdr.bank,
               candidates_seen[index].ep,
               candidates_expected[index].flit.hdr.addr,
               candidates_expected[index].flit.hdr.way,
               candidates_expected[index].flit.hdr.bank,
               candidates_expected[index].ep
               ));
        end
      end
      if (candidates_expected.size() == 0) begin
        fail("the candidate sequence expects no candidate at all");
      end
      $display("candidates %0d, as the policy model expects", candidates_seen.size());
      candidates_seen.delete();
      candidates_expected.delete();
    endtask

    // data errors on a line while it is locked
    task directed_migration_ecc();
      cm_laddr_t line;
      int previous;
      int previous_bad;

      line = make_addr(19, 3600);
      make_flipped(line, 77);
      previous = ecc_events;
      migrate_start(0, line, HUB);
      migration_commit(0);
      if (ecc_events - previous != 1 || last_ecc_addr != line) begin
        fail($sformatf("correctable error on a locked line logged %0d times", ecc_events - previous
             ));
      end
      run(2, REQ_READ_SHARED, line);
      expect_served("corrected line after the move", 2, hub_ep(line));
      if (ecc_events - previous != 1) begin
        fail("moved line still holds the error");
      end
      run(2, REQ_EVICT, line);

      line = make_addr(23, 3600);
      inject_pending[0] = '{valid: 1'b1, kind: INJECT_DATA_DOUBLE, bit_index: 9'd300};
      wait_cycles(2);
      make_resident(0, line);
      golden_poison[line][1] = 1'b1;
      previous_bad = ecc_uncorrectable_events;
      migrate_start(0, line, HUB);
      migration_commit(0);
      if (ecc_uncorrectable_events - previous_bad != 1) begin
        fail("uncorrectable error on a locked line not logged");
      end
      run(3, REQ_READ_SHARED, line);
      expect_answer("poisoned line after the move", 3, OP_RSP_DATA, MESI_E);
      run(3, REQ_EVICT, line);
    endtask

    // hub hits back to back on one sub-bank, and the hit latency
    bit hub_issue;
    int rejects;
    int waits;
    int issue_run;
    int issue_run_best;

    task directed_throughput();
      cm_laddr_t lines[NUM_CORES];
      int saved_ready;
      int saved_delay;
      for (int core = 0; core < NUM_CORES; core++) begin
        lines[core] = make_addr(4 * (core + 2) + 1, 950);
        make_resident(HUB, lines[core]);
      end
      saved_ready = ready_percent;
      saved_delay = max_delay;
      ready_percent = 100;
      max_delay = 0;
      issue_run_best = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        request(core, REQ_READ_SHARED, lines[core]);
      end
      wait_quiet();
      if (issue_run_best < NUM_CORES) begin
        fail($sformatf(
             "hub sub-bank took %0d hits back to back, expected %0d", issue_run_best, NUM_CORES));
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        expect_answer("back-to-back hub hit", core, OP_RSP_DATA, MESI_E);
        run(core, REQ_EVICT, lines[core]);
      end

      // uncontended yard and hub hits
      lines[0] = make_addr(28, 960);
      make_resident(0, lines[0]);
      lines[1] = make_addr(29, 960);
      make_resident(HUB, lines[1]);
      run(0, REQ_READ_SHARED, lines[0]);
      run(0, REQ_EVICT, lines[0]);
      run(2, REQ_READ_SHARED, lines[1]);
      run(2, REQ_EVICT, lines[1]);
      ready_percent = saved_ready;
      max_delay = saved_delay;
    endtask

    task random_phase(input int cycles, input int lines, input int sets);
      pool.delete();
      for (int index = 0; index < lines; index++) begin
        pool.push_back(make_addr(pick(0, sets - 1) * 4 + 2 + (index % 2), 2000 + pick(0, 40)));
      end
      random_traffic = 1'b1;
      random_migrations = 1'b1;
      config_out.migration_enable = 1'b1;
      config_out.yard_threshold = 2'(pick(0, 3));
      config_out.hub_threshold = 2'(pick(0, 3));
      wait_cycles(cycles);
      random_traffic = 1'b0;
      random_migrations = 1'b0;
      wait_quiet();
      config_out = '0;
      candidates_seen.delete();
    endtask

    // final checks: every line reads back its golden copy and every credit is home
    task final_checks();
      cm_laddr_t lines[$];
      foreach (golden_data[addr]) begin
        lines.push_back(addr);
      end
      foreach (lines[index]) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (state_of(core, lines[index]) == MESI_M) begin
            request(core, REQ_WRITEBACK, lines[index]);
          end else if (state_of(core, lines[index]) != MESI_I) begin
            request(core, REQ_EVICT, lines[index]);
          end
        end
        if (index % 8 == 7) begin
          wait_quiet();
        end
      end
      wait_quiet();
      foreach (lines[index]) begin
        request(index % NUM_CORES, REQ_READ_SHARED, lines[index]);
        if (index % 8 == 7) begin
          wait_quiet();
        end
      end
      wait_quiet();
      // a credit still inside a bank is not seen by the drain check
      wait_cycles(20);
      if (yard_credits != YARD_REQ_CREDITS) begin
        fail("yard near-probe credits not all returned");
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int sub = 0; sub < HUB_SUBBANKS; sub++) begin
          if (hub_credits[core][sub] != HUB_REQ_CREDITS) begin
            fail("hub near-probe credits not all returned");
          end
        end
      end
      for (int ep = 0; ep < EPS; ep++) begin
        if (command_credits[ep] != BANK_CMD_CREDITS) begin
          fail($sformatf("command credits of endpoint %0d not all returned", ep));
        end
        for (int fill = 0; fill < FILL_BUFFERS; fill++) begin
          if (!fill_free[ep][fill]) begin
            fail($sformatf("fill id %0d of endpoint %0d not returned", fill, ep));
          end
        end
      end
    endtask

    // one clock edge: sample the banks, run every model, choose the next inputs
    function void step();
      if (hub_issue) begin
        issue_run++;
        if (issue_run > issue_run_best) begin
          issue_run_best = issue_run;
        end
      end else begin
        issue_run = 0;
      end
      cycle++;
      sample_outputs();
      deliver();
      for (int core = 0; core < NUM_CORES; core++) begin
        while (directed_queue[core].size() != 0) begin
          if (try_issue(
                  core,
                  directed_queue[core][0].req,
                  directed_queue[core][0].addr,
                  directed_queue[core][0].raw
              )) begin
            void'(directed_queue[core].pop_front());
          end else begin
            break;
          end
        end
        if (random_traffic) begin
          random_core(core);
        end
        adapter_step(core);
      end
      // correctable errors sprinkled over random traffic must never change data
      if (random_traffic && chance(1)) begin
        inject_pending[pick(
            0, 1
        )] =
        '{
            valid: 1'b1,
            kind: INJECT_DATA_SINGLE,
            bit_index: INJECT_BIT_W'(pick(0, 2 * DATA_W - 1))
        };
      end
      migration_step();
      locator_step();
      memory_step();
      choose_inputs();
      busy_flag = !quiet();
      if (cycle > WATCHDOG * stretch) begin
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end
      for (int ep = 0; ep < EPS; ep++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          tx_ready[ep][cls] = chance(ready_percent);
        end
      end
      for (int bank = 0; bank < 2; bank++) begin
        inject_out[bank] = inject_pending[bank];
        inject_pending[bank].valid = 1'b0;
      end
    endfunction

    function new();
      tracing = $value$plusargs("trace=%h", trace_addr);
      // +stretch=N lengthens the random phases for soak runs
      if (!$value$plusargs("stretch=%d", stretch)) begin
        stretch = 1;
      end
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      void'($urandom(seed));
      cycle = 0;
      errors = 0;
      yard_credits = YARD_REQ_CREDITS;
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int sub = 0; sub < HUB_SUBBANKS; sub++) begin
          hub_credits[core][sub] = HUB_REQ_CREDITS;
        end
        for (int txn = 0; txn < TXNS; txn++) begin
          requests[core][txn] = '{
              default: '0,
              req: REQ_READ_SHARED,
              final_op: OP_RSP_ACK,
              final_state: MESI_I
          };
        end
      end
      for (int ep = 0; ep < EPS; ep++) begin
        command_credits[ep] = BANK_CMD_CREDITS;
        presenting[ep] = 1'b0;
        presented[ep] = '0;
        tx_ready[ep] = '1;
        for (int fill = 0; fill < FILL_BUFFERS; fill++) begin
          fill_free[ep][fill] = 1'b1;
        end
        for (int key = 0; key < KEYS; key++) begin
          to_bank_last[ep][key]   = 0;
          from_bank_last[ep][key] = 0;
        end
      end
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        mshrs[mshr] = '{default: '0};
      end
      inject_pending[0] = '0;
      inject_pending[1] = '0;
      config_out = '0;
      policy_checking = 1'b0;
      plru_checking = 1'b0;
      nacks = 0;
      victim_nacks = 0;
      commits = 0;
      cancels = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        migrations[slot] = '{default: '0};
      end
      for (int ep = 0; ep < EPS; ep++) begin
        for (int set = 0; set < SETS; set++) begin
          lock_victim_slot[ep][set] = -1;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        last_served_ep[core] = -1;
      end
      inject_out[0] = '0;
      inject_out[1] = '0;
      probe_request = 1'b0;
      issue_run = 0;
      rejects = 0;
      waits = 0;
      issue_run_best = 0;
      force_bank = -1;
      ready_percent = 100;
      max_delay = 0;
      memory_latency = 8;
      allocate_delay = 0;
      slow_core = -1;
      slow_cycles = 0;
      victim_delay = 0;
      random_traffic = 1'b0;
      force_forward = 1'b0;
      random_migrations = 1'b0;
      random_percent = 20;
      hold_repairs = 1'b0;
      reports_without_credit = 0;
      early_fills = 0;
      yard_latency_min = 1000;
      yard_latency_max = 0;
      hub_latency_min = 1000;
      hub_latency_max = 0;
    endfunction

    task main();
      @(tick);
      if (rx_ready[0][CLASS_REQ] || !rx_ready[0][CLASS_RSP]) begin
        fail("request intake open during the tag sweep");
      end
      while (!(init_done[0] && init_done[1])) begin
        @(tick);
        if (cycle > 1000) begin
          $fatal(1, "init sweep did not end");
        end
      end

      directed_throughput();
      $display("hit latency from rx to the first data flit: yard %0d, hub %0d cycles",
               yard_latency_min, hub_latency_min);
      $display(
          "end to end with the adapter and mesh budget: yard %0d (target 10), hub %0d (target 14)",
          yard_latency_min + 2, hub_latency_min + 9);
      if (yard_latency_min != 4 || hub_latency_min != 4) begin
        fail("uncontended hit latency is not 4 cycles at the bank");
      end

      ready_percent = 100;
      max_delay = 0;
      directed_states(HUB, 5);
      directed_states(0, 7);
      ready_percent = 60;
      max_delay = 4;
      directed_states(HUB, 10);
      directed_upgrades();
      directed_table_full(HUB, 1);
      directed_table_full(0, 0);
      directed_victims();
      directed_fill_first();
      directed_retry();
      directed_ecc();
      directed_parity();
      directed_parity_empty();
      directed_parked_credits();
      directed_maintenance();
      directed_migration();
      directed_migration_ecc();
      directed_candidates();
      $display("migrations committed %0d, cancelled %0d, Locks refused %0d", commits, cancels,
               nacks);
      $display("directed cases done at cycle %0d", cycle);

      ready_percent = 70;
      max_delay = 6;
      random_percent = 25;
      random_phase(6000 * stretch, 48, 3);
      ready_percent = 40;
      max_delay = 12;
      random_phase(4000 * stretch, 80, 2);
      final_checks();

      $display("requests %0d, write-backs %0d, stale acks %0d, retries %0d, downgrades %0d",
               completed, writebacks, stale_acks, retry_count, downgrades);
      $display("fences %0d, parity reports %0d, ecc events %0d (%0d uncorrectable)",
               fences_answered, parity_reports, ecc_events, ecc_uncorrectable_events);
      $display("same-line waits %0d, heads held for a full table %0d", waits, rejects);
      $display(
          "migrations committed %0d, cancelled %0d, Locks refused %0d, LockVictims refused %0d in all",
          commits, cancels, nacks, victim_nacks);
      if (errors != 0) begin
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED");
      $finish;
    endtask

  endclass

  bank_env env;
  logic    hub_issue;

  // internal events counted for the coverage summary
  logic [EPS-1:0] rejected;
  logic [EPS-1:0] waited;

  assign rejected = {
    u_hub.g_subbank[3].u_subbank.reject,
    u_hub.g_subbank[2].u_subbank.reject,
    u_hub.g_subbank[1].u_subbank.reject,
    u_hub.g_subbank[0].u_subbank.reject,
    u_yard.g_subbank[0].u_subbank.reject
  };
  assign waited = {
    u_hub.g_subbank[3].u_subbank.table_attach,
    u_hub.g_subbank[2].u_subbank.table_attach,
    u_hub.g_subbank[1].u_subbank.table_attach,
    u_hub.g_subbank[0].u_subbank.table_attach,
    u_yard.g_subbank[0].u_subbank.table_attach
  };

  assign hub_issue = u_hub.g_subbank[1].u_subbank.u_issue.pass_s1.valid &&
      u_hub.g_subbank[1].u_subbank.u_issue.pass_s1.source == SOURCE_NEAR;

  always @(posedge clk) begin
    if (rst_n) begin
      env.tx_valid = tx_valid;
      env.tx_flit = tx_flit;
      env.rx_ready = rx_ready;
      env.init_done = init_done;
      env.ecc_valid = ecc_valid;
      env.ecc_uncorrectable = ecc_uncorrectable;
      env.ecc_addr = ecc_addr;
      env.parity_valid = parity_valid;
      env.hub_issue = hub_issue;
      env.rejects += $countones(rejected);
      env.waits += $countones(waited);
      env.step();
      ->env.tick;
    end
    for (int ep = 0; ep < EPS; ep++) begin
      rx_valid[ep] <= rst_n && env.presenting[ep];
      rx_flit[ep]  <= env.presented[ep];
      tx_ready[ep] <= env.tx_ready[ep];
    end
    inject[0]   <= env.inject_out[0];
    bank_config <= env.config_out;
    inject[1]   <= env.inject_out[1];
  end

  // stored codewords, read for the injection checks
  always @(posedge clk) begin
    if (env != null && env.probe_request) begin
      case (env.probe_ep * 2 + env.probe_beat)
        0:
        env.probe_word = u_yard.g_subbank[0].u_subbank.u_data.g_beat[0].u_column.g_flop.memory_q[env.probe_index];
        1:
        env.probe_word = u_yard.g_subbank[0].u_subbank.u_data.g_beat[1].u_column.g_flop.memory_q[env.probe_index];
        2:
        env.probe_word = u_hub.g_subbank[0].u_subbank.u_data.g_beat[0].u_column.g_flop.memory_q[env.probe_index];
        3:
        env.probe_word = u_hub.g_subbank[0].u_subbank.u_data.g_beat[1].u_column.g_flop.memory_q[env.probe_index];
        4:
        env.probe_word = u_hub.g_subbank[1].u_subbank.u_data.g_beat[0].u_column.g_flop.memory_q[env.probe_index];
        5:
        env.probe_word = u_hub.g_subbank[1].u_subbank.u_data.g_beat[1].u_column.g_flop.memory_q[env.probe_index];
        6:
        env.probe_word = u_hub.g_subbank[2].u_subbank.u_data.g_beat[0].u_column.g_flop.memory_q[env.probe_index];
        7:
        env.probe_word = u_hub.g_subbank[2].u_subbank.u_data.g_beat[1].u_column.g_flop.memory_q[env.probe_index];
        8:
        env.probe_word = u_hub.g_subbank[3].u_subbank.u_data.g_beat[0].u_column.g_flop.memory_q[env.probe_index];
        default:
        env.probe_word = u_hub.g_subbank[3].u_subbank.u_data.g_beat[1].u_column.g_flop.memory_q[env.probe_index];
      endcase
      env.probe_request = 1'b0;
    end
  end

  initial begin
    env = new();
    for (int ep = 0; ep < EPS; ep++) begin
      rx_valid[ep] = 1'b0;
      rx_flit[ep]  = '0;
      tx_ready[ep] = '0;
    end
    inject[0]   = '0;
    inject[1]   = '0;
    bank_config = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    env.main();
  end

endmodule
