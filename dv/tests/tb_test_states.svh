// every request type against every state at the requester and at the other cores, with the line
// in the requester's yard, in the hub, in a far yard and in memory
class tb_test_states extends tb_test;
  int unsigned cases;

  function new(tb_env env);
    super.new(env);
  endfunction

  // requester core 0, other holders cores 1 and 2
  task prepare(tb_addr_t addr, cm_mesi_e own, cm_mesi_e others);
    tb_op op;
    case (others)
      MESI_S: begin
        do_load(1, addr, op);
        do_load(2, addr, op);
      end
      MESI_E:  do_load(1, addr, op);
      MESI_M:  do_store(1, addr, op);
      default: ;
    endcase
    case (own)
      MESI_S: begin
        do_load(0, addr, op);
        if (others == MESI_I) begin
          do_load(3, addr, op);
          do_evict(3, addr, op);
        end
      end
      MESI_E:  do_load(0, addr, op);
      MESI_M:  do_store(0, addr, op);
      default: ;
    endcase
    expect_true(agent(0).state(addr) == own, $sformatf(
                "setup of line %h leaves core 0 in %s", addr, tb_mesi_name(agent(0).state(addr))));
  endtask

  task check_case(cm_req_e req, cm_mesi_e own, cm_mesi_e others, int unsigned bank, bit in_memory);
    tb_addr_t addr;
    tb_op op;
    tb_request request;
    cm_mesi_e grant;
    bit has_data;
    cm_served_e served;
    string text;
    addr = fresh_line(bank);
    if (!in_memory) make_resident(addr, 3);
    prepare(addr, own, others);
    text = $sformatf(
        "%s from %s with others in %s, static bank %0d%s",
        tb_req_name(
            req
        ),
        tb_mesi_name(
            own
        ),
        tb_mesi_name(
            others
        ),
        bank,
        in_memory ? " in memory" : ""
    );
    case (req)
      REQ_READ_SHARED: do_load(0, addr, op);
      REQ_READ_UNIQUE: do_store(0, addr, op, TB_PREFER_READ_UNIQUE);
      REQ_UPGRADE: do_store(0, addr, op, TB_PREFER_UPGRADE);
      REQ_WRITEBACK: do_evict(0, addr, op, TB_PREFER_WRITEBACK);
      default: do_evict(0, addr, op, TB_PREFER_EVICT);
    endcase
    expect_true(op.requests.size() == 1, $sformatf("%s sent %0d requests", text, op.requests.size()
                ));
    request = op.requests[0];
    expect_true(request.op == req, $sformatf("%s sent a %s", text, tb_req_name(request.op)));
    has_data = 1'b1;
    case (req)
      REQ_READ_SHARED: grant = others == MESI_I ? MESI_E : MESI_S;
      REQ_READ_UNIQUE: grant = MESI_M;
      REQ_UPGRADE: begin
        grant = MESI_M;
        has_data = 1'b0;
      end
      default: begin
        grant = MESI_I;
        has_data = 1'b0;
      end
    endcase
    served = in_memory ? SERVED_MEMORY : served_from(bank, 0);
    if (request.grant != grant || request.has_data != has_data || request.served != served) begin
      tb_fail($sformatf(
              "%s: grant %s data %b served %s, expected grant %s data %b served %s",
              text,
              tb_mesi_name(
                  request.grant
              ),
              request.has_data,
              tb_served_name(
                  request.served
              ),
              tb_mesi_name(
                  grant
              ),
              has_data,
              tb_served_name(
                  served
              )
              ));
    end

    // the other holders after the request
    for (int core = 1; core <= 2; core++) begin
      cm_mesi_e expected;
      expected = MESI_I;
      if (others == MESI_S && (core == 2 || core == 1)) expected = MESI_S;
      if ((others == MESI_E || others == MESI_M) && core == 1) expected = MESI_S;
      if (req == REQ_READ_UNIQUE || req == REQ_UPGRADE) expected = MESI_I;
      if (req == REQ_WRITEBACK || req == REQ_EVICT) begin
        expected = (others == MESI_S) ? MESI_S : MESI_I;
      end
      if (agent(core).state(addr) != expected) begin
        tb_fail($sformatf(
                "%s: core %0d ends in %s, expected %s",
                text,
                core,
                tb_mesi_name(
                    agent(core).state(addr)
                ),
                tb_mesi_name(
                    expected
                )
                ));
      end
    end
    cases++;

    // leave nothing behind for the next case
    for (int core = 0; core <= 3; core++) begin
      if (agent(core).state(addr) != MESI_I) do_evict(core, addr, op);
    end
  endtask

  task body();
    int unsigned banks[3];
    disable_migration();
    banks[0] = 0;
    banks[1] = cfg.num_cores;
    banks[2] = 3;
    foreach (banks[index]) begin
      int unsigned bank;
      bank = banks[index];
      check_case(REQ_READ_SHARED, MESI_I, MESI_I, bank, 0);
      check_case(REQ_READ_SHARED, MESI_I, MESI_S, bank, 0);
      check_case(REQ_READ_SHARED, MESI_I, MESI_E, bank, 0);
      check_case(REQ_READ_SHARED, MESI_I, MESI_M, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_I, MESI_I, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_I, MESI_S, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_I, MESI_E, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_I, MESI_M, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_S, MESI_I, bank, 0);
      check_case(REQ_READ_UNIQUE, MESI_S, MESI_S, bank, 0);
      check_case(REQ_UPGRADE, MESI_S, MESI_I, bank, 0);
      check_case(REQ_UPGRADE, MESI_S, MESI_S, bank, 0);
      check_case(REQ_WRITEBACK, MESI_E, MESI_I, bank, 0);
      check_case(REQ_WRITEBACK, MESI_M, MESI_I, bank, 0);
      check_case(REQ_EVICT, MESI_S, MESI_I, bank, 0);
      check_case(REQ_EVICT, MESI_S, MESI_S, bank, 0);
      check_case(REQ_EVICT, MESI_E, MESI_I, bank, 0);
      check_case(REQ_READ_SHARED, MESI_I, MESI_I, bank, 1);
      check_case(REQ_READ_UNIQUE, MESI_I, MESI_I, bank, 1);
    end
    tb_note($sformatf("%0d request and state cases checked", cases));
    env.read_back();
  endtask
endclass
