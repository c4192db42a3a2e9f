// Maintenance by set and way, and a full flush, while a migration of a line with the same set
// index is in flight. Core 1 reads a dirty line of core 0's yard, which then swaps into core 1's
// full yard set. The operation names a way of core 1's yard that the swap does not take, the way
// of the moving line, or every line (a flush). An operation by way that reaches the locator after
// the migration started must complete only after the commit or cancellation, an operation that
// names the moving line cancels it before the commit, and neither other kind cancels it. At least
// one operation by way must reach a way whose Install, Release or Unlock is not yet answered.
class tb_test_maint_migration extends tb_test_migration_top_base;
  localparam int unsigned ROUNDS = 18;
  localparam int unsigned LINE_LIMIT = 6000;
  localparam int unsigned FLUSH_LIMIT = 400000;

  typedef enum int unsigned {
    KIND_OTHER_WAY,
    KIND_MOVING_WAY,
    KIND_FLUSH
  } kind_e;

  function new(tb_env env);
    super.new(env);
  endfunction

  task start_way(int unsigned op, int unsigned bankset, int unsigned bank, int unsigned set_index,
                 int unsigned way);
    reg_write(REG_MAINT_WAY,
              (32'(bankset) << MAINT_WAY_BANKSET_LSB) |
              (32'(bank) << MAINT_WAY_BANK_LSB) | (32'(way) << MAINT_WAY_WAY_LSB) |
              (32'(set_index) << MAINT_WAY_SET_LSB));
    reg_write(
        REG_MAINT_CMD,
        (32'h1 << MAINT_CMD_START) | (32'(MAINT_TARGET_WAY) << MAINT_CMD_TARGET_LSB) | 32'(op));
  endtask

  task start_flush(int unsigned op);
    reg_write(
        REG_MAINT_CMD,
        (32'h1 << MAINT_CMD_START) | (32'(MAINT_TARGET_FLUSH) << MAINT_CMD_TARGET_LSB) | 32'(op));
  endtask

  // the migration counts when DONE is seen, then DONE is cleared
  task wait_done(int unsigned limit, output int unsigned commits, output int unsigned cancels);
    bit [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    forever begin
      commits = env.ctrl.migration_commits;
      cancels = env.ctrl.migration_cancels;
      reg_read(REG_MAINT_STATUS, status);
      if (status[MAINT_STATUS_DONE]) break;
      waited++;
      if (waited > limit)
        tb_fail($sformatf("maintenance operation not done after %0d polls", limit));
    end
    reg_write(REG_MAINT_STATUS, 32'h1 << MAINT_STATUS_DONE);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
  endtask

  task body();
    int unsigned rounds;
    int unsigned flush_rounds;
    // a flush of the default build walks 36,864 ways per locator, so it runs only once there
    rounds = (cfg.bank_kb > 32) ? ROUNDS / 2 : ROUNDS;
    flush_rounds = (cfg.bank_kb > 32) ? 1 : ROUNDS;
    window("maint_way.waits_for_migration");
    window("maint_way.cancels_migration");
    window("flush.waits_for_migration");
    window("maint_way.follows_migration_command");
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_addr_t line;
      tb_addr_t yard_lines[$];
      tb_addr_t victim;
      tb_addr_t kept;
      tb_op op;
      tb_op reader;
      kind_e kind;
      int unsigned maint_op;
      int unsigned bankset;
      int unsigned set_index;
      int unsigned source_way;
      int unsigned delay;
      int unsigned starts;
      int unsigned commits;
      int unsigned cancels;
      int unsigned done_commits;
      int unsigned done_cancels;
      int unsigned behind;
      bit started_before;
      bit in_flight_at_issue;
      bit ended_before_done;
      kind = kind_e'(round % 3);
      if (kind == KIND_FLUSH && round / 3 >= flush_rounds) kind = KIND_OTHER_WAY;
      maint_op = (round % 2 == 0) ? MAINT_CLEAN : MAINT_CLEAN_INVALIDATE;
      delay = (round / 3) * 6;
      // the one flush of the default build must start behind a migration that has started
      if (kind == KIND_FLUSH && flush_rounds == 1) delay = 6;
      bankset = round % cfg.num_banksets;
      set_index = (7 + round * 3) % cfg.bank_kb;

      // core 1's yard set full of clean lines, the last one dirty, and a dirty line in core 0's
      // yard with the same set index
      set_migration(0);
      line = geometry.find_line(bankset, set_index, 0, 60000 + round * 40);
      set_lines(yard_lines, bankset, set_index, 1, 61000 + round * 40, WAYS);
      make_lines_resident(yard_lines, 1);
      kept = yard_lines[WAYS-1];
      do_store(1, kept, op);
      do_evict(1, kept, op, TB_PREFER_WRITEBACK);
      do_store(0, line, op);
      do_evict(0, line, op, TB_PREFER_WRITEBACK);
      settle($sformatf("maint migration round %0d setup", round));
      victim = expected_victim(yard_lines);
      source_way = way_of(line);
      expect_true(victim != kept, "the most recently used line is the pseudo-LRU victim");

      set_migration(1);
      starts  = env.ctrl.migration_starts;
      commits = env.ctrl.migration_commits;
      cancels = env.ctrl.migration_cancels;
      behind  = env.ctrl.migration_commands_behind;
      reader  = agent(1).load(line);
      env.wait_op(reader);
      env.wait_cycles(delay);
      started_before = env.ctrl.migration_starts != starts;
      case (kind)
        KIND_OTHER_WAY:  start_way(maint_op, bankset, 1, set_index, way_of(kept));
        KIND_MOVING_WAY: start_way(maint_op, bankset, 0, set_index, source_way);
        default:         start_flush(maint_op);
      endcase
      in_flight_at_issue = started_before &&
          env.ctrl.migration_commits + env.ctrl.migration_cancels == commits + cancels;
      wait_done(kind == KIND_FLUSH ? FLUSH_LIMIT : LINE_LIMIT, done_commits, done_cancels);
      ended_before_done = done_commits + done_cancels != commits + cancels;

      if (started_before) begin
        expect_true(ended_before_done, $sformatf(
                    "round %0d: DONE of kind %0d before the migration in flight ended", round, kind
                    ));
      end
      if (kind != KIND_MOVING_WAY) begin
        expect_true(done_cancels == cancels, $sformatf(
                    "round %0d: an operation that does not name the moving line cancelled it", round
                    ));
      end

      // the moving line leaves the source way only by the commit
      if (kind == KIND_MOVING_WAY && done_cancels != cancels) begin
        expect_true(done_commits == commits, $sformatf(
                    "round %0d: migration both cancelled and committed", round));
        expect_memory_current(line, $sformatf("round %0d: cleaned moving line", round));
      end
      if (kind == KIND_OTHER_WAY) begin
        expect_memory_current(kept, $sformatf("round %0d: cleaned way of the yard", round));
      end

      settle($sformatf("maint migration round %0d", round));
      if (kind == KIND_FLUSH) begin
        foreach (env.ref_model.touched[addr]) begin
          expect_memory_current(addr, $sformatf("round %0d: flush", round));
        end
      end

      if (in_flight_at_issue && kind == KIND_OTHER_WAY) reach("maint_way.waits_for_migration");
      if (kind == KIND_MOVING_WAY && done_cancels != cancels) reach("maint_way.cancels_migration");
      if (in_flight_at_issue && kind == KIND_FLUSH) reach("flush.waits_for_migration");
      if (env.ctrl.migration_commands_behind != behind)
        reach("maint_way.follows_migration_command");
      tb_note($sformatf(
              "maint migration round %0d: kind %0d op %0d delay %0d, in flight at issue %0d, %0d committed, %0d cancelled, %0d behind an unanswered Install, Release or Unlock, line in bank %0d",
              round,
              kind,
              maint_op,
              delay,
              in_flight_at_issue,
              env.ctrl.migration_commits - commits,
              env.ctrl.migration_cancels - cancels,
              env.ctrl.migration_commands_behind - behind,
              bank_of(
                  line
              )
              ));

      // every line read back once more by a core that did not touch it
      foreach (yard_lines[index]) do_load(2, yard_lines[index], op);
      do_load(2, line, op);
      env.drain();
      foreach (yard_lines[index]) do_evict(2, yard_lines[index], op);
      do_evict(2, line, op);
      foreach (env.agents[core]) env.agents[core].evict_all();
      env.drain();
    end
    set_migration(0);
    report_windows();
    env.read_back();
    settle("end");
  endtask
endclass
