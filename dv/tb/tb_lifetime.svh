// miss register lifetimes, stamped by tb_lifetime_probe from the locators, the memory interfaces
// and the AXI ports
class tb_lifetime;
  typedef enum int {
    STAMP_ALLOC,
    STAMP_ISSUE,
    STAMP_INTAKE,
    STAMP_AR,
    STAMP_R_LAST,
    STAMP_FILL_SENT,
    STAMP_VICTIM_DONE,
    STAMP_FREE,
    STAMP_REUSE,
    STAMPS
  } stamp_e;

  typedef longint unsigned stamps_t[STAMPS];

  static bit enabled;
  static longint unsigned window_start;
  static longint unsigned window_end;
  static stamps_t open_entry[MAX_BANKSETS][MAX_MSHRS];
  static bit open_valid[MAX_BANKSETS][MAX_MSHRS];
  static int unsigned entry_of_line[tb_addr_t];
  static tb_addr_t ar_line[MEM_PORTS][1 << AXI_ID_W];
  static stamps_t closed[$];
  static int unsigned victims;

  // occupancy of the locators, sampled every cycle of the window
  static longint unsigned sampled_cycles;
  static longint unsigned registers_in_use;
  static longint unsigned registers_unissued;
  static longint unsigned misses_waiting;
  static longint unsigned free_while_waiting;
  static longint unsigned conflict_entries;
  static longint unsigned input_entries;
  static longint unsigned unissued_for[5];

  static function int unsigned key(int unsigned bankset, int unsigned mshr);
    return bankset * MAX_MSHRS + mshr;
  endfunction

  static function void stamp(int unsigned bankset, int unsigned mshr, stamp_e which);
    if (open_valid[bankset][mshr] && open_entry[bankset][mshr][which] == 0) begin
      open_entry[bankset][mshr][which] = tb_cycle;
    end
  endfunction

  static function void stamp_line(tb_addr_t line, stamp_e which);
    if (entry_of_line.exists(line)) begin
      stamp(entry_of_line[line] / MAX_MSHRS, entry_of_line[line] % MAX_MSHRS, which);
    end
  endfunction

  // a new miss in a register that was freed closes the previous lifetime at its reuse
  static function void alloc(int unsigned bankset, int unsigned mshr, tb_addr_t line);
    if (!enabled) return;
    if (open_valid[bankset][mshr]) begin
      open_entry[bankset][mshr][STAMP_REUSE] = tb_cycle;
      if (open_entry[bankset][mshr][STAMP_ALLOC] >= window_start &&
          open_entry[bankset][mshr][STAMP_ALLOC] < window_end) begin
        closed.push_back(open_entry[bankset][mshr]);
      end
    end
    open_entry[bankset][mshr] = '{default: 0};
    open_entry[bankset][mshr][STAMP_ALLOC] = tb_cycle;
    open_valid[bankset][mshr] = 1'b1;
    entry_of_line[line] = key(bankset, mshr);
  endfunction

  static function void issue(int unsigned bankset, int unsigned mshr);
    if (enabled) stamp(bankset, mshr, STAMP_ISSUE);
  endfunction

  static function void intake(int unsigned bankset, int unsigned mshr);
    if (enabled) stamp(bankset, mshr, STAMP_INTAKE);
  endfunction

  static function void address(int unsigned port, int unsigned id, tb_addr_t line);
    if (!enabled) return;
    ar_line[port][id] = line;
    stamp_line(line, STAMP_AR);
  endfunction

  static function void read_last(int unsigned port, int unsigned id);
    if (enabled) stamp_line(ar_line[port][id], STAMP_R_LAST);
  endfunction

  static function void fill_sent(int unsigned bankset, int unsigned mshr);
    if (enabled) stamp(bankset, mshr, STAMP_FILL_SENT);
  endfunction

  static function void victim(bit valid_line);
    if (enabled && valid_line) victims++;
  endfunction

  static function void victim_done(int unsigned bankset, int unsigned mshr);
    if (enabled) stamp(bankset, mshr, STAMP_VICTIM_DONE);
  endfunction

  static function void free(int unsigned bankset, int unsigned mshr);
    if (enabled) stamp(bankset, mshr, STAMP_FREE);
  endfunction

  static function void start(longint unsigned cycles);
    enabled = 1'b1;
    window_start = tb_cycle;
    window_end = tb_cycle + cycles;
    closed.delete();
    victims = 0;
    sampled_cycles = 0;
    registers_in_use = 0;
    registers_unissued = 0;
    misses_waiting = 0;
    free_while_waiting = 0;
    conflict_entries = 0;
    input_entries = 0;
    unissued_for = '{default: 0};
  endfunction

  // first missing condition of an allocated register that has not issued: write-back credit,
  // fill buffer, command credit, victim choice pending in its set, none (lost arbitration)
  static function void unissued(int unsigned reason);
    if (!enabled || tb_cycle < window_start || tb_cycle >= window_end) return;
    unissued_for[reason]++;
  endfunction

  static function void sample (int unsigned in_use, int unsigned unissued, int unsigned waiting,
                               int unsigned free, int unsigned conflict, int unsigned queued);
    if (!enabled || tb_cycle < window_start || tb_cycle >= window_end) return;
    sampled_cycles++;
    registers_in_use += longint'(in_use);
    registers_unissued += longint'(unissued);
    misses_waiting += longint'(waiting);
    if (free != 0 && waiting != 0) free_while_waiting++;
    conflict_entries += longint'(conflict);
    input_entries += longint'(queued);
  endfunction

  static function real per_locator(longint unsigned total);
    return (sampled_cycles == 0) ? 0.0 : real'(total) / real'(sampled_cycles);
  endfunction

  static function real mean(stamp_e from, stamp_e to);
    real total = 0.0;
    int unsigned count = 0;
    foreach (closed[index]) begin
      if (closed[index][from] != 0 && closed[index][to] >= closed[index][from]) begin
        total += real'(closed[index][to] - closed[index][from]);
        count++;
      end
    end
    return (count == 0) ? 0.0 : total / real'(count);
  endfunction

  // VictimDone counts only where it comes after FillSent and so holds the register
  static function real victim_wait();
    real total = 0.0;
    foreach (closed[index]) begin
      if (closed[index][STAMP_VICTIM_DONE] > closed[index][STAMP_FILL_SENT]) begin
        total += real'(closed[index][STAMP_VICTIM_DONE] - closed[index][STAMP_FILL_SENT]);
      end
    end
    return (closed.size() == 0) ? 0.0 : total / real'(closed.size());
  endfunction

  static function void report();
    $display("miss register lifetime over %0d misses allocated in the window, %0d with a victim:",
             closed.size(), victims);
    $display("  allocation to Allocate issue      %6.1f cycles", mean(STAMP_ALLOC, STAMP_ISSUE));
    $display("  locator to memory interface       %6.1f cycles", mean(STAMP_ISSUE, STAMP_INTAKE));
    $display("  AR issue                          %6.1f cycles", mean(STAMP_INTAKE, STAMP_AR));
    $display("  memory, AR to last R beat         %6.1f cycles", mean(STAMP_AR, STAMP_R_LAST));
    $display("  last R beat to FillSent           %6.1f cycles", mean(STAMP_R_LAST, STAMP_FILL_SENT
             ));
    $display("  FillSent to free                  %6.1f cycles", mean(STAMP_FILL_SENT, STAMP_FREE));
    $display("    of which VictimDone after it    %6.1f cycles", victim_wait());
    $display("  free to reuse by a waiting miss   %6.1f cycles", mean(STAMP_FREE, STAMP_REUSE));
    $display("  allocation to reuse               %6.1f cycles", mean(STAMP_ALLOC, STAMP_REUSE));
    $display("locator occupancy, mean per locator and cycle of the window:");
    $display("  miss registers in use             %6.2f", per_locator(registers_in_use));
    $display("    of which not yet issued         %6.2f", per_locator(registers_unissued));
    $display("      waiting for a write-back credit %4.2f", per_locator(unissued_for[0]));
    $display("      waiting for a fill buffer     %6.2f", per_locator(unissued_for[1]));
    $display("      waiting for a command credit  %6.2f", per_locator(unissued_for[2]));
    $display("      behind a victim choice in set %6.2f", per_locator(unissued_for[3]));
    $display("      ready, not yet sent           %6.2f", per_locator(unissued_for[4]));
    $display("  misses waiting for a register     %6.2f", per_locator(misses_waiting));
    $display("  cycles with a free register while a miss waits %0.1f%%", 100.0 * per_locator(
             free_while_waiting));
    $display("  conflict queue entries            %6.2f", per_locator(conflict_entries));
    $display("  input queue entries               %6.2f", per_locator(input_entries));
  endfunction
endclass
