// backing store shared by both memory ports and the reference model
class tb_memory;
  tb_line_t lines[tb_addr_t];

  function tb_line_t read(tb_addr_t addr);
    if (lines.exists(addr)) return lines[addr];
    return tb_initial_line(addr);
  endfunction

  function void write(tb_addr_t addr, tb_line_t line);
    lines[addr] = line;
  endfunction
endclass
