// random loads, stores and evictions over a pool mixing shared, private and conflicting lines
class tb_test_random extends tb_test;
  int unsigned cycles = 20000;
  int unsigned shared_lines = 16;
  int unsigned private_lines = 24;
  int unsigned conflict_lines = 24;
  int unsigned wide_lines = 0;
  bit migration = 1;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned value;
    if ($value$plusargs("cycles=%d", value)) cycles = value;
    if ($value$plusargs("shared=%d", value)) shared_lines = value;
    if ($value$plusargs("private=%d", value)) private_lines = value;
    if ($value$plusargs("conflict=%d", value)) conflict_lines = value;
    if ($value$plusargs("wide=%d", value)) wide_lines = value;
    if ($value$plusargs("l1_lines=%d", value)) cfg.l1_lines = value;
    if ($value$plusargs("issue=%d", value)) cfg.issue_percent = value;
    if ($value$plusargs("read_errors=%d", value)) cfg.read_error_permille = value;
    if ($value$plusargs("write_errors=%d", value)) cfg.write_error_permille = value;
    if ($value$plusargs("latency_max=%d", value)) cfg.mem_latency_max = value;
    if ($value$plusargs("migration=%d", value)) migration = value != 0;
    if ($test$plusargs("backpressure")) cfg.backpressure();
  endfunction

  // lines that share one set of one bank, so that fills choose valid victims
  function void conflict_pool(ref tb_addr_t pool[$], input int unsigned count);
    int unsigned set;
    int unsigned set_index;
    int unsigned bank;
    int unsigned start;
    tb_rng rng;
    rng = new(cfg.seed, 64'h300);
    set = rng.range(0, cfg.num_banksets - 1);
    set_index = rng.range(0, cfg.bank_kb - 1);
    bank = rng.range(0, cfg.num_cores);
    start = rng.range(1, 1000);
    for (int unsigned index = 0; index < count; index++) begin
      tb_addr_t addr;
      addr = geometry.find_line(set, set_index, bank, start);
      pool.push_back(addr);
      start = int'(geometry.tag(addr) >> ((cfg.num_banksets == 3) ? 2 : 0)) + 1;
    end
  endfunction

  task body();
    tb_addr_t shared[$];
    tb_addr_t conflict[$];
    tb_rng rng;
    rng = new(cfg.seed, 64'h301);
    if (!migration) disable_migration();
    fill_pool(shared, 34'h0_0100_0000 + tb_addr_t'(rng.range(0, 1 << 20)), shared_lines);
    conflict_pool(conflict, conflict_lines);
    foreach (env.agents[core]) begin
      tb_addr_t base;
      base = 34'h1_0000_0000 + (tb_addr_t'(core) << 24) + tb_addr_t'(rng.range(0, 1 << 16));
      env.agents[core].pool = shared;
      foreach (conflict[index]) env.agents[core].pool.push_back(conflict[index]);
      fill_pool(env.agents[core].pool, base, private_lines);
      fill_pool(env.agents[core].pool, 34'h2_0000_0000 + tb_addr_t'(rng.range(0, 1 << 20)),
                wide_lines, 7);
    end
    env.random_traffic(1);
    env.wait_cycles(cycles);
    env.drain();
    env.read_back();
  endtask
endclass
