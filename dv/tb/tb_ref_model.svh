typedef struct {
  longint unsigned cycle;
  tb_line_t value;
} tb_version_t;

class tb_ref_model;
  tb_config cfg;
  tb_geometry geometry;
  tb_memory memory;

  // current value of every line touched since the last reset, and its recent versions
  tb_line_t shadow[tb_addr_t];
  tb_version_t history[tb_addr_t][$];
  int unsigned history_depth = 64;

  // lines that a reported data error or an AXI read error may poison
  bit poison_allowed[tb_addr_t];
  // lines whose write-back failed on AXI and whose next refill brings the old memory data
  bit write_lost[tb_addr_t];
  // Lines whose way a bank reported in tag parity error, until their next AXI read or write. A
  // parity eviction writes such a line only when the L2 copy is dirty.
  bit parity_evicting[tb_addr_t];
  // lines whose data an L1 returned or may still return since their last fill or write-back
  bit l1_returned[tb_addr_t];
  // cycle of the last grant of E or M by line
  longint unsigned grant_cycle[tb_addr_t];
  // cycle of a reported uncorrectable error, by line, until the line is written or filled again
  longint unsigned uncorrectable_at[tb_addr_t];
  // memory value of a line whose cached copy became poisoned, until the line is written back
  tb_line_t before_poison[tb_addr_t];
  // lines filled poisoned by an AXI read error and not written since, never written back
  bit clean_error_fill[tb_addr_t];
  bit touched[tb_addr_t];

  // L1 holders per line, checked at the end of each cycle
  bit [MAX_CORES-1:0] holders_s[tb_addr_t];
  bit [MAX_CORES-1:0] holders_e[tb_addr_t];
  bit [MAX_CORES-1:0] holders_m[tb_addr_t];
  bit changed[tb_addr_t];
  // lines whose holders changed, taken by the copy check at the end of the cycle
  bit holders_moved[tb_addr_t];

  longint unsigned data_checks;
  longint unsigned poison_seen;
  longint unsigned stores;
  longint unsigned refills_after_poison;

  function new(tb_config cfg, tb_geometry geometry, tb_memory memory);
    this.cfg = cfg;
    this.geometry = geometry;
    this.memory = memory;
  endfunction

  function bit may_poison(tb_addr_t addr);
    return poison_allowed.exists(addr);
  endfunction

  function tb_line_t current(tb_addr_t addr);
    if (shadow.exists(addr)) return shadow[addr];
    return memory.read(addr);
  endfunction

  local function void open_line(tb_addr_t addr);
    tb_version_t version;
    if (shadow.exists(addr)) return;
    shadow[addr]  = memory.read(addr);
    version.cycle = 0;
    version.value = shadow[addr];
    history[addr].push_back(version);
  endfunction

  local function void set_value(tb_addr_t addr, tb_line_t value);
    tb_version_t version;
    open_line(addr);
    shadow[addr]  = value;
    version.cycle = tb_cycle;
    version.value = value;
    history[addr].push_back(version);
    if (history[addr].size() > history_depth) void'(history[addr].pop_front());
  endfunction

  function void touch(tb_addr_t addr);
    touched[addr] = 1;
    open_line(addr);
  endfunction

  // a store by an L1 that holds the line in M
  function void store(int unsigned core, tb_addr_t addr, int unsigned word, bit [63:0] value);
    tb_line_t line;
    if (!holders_m.exists(addr) || holders_m[addr] != (1 << core)) begin
      tb_fail($sformatf("core %0d stores line %h without holding it alone in M", core, addr));
    end
    line = current(addr);
    line.data[64*word+:64] = value;
    set_value(addr, line);
    dirtied(addr);
    stores++;
  endfunction

  // the line's data comes back from an L1 as written, so the L2 copy becomes dirty
  function void dirtied(tb_addr_t addr);
    clean_error_fill.delete(addr);
    uncorrectable_at.delete(addr);
    l1_returned[addr] = 1'b1;
  endfunction

  // A core was granted the line in E or M. A write-back that left the L2 before then may still be
  // on its way to memory while the core writes a newer value.
  function void write_granted(tb_addr_t addr);
    grant_cycle[addr] = tb_cycle;
  endfunction

  local function string parity_note(tb_addr_t addr);
    if (!parity_evicting.exists(addr)) return "";
    return " (the line's way was reported in tag parity error, and a tag parity error never poisons a line)";
  endfunction

  // a beat seen poisoned for the first time is accepted only where an error was injected
  local function void accept_poison(tb_addr_t addr, tb_line_t seen, string context_text);
    tb_line_t line;
    line = current(addr);
    for (int beat = 0; beat < 2; beat++) begin
      if (seen.poison[beat] && !line.poison[beat]) begin
        if (!may_poison(addr)) begin
          tb_fail($sformatf("%s: beat %0d of line %h poisoned with no data error on the line%s",
                            context_text, beat, addr, parity_note(addr)));
        end
        if (!before_poison.exists(addr)) before_poison[addr] = current(addr);
        line.poison[beat] = 1'b1;
        set_value(addr, line);
        poison_seen++;
      end
    end
  endfunction

  // data delivered to a core with a grant of S, E or M is the current value, and with a grant of
  // I any value the line held since the request was accepted
  function void check_delivery(int unsigned core, tb_addr_t addr, tb_line_t seen, cm_mesi_e grant,
                               longint unsigned accept_cycle, string context_text);
    data_checks++;
    open_line(addr);
    if (uncorrectable_at.exists(addr) && accept_cycle > uncorrectable_at[addr] &&
        seen.poison == 0) begin
      tb_fail($sformatf(
              "%s: core %0d receives line %h clean after a bank reported an uncorrectable error on it at cycle %0d",
              context_text, core, addr, uncorrectable_at[addr]));
    end
    // An older value delivered with grant I leaves the current value alone, also when it carries
    // poison that a refill has since replaced.
    if (grant == MESI_I && held_since(addr, seen, accept_cycle)) return;
    accept_poison(addr, seen, context_text);
    if (grant != MESI_I) begin
      if (!tb_line_match(shadow[addr], seen)) begin
        tb_fail($sformatf(
                "%s: core %0d line %h grant %s data %s expected %s",
                context_text,
                core,
                addr,
                tb_mesi_name(
                    grant
                ),
                tb_line_str(
                    seen
                ),
                tb_line_str(
                    shadow[addr]
                )
                ));
      end
      return;
    end
    if (held_since(addr, seen, accept_cycle)) return;
    tb_fail($sformatf(
            "%s: core %0d line %h grant I data %s matches no value since cycle %0d",
            context_text,
            core,
            addr,
            tb_line_str(
                seen
            ),
            accept_cycle
            ));
  endfunction

  // a value that the line held at some point since the given cycle
  local function bit held_since(tb_addr_t addr, tb_line_t seen, longint unsigned since);
    for (int index = history[addr].size() - 1; index >= 0; index--) begin
      if (tb_line_match(history[addr][index].value, seen)) return 1;
      if (history[addr][index].cycle <= since) break;
    end
    return 0;
  endfunction

  // a valid L1 copy always equals the current value
  function void check_copy(int unsigned core, tb_addr_t addr, tb_line_t copy, string context_text);
    data_checks++;
    if (!tb_line_match(current(addr), copy) || copy.poison != current(addr).poison) begin
      tb_fail($sformatf(
              "%s: core %0d copy of line %h is %s, current %s",
              context_text,
              core,
              addr,
              tb_line_str(
                  copy
              ),
              tb_line_str(
                  current(addr)
              )
              ));
    end
  endfunction

  // an AXI read is issued only while no cache level holds the line, so memory is current. A line
  // whose poisoned copy was dropped clean comes back with the value memory kept.
  function void mem_read(tb_addr_t addr, tb_line_t stored, bit error);
    tb_line_t line;
    if (write_lost.exists(addr)) begin
      set_value(addr, stored);
      write_lost.delete(addr);
    end else if (before_poison.exists(
            addr
        ) && tb_line_match(
            before_poison[addr], stored
        ) && stored.poison == before_poison[addr].poison) begin
      set_value(addr, stored);
      refills_after_poison++;
    end else if (!tb_line_match(
            current(addr), stored
        ) || stored.poison != current(
            addr
        ).poison) begin
      tb_fail($sformatf(
              "AXI read of line %h finds %s in memory, current value %s",
              addr,
              tb_line_str(
                  stored
              ),
              tb_line_str(
                  current(addr)
              )
              ));
    end
    before_poison.delete(addr);
    clean_error_fill.delete(addr);
    uncorrectable_at.delete(addr);
    parity_evicting.delete(addr);
    l1_returned.delete(addr);
    if (error) begin
      poison_allowed[addr] = 1'b1;
      before_poison[addr] = stored;
      clean_error_fill[addr] = 1'b1;
      line = current(addr);
      line.poison = 2'b11;
      set_value(addr, line);
    end
  endfunction

  // newest version of the line that the written value equals, data and poison per beat, once the
  // given beats are poisoned, or -1
  local function int newest_version(tb_addr_t addr, tb_line_t written, bit [1:0] extra_poison);
    for (int index = history[addr].size() - 1; index >= 0; index--) begin
      tb_line_t expected;
      expected = history[addr][index].value;
      expected.poison |= extra_poison;
      if (tb_line_match(expected, written) && written.poison == expected.poison) return index;
    end
    return -1;
  endfunction

  // A write-back carries the value of the line when it left the L2 or was cleaned. That is the
  // current value, or an older one when a core has since been granted the line and written it
  // again. A clean line is never written, whether filled poisoned by a read error or evicted for
  // tag parity, and only a data error poisons a beat.
  function void mem_write(tb_addr_t addr, tb_line_t written);
    tb_line_t line;
    bit [1:0] new_poison;
    int index;
    open_line(addr);
    if (clean_error_fill.exists(addr)) begin
      tb_fail($sformatf(
              "AXI write of line %h, which was filled poisoned by an AXI read error and never written since, so memory already holds it",
              addr));
    end
    if (parity_evicting.exists(addr) && !l1_returned.exists(addr)) begin
      tb_fail($sformatf(
              "AXI write of line %h (poison %b) after a tag parity error in its way, while the line is clean in the L2 and no L1 returned its data, so memory already holds it and the parity eviction must write nothing",
              addr, written.poison));
    end
    new_poison = written.poison & ~current(addr).poison;
    for (int beat = 0; beat < 2; beat++) begin
      if (new_poison[beat] && !may_poison(addr)) begin
        tb_fail($sformatf("AXI write of line %h poisons beat %0d with no data error on the line%s",
                          addr, beat, parity_note(addr)));
      end
    end
    if (new_poison != 0) begin
      line = current(addr);
      line.poison |= new_poison;
      set_value(addr, line);
    end
    index = newest_version(addr, written, new_poison);
    if (index < 0) begin
      tb_fail($sformatf(
              "AXI write of line %h carries %s, a value the line never held (current %s)",
              addr,
              tb_line_str(
                  written
              ),
              tb_line_str(
                  current(addr)
              )
              ));
    end
    if (index != history[addr].size() - 1) begin
      if (!grant_cycle.exists(addr) || grant_cycle[addr] <= history[addr][index].cycle) begin
        tb_fail($sformatf(
                "AXI write of line %h carries %s, its value of cycle %0d, but the line holds %s since cycle %0d and no core was granted it in E or M since the older value",
                addr,
                tb_line_str(
                    written
                ),
                history[addr][index].cycle,
                tb_line_str(
                    current(addr)
                ),
                history[addr][index+1].cycle
                ));
      end
    end else if (!grant_cycle.exists(addr) || grant_cycle[addr] <= history[addr][index].cycle) begin
      l1_returned.delete(addr);
    end
    before_poison.delete(addr);
    clean_error_fill.delete(addr);
    parity_evicting.delete(addr);
  endfunction

  function void write_result(tb_addr_t addr, bit okay);
    if (okay) write_lost.delete(addr);
    else write_lost[addr] = 1'b1;
  endfunction

  // A bank reported a tag parity error in the set of this line's way. Its parity eviction leaves
  // the value and the poison of the line alone.
  function void parity_reported(tb_addr_t addr);
    parity_evicting[addr] = 1'b1;
  endfunction

  // A bank returned a beat of the line poisoned. A request accepted later must see the poison
  // until an L1 returns the line's data or the line is filled again.
  function void uncorrectable_reported(tb_addr_t addr);
    poison_allowed[addr] = 1'b1;
    uncorrectable_at[addr] = tb_cycle;
  endfunction

  function void l1_state(int unsigned core, tb_addr_t addr, cm_mesi_e state);
    bit [MAX_CORES-1:0] bit_mask;
    bit_mask = MAX_CORES'(1) << core;
    if (!holders_s.exists(addr)) begin
      holders_s[addr] = '0;
      holders_e[addr] = '0;
      holders_m[addr] = '0;
    end
    holders_s[addr] &= ~bit_mask;
    holders_e[addr] &= ~bit_mask;
    holders_m[addr] &= ~bit_mask;
    case (state)
      MESI_S:  holders_s[addr] |= bit_mask;
      MESI_E:  holders_e[addr] |= bit_mask;
      MESI_M:  holders_m[addr] |= bit_mask;
      default: ;
    endcase
    changed[addr] = 1'b1;
    holders_moved[addr] = 1'b1;
  endfunction

  // single writer or many readers
  function void end_of_cycle();
    foreach (changed[addr]) begin
      bit [MAX_CORES-1:0] owners;
      owners = holders_e[addr] | holders_m[addr];
      if (!$onehot0(owners) || (owners != 0 && holders_s[addr] != 0)) begin
        tb_fail($sformatf(
                "line %h held in S by %b, in E by %b and in M by %b",
                addr,
                holders_s[addr],
                holders_e[addr],
                holders_m[addr]
                ));
      end
    end
    changed.delete();
  endfunction

  function bit [MAX_CORES-1:0] holders(tb_addr_t addr);
    if (!holders_s.exists(addr)) return '0;
    return holders_s[addr] | holders_e[addr] | holders_m[addr];
  endfunction

  // the block loses its contents, and the value of every line restarts from memory
  function void reset();
    shadow.delete();
    history.delete();
    write_lost.delete();
    before_poison.delete();
    clean_error_fill.delete();
    uncorrectable_at.delete();
    poison_allowed.delete();
    parity_evicting.delete();
    l1_returned.delete();
    grant_cycle.delete();
    holders_s.delete();
    holders_e.delete();
    holders_m.delete();
    changed.delete();
    holders_moved.delete();
  endfunction
endclass
