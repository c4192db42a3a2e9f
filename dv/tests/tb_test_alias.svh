// with three banksets, lines that differ only in bits [7:6] and above stay distinct
class tb_test_alias extends tb_test;
  function new(tb_env env);
    super.new(env);
    lines_by_static_bank = 0;
  endfunction

  task body();
    tb_addr_t lines[$];
    tb_op stores[$];
    int unsigned set_shift;
    set_shift = geometry.field_bits + geometry.set_bits;
    for (int unsigned tag = 1; tag <= 96; tag++) begin
      for (int unsigned low = 0; low < 4; low++) begin
        lines.push_back((tb_addr_t'(tag) << set_shift) | tb_addr_t'(low));
      end
    end
    foreach (lines[index]) stores.push_back(agent(index % cfg.num_cores).store(lines[index]));
    env.wait_idle();
    env.drain();
    foreach (lines[index]) begin
      tb_op load;
      bit   found;
      load = agent((index + 3) % cfg.num_cores).load(lines[index]);
      env.wait_op(load);
      found = 0;
      for (int word = 0; word < 8; word++) begin
        if (load.value.data[64*word+:64] == stores[index].stored) found = 1;
      end
      expect_true(found, $sformatf(
                  "line %h (bankset %0d set %0d) does not hold its own store %h",
                  lines[index],
                  geometry.bankset(
                      lines[index]
                  ),
                  geometry.set_index(
                      lines[index]
                  ),
                  stores[index].stored
                  ));
      void'(agent((index + 3) % cfg.num_cores).evict(lines[index]));
    end
    env.wait_idle();
    tb_note($sformatf("%0d aliasing lines written and read back", lines.size()));
  endtask
endclass
