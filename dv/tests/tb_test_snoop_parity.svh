// The route of design review row P8 through a migration and a parity eviction. A far core's yard
// bank X answers the reader's forwarded ReadShared, the line then moves into the reader's own yard
// bank Z with a tag parity fault armed there, and the reader's near probes to the set find the
// fault. The parity eviction sends OP_INV_ORDERED to the reader over the local path while X's answer
// crosses the mesh behind a burst of far hits from every core to the far core's other yard bank.
// Each round moves the burst against the request, and the arrivals of the answer and of the
// OP_INV_ORDERED at the reader's core port are compared.
class tb_test_snoop_parity extends tb_test;
  localparam int unsigned READER = 0;
  localparam int unsigned PROBES = 12;
  localparam int unsigned PROBE_GAP = 8;
  localparam int unsigned SET = 8;

  int unsigned far_core;
  int unsigned bankset;
  tb_addr_t probes[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.l1_lines = 64;
  endfunction

  function int unsigned meets_seen();
    int unsigned total = 0;
    for (int core = 0; core < cfg.num_cores; core++) total += env.ctrl.snoop_meets[core];
    return total;
  endfunction

  // Thresholds of one and a single token that returns after 200 cycles, so that only the first
  // candidate of a round starts and the next round finds the bucket full.
  task set_migration(bit enable);
    bit [APB_DATA_W-1:0] value;
    value = '0;
    value[MIGRATION_ENABLE] = enable;
    value[MIGRATION_YARD_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    value[MIGRATION_HUB_LSB+:THRESHOLD_W] = THRESHOLD_W'(1);
    reg_write(REG_MIGRATION, value);
    value = '0;
    value[RATE_TOKENS_LSB+:RATE_TOKENS_W] = RATE_TOKENS_W'(1);
    value[RATE_PERIOD_LSB+:RATE_PERIOD_W] = RATE_PERIOD_W'(200);
    reg_write(REG_RATE, value);
  endtask

  function int bank_of(tb_addr_t addr);
    int bank;
    int way;
    tb_copy::locate(addr, bank, way);
    return bank;
  endfunction

  // one round: returns the answer's arrival minus that of OP_INV_ORDERED, or a large value when
  // the round did not take the route
  task run_round(int unsigned index, int offset, int unsigned burst, output longint gap,
                 ref int unsigned reached);
    tb_addr_t line;
    tb_addr_t far_lines[$];
    tb_op request;
    tb_op ops[$];
    int unsigned meets_before;
    int unsigned commits_before;
    string text;
    gap  = 64'sh7fff_ffff;

    // the line in the far core's yard bank, and the burst lines in the far core's yard bank of
    // the other bankset
    line = geometry.find_line(bankset, SET, far_core, 500 + index * 50);
    make_resident(line, far_core);
    for (int unsigned count = 0; count < burst; count++) begin
      far_lines.push_back(geometry.find_line(1 - bankset, 60 + count, far_core, 700 + index * 50));
      make_resident(far_lines[$], far_core);
    end
    if (bank_of(line) != int'(far_core)) begin
      tb_note($sformatf(
              "round %0d: line %h sits in bank %0d, not in the far yard", index, line, bank_of(line)
              ));
      return;
    end

    // the fault lands on the next valid tag written in the reader's yard bank, the Install
    set_migration(1'b1);
    arm_injection(2, 1, READER, bankset);
    meets_before = meets_seen();
    commits_before = env.ctrl.migration_commits;
    env.ctrl.watch_line = line;
    foreach (env.ctrl.watch_answer[core]) begin
      env.ctrl.watch_answer[core]  = 0;
      env.ctrl.watch_ordered[core] = 0;
    end

    request = agent(READER).load(line);
    if (offset < 0) begin
      foreach (far_lines[count]) begin
        ops.push_back(agent((READER + count) % cfg.num_cores).load(far_lines[count]));
      end
      env.wait_cycles(-offset);
    end else begin
      env.wait_cycles(offset);
      foreach (far_lines[count]) begin
        ops.push_back(agent((READER + count) % cfg.num_cores).load(far_lines[count]));
      end
    end

    // Near probes of resident lines of the set, spaced so that one reads the tags soon after the
    // Install. Their answers wait in the reorder buffer behind the request.
    for (int unsigned step = 0; step < PROBES; step++) begin
      ops.push_back(agent(READER).load(probes[step]));
      env.wait_cycles(PROBE_GAP);
    end
    env.wait_op(request);
    wait_ops(ops);
    env.wait_idle();
    set_migration(1'b0);
    env.wait_cycles(64);
    env.wait_idle();

    text = $sformatf("round %0d, burst of %0d at %0d cycles: ", index, burst, offset);
    if (env.ctrl.migration_commits == commits_before) text = {text, "no migration, "};
    if (env.ctrl.watch_ordered[READER] == 0) begin
      text = {text, "no OP_INV_ORDERED"};
    end else begin
      gap = longint'(env.ctrl.watch_answer[READER]) - longint'(env.ctrl.watch_ordered[READER]);
      text = {
        text,
        $sformatf(
            "answer from endpoint %0d at %0d, OP_INV_ORDERED at %0d (%0d)",
            env.ctrl.watch_answer_source[READER],
            env.ctrl.watch_answer[READER],
            env.ctrl.watch_ordered[READER],
            gap
        )
      };
    end
    if (meets_seen() != meets_before) begin
      reached += meets_seen() - meets_before;
      text = {text, ", answer met the ordering"};
    end
    tb_note(text);

    clear_error(ERROR_TAG_PARITY);
    reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
    foreach (env.agents[core]) env.agents[core].evict_all();
    env.wait_idle();
  endtask

  task body();
    int unsigned reached;
    int unsigned rounds;
    int unsigned burst;
    int offset_low;
    int offset_high;
    longint gap;
    longint closest;
    far_core = cfg.num_cores / 2;
    bankset = 0;
    burst = length_arg("burst", 12);
    offset_low = -int'(length_arg("lead", 8));
    offset_high = int'(length_arg("span", 24)) + offset_low;
    set_migration(1'b0);

    // resident lines of the reader's yard bank in the set of the moving lines
    set_lines(probes, bankset, SET, READER, 600, PROBES);
    foreach (probes[probe]) make_resident(probes[probe], READER);
    reached = 0;
    rounds  = 0;
    closest = 64'sh7fff_ffff;
    for (int offset = offset_low; offset < offset_high; offset += 2) begin
      run_round(rounds, offset, burst, gap, reached);
      if (gap < 0 && -gap < closest) closest = -gap;
      if (gap >= 0 && gap < closest) closest = gap;
      rounds++;
    end
    tb_note($sformatf(
            "%0d rounds, answer met the ordering %0d times, closest arrival %0d cycles",
            rounds,
            reached,
            closest
            ));
    expect_at_end(reached != 0,
                  "no round reached the cycle in which a snoop meets the first answer");
    env.read_back();
  endtask
endclass
