package tb_locator_pkg;

  import cm_pkg::*;

  typedef class loc_env;

  // build under test, with the contract's derived sizes
  class loc_config;
    string       name;
    int unsigned num_cores;
    int unsigned num_banksets;
    int unsigned bank_kb;
    int unsigned num_mshrs;
    int unsigned bankset;
    int unsigned banks;
    int unsigned sets;
    int unsigned wb_share;

    // placement policy of the locator's input, and the cycle of its last change
    bit          placement_static;
    longint      placement_changed_at;

    function new(string name, int unsigned num_cores, int unsigned num_banksets,
                 int unsigned bank_kb, int unsigned num_mshrs, int unsigned bankset);
      int unsigned sharing;
      this.name = name;
      this.num_cores = num_cores;
      this.num_banksets = num_banksets;
      this.bank_kb = bank_kb;
      this.num_mshrs = num_mshrs;
      this.bankset = bankset;
      banks = num_cores + 1;
      sets = bank_kb;
      sharing = 0;
      for (int unsigned other = 0; other < num_banksets; other++) begin
        if (bankset_mem_port(
                cm_bankset_t'(other)
            ) == bankset_mem_port(
                cm_bankset_t'(bankset)
            )) begin
          sharing++;
        end
      end
      wb_share = WB_BUFFER_DEPTH / sharing;
      placement_changed_at = -1;
    endfunction

    function int set_of(cm_laddr_t line);
      return int'(addr_set(line, num_banksets, bank_kb));
    endfunction

    function int static_bank_of(cm_laddr_t line);
      return int'(static_bank(line, num_cores, num_banksets, bank_kb));
    endfunction

    // the requester's yard bank, or the static bank under the static policy
    function int fill_bank_of(cm_laddr_t line, int core, bit static_policy);
      return static_policy ? static_bank_of(line) : core;
    endfunction

    // a request delivered before the last policy change may fill under either policy
    function bit fill_bank_allowed(cm_laddr_t line, int core, longint delivered_at, int bank);
      if (bank == fill_bank_of(line, core, placement_static)) return 1'b1;
      return delivered_at <= placement_changed_at && bank == fill_bank_of(
          line, core, !placement_static
      );
    endfunction

    // command queue of a bank: the yard bank, or the hub sub-bank of the line
    function int target_of(int bank, cm_laddr_t line);
      if (bank == int'(num_cores)) begin
        return int'(num_cores) + int'(addr_subbank(line, num_banksets, bank_kb));
      end
      return bank;
    endfunction

    function cm_ep_t bank_ep(int bank);
      return ep_bank(cm_bank_t'(bank), cm_bankset_t'(bankset), num_cores);
    endfunction

    // With three banksets the tag keeps address bits [7:6], and one of their values puts the
    // line in this bankset.
    function cm_laddr_t make_line(longint unsigned tag, int set);
      cm_laddr_t line;
      for (int low = 0; low < 4; low++) begin
        line = addr_join(
            MAX_TAG_W'({
              tag[63:2], 2'(low)
            }),
            MAX_SET_W'(set),
            cm_bankset_t'(bankset),
            num_banksets,
            bank_kb
        );
        if (addr_bankset(line, num_banksets) == cm_bankset_t'(bankset)) return line;
      end
      $fatal(1, "no line of bankset %0d", bankset);
      return line;
    endfunction

  endclass

  // one far request of an adapter, across its deliveries
  class loc_request;
    int        id;
    int        core;
    cm_txn_t   txn;
    cm_req_e   req;
    cm_laddr_t line;
    longint    ready_at;
    longint    delivered_at;
    bit        awaiting;
    bit        done;
    bit        seen_absent;
    bit        no_command;
    bit        no_ack;
    bit        behind;
    string     outcome;
    longint    outcome_at;
    int        forward_bank;
    int        forward_way;

    function new(int id, int core, cm_txn_t txn, cm_req_e req, cm_laddr_t line);
      this.id = id;
      this.core = core;
      this.txn = txn;
      this.req = req;
      this.line = line;
      delivered_at = -1;
      outcome = "";
      outcome_at = -1;
    endfunction
  endclass

  // one use of a miss register, as the bank and the memory see it
  class loc_alloc;
    int         mshr;
    cm_laddr_t  line;
    int         fill;
    int         bank;
    int         target;
    int         set;
    int         way;
    loc_request owner;
    bit         got_allocate;
    bit         got_read;
    longint     allocate_at;
    int         forwards_at_read;
    int         forwards_at_allocate;
    bit         processed;
    bit         victim_valid;
    bit         victim_dirty;
    bit         victim_owned;
    cm_laddr_t  victim_line;
    bit         report_sent;
    longint     victim_delivered_at;
    bit         done_sent;
    bit         done_delivered;
    longint     done_delivered_at;
    bit         fill_arrived;
    bit         fill_sent_delivered;
    bit         installed;
    longint     read_at;
    bit         hold_report;
    bit         hold_done;
    loc_request held                 [$];

    function new(int mshr, cm_laddr_t line);
      this.mshr = mshr;
      this.line = line;
      way = -1;
      fill = -1;
      victim_delivered_at = -1;
      done_delivered_at = -1;
      read_at = -1;
      allocate_at = -1;
      forwards_at_read = -1;
      forwards_at_allocate = -1;
    endfunction

    function bit victim_gone();
      return processed && (!victim_valid || done_sent);
    endfunction
  endclass

  typedef enum int {
    WAY_INVALID,
    WAY_VALID,
    WAY_ALLOC,
    WAY_PARITY
  } way_state_e;

  // one way of one bank
  class loc_way;
    way_state_e state;
    cm_laddr_t  line;
    bit         corrupt;
    bit         evicting;
    cm_laddr_t  evict_line;
    loc_alloc   evict_alloc;
    loc_alloc   departed    [$];
    loc_alloc   alloc;

    function new();
      state = WAY_INVALID;
    endfunction
  endclass

  // a flit waiting for its turn on the locator's receive port
  class loc_message;
    cm_hdr_t    hdr;
    longint     due;
    loc_request request;
    loc_alloc   alloc;
    bit         wb_home;

    function new(cm_hdr_t hdr, longint due);
      this.hdr = hdr;
      this.due = due;
    endfunction
  endclass

  typedef enum int {
    TIMER_VICTIM_GONE,
    TIMER_FILL_ARRIVE,
    TIMER_PARITY_DONE,
    TIMER_RETRY,
    TIMER_REPORT
  } timer_e;

  class loc_timer;
    longint     due;
    timer_e     kind;
    loc_alloc   alloc;
    loc_request request;
    int         location;

    function new(longint due, timer_e kind);
      this.due  = due;
      this.kind = kind;
    endfunction
  endclass

  `include "tb_locator_scoreboard.svh"
  `include "tb_locator_model.svh"

endpackage
