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
  // fill buffer (read not yet sent), command credit, victim choice pending in its set, none (lost
  // arbitration), with the read checked first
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
    $display("  allocation to memory interface    %6.1f cycles", mean(STAMP_ALLOC, STAMP_INTAKE));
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
    $display("      read waiting for a fill buffer %5.2f", per_locator(unissued_for[1]));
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

// load steps from adapter acceptance to in-order release, stamped by tb_lifetime_steps from the
// fabric endpoints, the locators and the AXI ports
class tb_steps;
  typedef enum int {
    POINT_ACCEPT,
    POINT_NEAR_SENT,
    POINT_YARD_ANSWER,
    POINT_HUB_ANSWER,
    POINT_FAR_SENT,
    POINT_LOCATOR_QUEUE,
    POINT_LOOKUP,
    POINT_ALLOC,
    POINT_AR,
    POINT_R_FIRST,
    POINT_FILL_AT_BANK,
    POINT_INSTALL,
    POINT_ARRIVAL,
    POINT_RELEASE,
    POINTS
  } point_e;

  typedef longint unsigned points_t[POINTS];

  typedef struct {
    tb_addr_t line;
    bit load;
  } accepted_t;

  static bit enabled;
  static longint unsigned window_start;
  static longint unsigned window_end;
  static points_t open_load[tb_addr_t];
  static points_t closed[$];
  static longint unsigned open_eviction[tb_addr_t];
  static longint unsigned evictions[$];
  static accepted_t accepted[MAX_CORES][$];
  static bit between_beats[MAX_CORES];
  static tb_addr_t ar_line[MEM_PORTS][1 << AXI_ID_W];
  static bit r_started[MEM_PORTS][1 << AXI_ID_W];
  static longint unsigned credit_taken[MAX_CORES][MAX_BANKSETS][$];
  static longint unsigned credit_delays[$];

  // occupancy, summed over the cycles of the window
  static longint unsigned sampled_cycles;
  static real totals[string];
  static string order[$];

  static function bit in_window(longint unsigned cycle);
    return cycle >= window_start && cycle < window_end;
  endfunction

  static function void start(longint unsigned cycles);
    enabled = 1'b1;
    window_start = tb_cycle;
    window_end = tb_cycle + cycles;
    closed.delete();
    evictions.delete();
    credit_delays.delete();
    sampled_cycles = 0;
    totals.delete();
    order.delete();
  endfunction

  static function void stamp(tb_addr_t line, point_e which);
    if (open_load.exists(line) && open_load[line][which] == 0) begin
      open_load[line][which] = tb_cycle;
    end
  endfunction

  static function void accept(int unsigned core, cm_req_e op, tb_addr_t line);
    accepted_t entry;
    points_t   fresh;
    entry.line = line;
    entry.load = op == REQ_READ_SHARED || op == REQ_READ_UNIQUE;
    accepted[core].push_back(entry);
    if (entry.load) begin
      fresh = '{default: 0};
      fresh[POINT_ACCEPT] = tb_cycle;
      open_load[line] = fresh;
    end else begin
      open_eviction[line] = tb_cycle;
    end
  endfunction

  // responses leave the reorder buffer in request order, so the first beat belongs to the oldest
  static function void response(int unsigned core, bit last);
    accepted_t entry;
    if (!between_beats[core] && accepted[core].size() != 0) begin
      entry = accepted[core].pop_front();
      if (entry.load && open_load.exists(entry.line)) begin
        open_load[entry.line][POINT_RELEASE] = tb_cycle;
        if (enabled && in_window(open_load[entry.line][POINT_ACCEPT])) begin
          closed.push_back(open_load[entry.line]);
        end
        open_load.delete(entry.line);
      end else if (!entry.load && open_eviction.exists(entry.line)) begin
        if (enabled && in_window(open_eviction[entry.line])) begin
          evictions.push_back(tb_cycle - open_eviction[entry.line]);
        end
        open_eviction.delete(entry.line);
      end
    end
    between_beats[core] = !last;
  endfunction

  static function void address(int unsigned port, int unsigned id, tb_addr_t line);
    ar_line[port][id]   = line;
    r_started[port][id] = 1'b0;
    stamp(line, POINT_AR);
  endfunction

  static function void read_beat(int unsigned port, int unsigned id, bit last);
    if (!r_started[port][id]) stamp(ar_line[port][id], POINT_R_FIRST);
    r_started[port][id] = !last;
  endfunction

  static function void credit_take(int unsigned core, int unsigned bankset);
    credit_taken[core][bankset].push_back(tb_cycle);
  endfunction

  static function void credit_return(int unsigned core, int unsigned bankset);
    longint unsigned taken;
    if (credit_taken[core][bankset].size() == 0) return;
    taken = credit_taken[core][bankset].pop_front();
    if (enabled && in_window(taken)) credit_delays.push_back(tb_cycle - taken);
  endfunction

  static function void tick();
    if (enabled && in_window(tb_cycle)) sampled_cycles++;
  endfunction

  static function void add(string name, real value);
    if (!enabled || !in_window(tb_cycle)) return;
    if (!totals.exists(name)) begin
      totals[name] = 0.0;
      order.push_back(name);
    end
    totals[name] += value;
  endfunction

  static function void summarize(longint unsigned values[$], output real mean,
                                 output longint unsigned p90);
    real total = 0.0;
    values.sort();
    foreach (values[index]) total += real'(values[index]);
    mean = (values.size() == 0) ? 0.0 : total / real'(values.size());
    p90  = (values.size() == 0) ? 0 : values[(values.size()*9+9)/10-1];
  endfunction

  static function longint unsigned point(points_t entry, point_e which);
    if (which == POINT_HUB_ANSWER && entry[POINT_YARD_ANSWER] > entry[POINT_HUB_ANSWER]) begin
      return entry[POINT_YARD_ANSWER];
    end
    return entry[which];
  endfunction

  // the step from the later near answer to the far request is named by POINT_HUB_ANSWER with
  // later set
  static function void step(string label, point_e from, point_e to, bit later = 0);
    longint unsigned values[$];
    real mean;
    longint unsigned p90;
    foreach (closed[index]) begin
      longint unsigned first;
      longint unsigned second;
      first  = later ? point(closed[index], from) : closed[index][from];
      second = closed[index][to];
      if (first != 0 && second >= first) values.push_back(second - first);
    end
    summarize(values, mean, p90);
    $display("  %-44s %6.1f %6d %6d", label, mean, p90, values.size());
  endfunction

  static function void report();
    real mean;
    longint unsigned p90;
    int unsigned served;
    served = 0;
    foreach (closed[index]) if (closed[index][POINT_ALLOC] != 0) served++;
    $display("load steps over %0d loads accepted in the window, %0d through a miss register:",
             closed.size(), served);
    $display("  %-44s %6s %6s %6s", "step", "mean", "p90", "loads");
    step("acceptance to near probe sent", POINT_ACCEPT, POINT_NEAR_SENT);
    step("acceptance to yard answer", POINT_ACCEPT, POINT_YARD_ANSWER);
    step("acceptance to hub answer", POINT_ACCEPT, POINT_HUB_ANSWER);
    step("later near answer to far request sent", POINT_HUB_ANSWER, POINT_FAR_SENT, 1);
    step("far request sent to locator input queue", POINT_FAR_SENT, POINT_LOCATOR_QUEUE);
    step("input queue to lookup", POINT_LOCATOR_QUEUE, POINT_LOOKUP);
    step("lookup to miss register allocation", POINT_LOOKUP, POINT_ALLOC);
    step("allocation to AR handshake", POINT_ALLOC, POINT_AR);
    step("AR to first R beat", POINT_AR, POINT_R_FIRST);
    step("first R beat to fill flit at the bank", POINT_R_FIRST, POINT_FILL_AT_BANK);
    step("fill at the bank to install", POINT_FILL_AT_BANK, POINT_INSTALL);
    step("install to first beat at the adapter", POINT_INSTALL, POINT_ARRIVAL);
    step("arrival at the adapter to release", POINT_ARRIVAL, POINT_RELEASE);
    step("acceptance to release", POINT_ACCEPT, POINT_RELEASE);
    summarize(evictions, mean, p90);
    $display("  %-44s %6.1f %6d %6d", "Evict or WriteBack, acceptance to release", mean, p90,
             evictions.size());
    summarize(credit_delays, mean, p90);
    $display("  %-44s %6.1f %6d %6d", "far request credit, sent to returned", mean, p90,
             credit_delays.size());
    $display("occupancy over %0d cycles, mean per cycle:", sampled_cycles);
    foreach (order[index]) begin
      $display("  %-56s %8.3f", order[index],
               (sampled_cycles == 0) ? 0.0 : totals[order[index]] / real'(sampled_cycles));
    end
  endfunction
endclass
