// two sharers send an Upgrade to one line in the same cycle
class tb_test_upgrade_race extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned banks[3];
    disable_migration();
    banks[0] = 0;
    banks[1] = cfg.num_cores;
    banks[2] = 5 % cfg.num_cores;
    for (int round = 0; round < 6; round++) begin
      tb_addr_t addr;
      tb_op first;
      tb_op second;
      tb_op winner;
      tb_op loser;
      int unsigned pair[2];
      pair[0] = round % cfg.num_cores;
      pair[1] = (round + 1 + round / 3) % cfg.num_cores;
      addr = fresh_line(banks[round%3]);
      do_load(pair[0], addr, first);
      do_load(pair[1], addr, second);
      expect_true(agent(pair[0]).state(addr) == MESI_S && agent(pair[1]).state(addr) == MESI_S,
                  "setup does not leave both cores in S");
      first  = agent(pair[0]).store(addr, TB_PREFER_UPGRADE);
      second = agent(pair[1]).store(addr, TB_PREFER_UPGRADE);
      env.wait_op(first);
      env.wait_op(second);
      env.wait_idle();
      expect_true(first.requests.size() == 1 && second.requests.size() == 1,
                  "an Upgrade was sent again");
      expect_true(first.requests[0].present_cycle == second.requests[0].present_cycle, $sformatf(
                  "Upgrades presented in cycles %0d and %0d",
                  first.requests[0].present_cycle,
                  second.requests[0].present_cycle
                  ));
      if (!first.requests[0].has_data) begin
        winner = first;
        loser  = second;
      end else begin
        winner = second;
        loser  = first;
      end
      expect_response(winner.requests[0], MESI_M, 1'b0, winner.requests[0].served);
      expect_response(loser.requests[0], MESI_M, 1'b1, loser.requests[0].served);
      expect_true(loser.requests[0].snoops_seen != 0,
                  "the Upgrade served with data saw no Invalidate before its response");
      expect_true(loser.requests[0].done_cycle > winner.requests[0].done_cycle,
                  "the Upgrade served with data completed first");
      tb_note($sformatf(
              "line %h: core %0d granted M without data, core %0d with data",
              addr,
              winner.requests[0].core,
              loser.requests[0].core
              ));
    end
    env.drain();
    env.read_back();
  endtask
endclass

// a near probe that hits a line while a fill to its set chooses it as the victim
class tb_test_probe_race extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned outcome[cm_served_e];
    tb_rng rng;
    disable_migration();
    rng = new(cfg.seed, 64'h400);
    for (int round = 0; round < length_arg("rounds", 24); round++) begin
      tb_addr_t lines[$];
      tb_addr_t target;
      tb_addr_t newcomer;
      tb_op probe;
      tb_op fill;
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned start;
      int unsigned delay;
      set = round % cfg.num_banksets;
      set_index = (round * 7 + 3) % cfg.bank_kb;
      bank = (round % 2 == 0) ? 0 : cfg.num_cores;
      start = 100 + round * 40;
      for (int way = 0; way <= WAYS; way++) begin
        tb_addr_t addr;
        addr = geometry.find_line(set, set_index, bank, start);
        lines.push_back(addr);
        start = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
      end
      // sixteen lines fill the set, the first one filled being the least recently used
      target   = lines[0];
      newcomer = lines[WAYS];
      for (int way = 0; way < WAYS; way++) make_resident(lines[way], 1 + way % 2);
      delay = rng.range(0, 30);
      fill  = agent(2).load(newcomer);
      env.wait_cycles(delay);
      probe = agent(0).load(target);
      env.wait_op(probe);
      env.wait_op(fill);
      env.wait_idle();
      outcome[probe.last_request().served]++;
      do_evict(0, target, probe);
      do_evict(2, newcomer, fill);
    end
    foreach (outcome[served]) begin
      tb_note($sformatf(
              "probe served from %s in %0d rounds", tb_served_name(served), outcome[served]));
    end
    env.read_back();
  endtask
endclass

// a line granted E and written silently is chosen as a victim, alone and with every write-back
// credit in use
class tb_test_silent_victim extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 64;
  endfunction

  task body();
    tb_addr_t dirty[$];
    int unsigned bank;
    disable_migration();
    bank = 2 % cfg.num_cores;

    // one silently written line in each of twelve sets of one bankset
    for (int index = 0; index < 12; index++) begin
      tb_addr_t addr;
      tb_op op;
      addr = geometry.find_line(0, 16 + index, bank, 7);
      dirty.push_back(addr);
      do_load(0, addr, op);
      expect_true(agent(0).state(addr) == MESI_E, "line not granted E");
      do_store(0, addr, op);
      expect_true(op.requests.size() == 0, "a store to an E line sent a request");
    end

    // fills to those sets evict the dirty lines while AXI writes are held
    foreach (env.memories[port]) env.memories[port].hold_writes = 1'b1;
    for (int index = 0; index < 12; index++) begin
      fill_set(0, 16 + index, bank, 1000, WAYS + 4, 1 + index % 3);
    end
    env.wait_cycles(3000);
    foreach (env.memories[port]) env.memories[port].hold_writes = 1'b0;
    env.wait_idle();
    foreach (dirty[index]) begin
      expect_true(agent(0).state(dirty[index]) == MESI_I, $sformatf(
                  "line %h was not evicted from the L1", dirty[index]));
      expect_true(env.memories[geometry.mem_port(dirty[index])].write_count.exists(dirty[index]),
                  $sformatf("line %h was not written back", dirty[index]));
    end
    env.read_back();
  endtask
endclass

// a miss to a line whose write-back waits in the memory interface is served from the buffer, and
// one whose write waits for its B response is read after it
class tb_test_writeback_hit extends tb_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.mem_latency_min = 0;
    cfg.mem_latency_max = 0;
  endfunction

  // a dirty line leaves the L2 through clean fills to its set
  task push_out(tb_addr_t addr, int unsigned set, int unsigned set_index, int unsigned bank,
                int unsigned start);
    tb_op op;
    do_store(0, addr, op);
    do_evict(0, addr, op);
    fill_set(set, set_index, bank, start, WAYS + 4, 1);
  endtask

  task body();
    disable_migration();
    for (int round = 0; round < 4; round++) begin
      tb_addr_t addr;
      tb_op op;
      int unsigned set;
      int unsigned set_index;
      int unsigned bank;
      int unsigned port;
      int unsigned waited;
      longint unsigned reads;
      longint unsigned released;
      set = round % cfg.num_banksets;
      set_index = (40 + round) % cfg.bank_kb;
      bank = (round * 3) % (cfg.num_cores + 1);
      addr = geometry.find_line(set, set_index, bank, 11);
      port = geometry.mem_port(addr);

      // write-back held in the buffer
      env.memories[port].hold_writes = 1'b1;
      env.memories[port].aw_offered.delete();
      push_out(addr, set, set_index, bank, 500);
      waited = 0;
      while (!env.memories[port].aw_offered.exists(
          addr
      )) begin
        env.wait_cycles(1);
        waited++;
        if (waited > 20000) tb_fail($sformatf("write-back of line %h never offered", addr));
      end
      reads = env.memories[port].read_count.exists(addr) ? env.memories[port].read_count[addr] : 0;
      op = agent(2).load(addr);
      env.wait_op(op);
      expect_true((env.memories[port].read_count.exists(addr
                  ) ? env.memories[port].read_count[addr] : 0) == reads, $sformatf(
                  "line %h was read from memory while its write-back was held", addr));
      tb_note($sformatf(
              "line %h served from %s while its write-back was held",
              addr,
              tb_served_name(
                  op.last_request().served
              )
              ));
      env.memories[port].hold_writes = 1'b0;
      env.wait_idle();
      do_evict(2, addr, op);

      // write waiting for its B response
      env.memories[port].hold_responses = 1'b1;
      push_out(addr, set, set_index, bank, 5000);
      waited = 0;
      while (!env.memories[port].waiting_response(
          addr
      )) begin
        env.wait_cycles(1);
        waited++;
        if (waited > 20000) tb_fail($sformatf("write-back of line %h never issued", addr));
      end
      op = agent(2).load(addr);
      env.wait_cycles(500);
      released = tb_cycle;
      env.memories[port].hold_responses = 1'b0;
      env.wait_op(op);
      expect_true(op.last_request().done_cycle > released, $sformatf(
                  "line %h was served while its write waited for B", addr));
      env.wait_idle();
      do_evict(2, addr, op);
    end
    env.drain();
    env.read_back();
  endtask
endclass

// A core's request and another core's store to the same line start a swept number of cycles
// apart, so that the first answer to the request can reach its adapter in the cycle in which the
// snoop of the store is ordered (design review row P8). The reading core first sends a burst of
// loads that hit hub lines, whose answers queue at its mesh port ahead of the answer to its
// request while the snoop travels on its own class. The rounds take the chosen pairs of request
// kinds at every delay, with the line in the hub, in either core's yard, in a third yard or in
// memory. The snoop units of the core ports count that cycle, and the test fails when no round
// reached it.
class tb_test_snoop_answer extends tb_test;
  localparam int unsigned KINDS = 4;
  localparam int unsigned PLACES = 5;
  localparam int unsigned READER = 0;
  localparam int unsigned WRITER = 1;
  localparam int unsigned HELPER = 2;

  function new(tb_env env);
    super.new(env);
  endfunction

  function int unsigned meets_seen();
    int unsigned total = 0;
    for (int core = 0; core < cfg.num_cores; core++) total += env.ctrl.snoop_meets[core];
    return total;
  endfunction

  function string kind_name(int unsigned kind);
    case (kind)
      0: return "ReadShared against ReadUnique";
      1: return "Upgrade against ReadUnique";
      2: return "ReadUnique against ReadUnique";
      default: return "ReadShared against Upgrade";
    endcase
  endfunction

  function int unsigned place_bank(int unsigned place);
    case (place)
      0: return cfg.num_cores;
      1: return READER;
      2: return WRITER;
      default: return HELPER;
    endcase
  endfunction

  // one round: the burst and the request of the reader, and the writer's store offset cycles
  // after the request is queued (before it when negative)
  task run_round(int unsigned index, int unsigned kind, int unsigned place, int offset,
             tb_addr_t burst[$], ref int unsigned reached);
    int unsigned meets_before;
    tb_addr_t addr;
    tb_op setup;
    tb_op request;
    tb_op store;
    tb_prefer_e store_prefer;
    addr = fresh_line(place_bank(place));
    if (place != 4) make_resident(addr, HELPER);

    // an Upgrade needs the line in S, and the helper keeps it from being granted E
    if (kind == 1) begin
      do_load(READER, addr, setup);
      do_load(HELPER, addr, setup);
    end
    if (kind == 3) begin
      do_load(WRITER, addr, setup);
      do_load(HELPER, addr, setup);
    end

    meets_before = meets_seen();
    store_prefer = kind == 3 ? TB_PREFER_UPGRADE : TB_PREFER_READ_UNIQUE;
    foreach (burst[line]) void'(agent(READER).load(burst[line]));
    if (offset < 0) begin
      store = agent(WRITER).store(addr, store_prefer);
      env.wait_cycles(-offset);
    end
    case (kind)
      0, 3: request = agent(READER).load(addr);
      1: request = agent(READER).store(addr, TB_PREFER_UPGRADE);
      default: request = agent(READER).store(addr, TB_PREFER_READ_UNIQUE);
    endcase
    if (offset >= 0) begin
      env.wait_cycles(offset);
      store = agent(WRITER).store(addr, store_prefer);
    end
    env.wait_op(request);
    env.wait_op(store);
    env.wait_idle();

    // Both stores are retried until they complete in M, and the one that completes last keeps
    // the line. A read leaves the store's core in M or both cores below M.
    expect_true(store.last_request().grant == MESI_M, $sformatf(
                "round %0d: the store of core %0d completed in %s", index, WRITER,
                tb_mesi_name(store.last_request().grant)));
    if (kind == 1 || kind == 2) begin
      int unsigned last;
      int unsigned other;
      last = request.last_request().done_cycle > store.last_request().done_cycle ? READER :
          WRITER;
      other = last == READER ? WRITER : READER;
      expect_true(request.last_request().grant == MESI_M, $sformatf(
                  "round %0d: the store of core %0d completed in %s", index, READER,
                  tb_mesi_name(request.last_request().grant)));
      expect_true(agent(last).state(addr) == MESI_M && agent(other).state(addr) == MESI_I,
                  $sformatf("round %0d: core %0d completed last, cores %0d and %0d hold %s and %s",
                            index, last, READER, WRITER,
                            tb_mesi_name(agent(READER).state(addr)),
                            tb_mesi_name(agent(WRITER).state(addr))));
    end else begin
      expect_true(agent(WRITER).state(addr) != MESI_M || agent(READER).state(addr) == MESI_I,
                  $sformatf("round %0d: core %0d holds the line in %s beside the writer", index,
                            READER, tb_mesi_name(agent(READER).state(addr))));
    end
    if (meets_seen() != meets_before) begin
      reached += meets_seen() - meets_before;
      tb_note($sformatf(
              "round %0d: %s, line %h in bank %0d, store queued %0d cycles after the request, requests presented %0d cycles apart, answer met the snoop %0d times",
              index, kind_name(kind), addr, place_bank(place), offset,
              longint'(store.requests[0].present_cycle) -
              longint'(request.requests[0].present_cycle), meets_seen() - meets_before));
    end
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
  endtask

  task body();
    int unsigned span;
    int unsigned lead;
    int unsigned kinds;
    int unsigned places;
    int unsigned rounds_hit;
    int unsigned rounds;
    int unsigned total;
    tb_addr_t burst[$];
    span = length_arg("span", 24);
    lead = length_arg("lead", 4);
    kinds = length_arg("kinds", 'hf);
    places = length_arg("places", 'h1f);
    if (!$test$plusargs("migration")) disable_migration();
    for (int unsigned line = 0; line < length_arg("burst", 8); line++) begin
      burst.push_back(fresh_line(cfg.num_cores));
      make_resident(burst[$], HELPER);
    end
    rounds = 0;
    rounds_hit = 0;
    total = 0;
    for (int unsigned place = 0; place < PLACES; place++) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        if (!places[place] || !kinds[kind]) continue;
        for (int unsigned step = 0; step < span; step++) begin
          int unsigned reached = 0;
          run_round(rounds, kind, place, int'(step) - int'(lead), burst, reached);
          if (reached != 0) rounds_hit++;
          total += reached;
          rounds++;
        end
      end
    end
    tb_note($sformatf("snoop met the first answer in %0d of %0d rounds, %0d times in all",
                      rounds_hit, rounds, total));
    expect_at_end(total != 0,
                  "no round reached the cycle in which a snoop meets the first answer");
    env.read_back();
  endtask
endclass
