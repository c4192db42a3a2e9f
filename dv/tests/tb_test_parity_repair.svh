// an empty way left in tag parity error by an invalidation is repaired and filled again
class tb_test_parity_repair extends tb_test_maint_base;
  function new(tb_env env);
    super.new(env);
  endfunction

  task body();
    tb_addr_t lines[$];
    tb_op op;
    bit valid;
    int unsigned count_start;
    int unsigned count_end;
    tb_addr_t logged;
    longint unsigned reads[$];
    int unsigned bankset;
    int unsigned bank;
    disable_migration();
    enable_done_interrupt();
    bankset = 1 % cfg.num_banksets;
    bank = 1;
    set_lines(lines, bankset, 21, bank, 500, WAYS + 1);

    // the invalidation of a resident line leaves its way empty with a flipped parity bit
    make_resident(lines[0], 2);
    arm_injection(int'(INJECT_TAG_EMPTY), 0, bank, bankset);
    set_address(lines[0]);
    run_operation(MAINT_INVALIDATE, MAINT_TARGET_ADDRESS);
    read_error(ERROR_TAG_PARITY, valid, count_start, logged);

    // sixteen new lines of the set, then each read again without a memory read
    for (int index = 1; index <= WAYS; index++) begin
      do_load(index % cfg.num_cores, lines[index], op);
      do_evict(index % cfg.num_cores, lines[index], op);
    end
    for (int index = 1; index <= WAYS; index++) reads.push_back(reads_of(lines[index]));
    for (int index = 1; index <= WAYS; index++) begin
      do_load(0, lines[index], op);
      expect_true(reads_of(lines[index]) == reads[index-1], $sformatf(
                  "line %0d of the refilled set was read from memory again", index));
      do_evict(0, lines[index], op);
    end

    read_error(ERROR_TAG_PARITY, valid, count_end, logged);
    expect_true(valid && count_end == count_start + 1, $sformatf(
                "tag parity on an empty way logged %0d times", count_end - count_start));
    env.read_back();
  endtask
endclass
