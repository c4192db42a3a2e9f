// Copies of every line in the tag arrays of the banks and in the locator tables, mirrored from the
// write ports of their RAM wrappers by tb_copy_probe. The wrapper ports and the stored entry
// (the tag in the low bits, then a valid bit) are the only facts used about the arrays. The
// migration slots are followed from the locator's engine ports, and the sharer vectors from the
// directory write port of each tag path.
class tb_copy;
  typedef struct {
    int unsigned bankset;
    int unsigned bank;
    int unsigned way;
    int unsigned set;
  } place_t;

  // a migration from its start to its end, with the two ways it may hold a line in
  typedef struct {
    bit taken;
    bit committed;
    bit cancelled;
    longint unsigned moving_line;
    longint unsigned victim_line;
    bit victim_valid;
    longint unsigned source_place;
    longint unsigned destination_place;
    int unsigned destination_bank;
    longint unsigned moving_tag;
    longint unsigned victim_tag;
    longint unsigned start_cycle;
    longint unsigned commit_cycle;
    longint unsigned finish_cycle;
  } slot_t;

  typedef longint unsigned key_queue_t[$];

  // A bank answers an Install, Release or Unlock after its tag write, so the stale copy of a
  // swap is gone when the slot ends. The margin covers the tag write of the data stage.
  localparam int unsigned END_CYCLES = 2;

  static int unsigned tag_bits = MAX_TAG_W;
  static bit enabled;
  static bit trace_writes;
  static tb_geometry geometry;
  static tb_ref_model ref_model;

  // raw entries by place, and the places that hold each line valid
  static bit [63:0] bank_entry[longint unsigned];
  static bit [63:0] locator_entry[longint unsigned];
  static bit bank_places[longint unsigned][longint unsigned];
  static int unsigned locator_copies[longint unsigned];
  static longint unsigned locator_writes;
  static longint unsigned bank_writes;
  static int unsigned most_bank_copies;

  // sharer vectors by place, from the directory rows
  static bit [MAX_CORES-1:0] sharers_at[longint unsigned];

  // cycle of the last locator write by place, and the line of the last bank invalidation
  static longint unsigned locator_cycle[longint unsigned];
  static longint unsigned emptied_line[longint unsigned];
  static longint unsigned emptied_cycle[longint unsigned];

  // locked fill victims taken as such, by line, with the place that holds the old tag
  static longint unsigned locked_victims[longint unsigned];
  static longint unsigned victims_allowed;

  // ways of ended slots emptied by the bank, by place, until the locator clears its entry
  static longint unsigned clear_deadline[longint unsigned];
  static longint unsigned clears_awaited;

  // ways filled by the bank ahead of the table, after the end of a slot or beside a locked fill
  // victim of the same line, by place, with the line held and the cycle by which the locator
  // table must name it there
  static longint unsigned fill_line[longint unsigned];
  static longint unsigned fill_deadline[longint unsigned];
  static longint unsigned fills_awaited;
  static longint unsigned most_fill_wait;

  // migration slots by bankset and slot, and ended slots kept for END_CYCLES
  static slot_t slots[int unsigned];
  static slot_t ended[$];
  static longint unsigned slots_ended;
  static longint unsigned slots_committed;
  static longint unsigned swaps_checked;
  static longint unsigned sharer_checks;
  static longint unsigned flips_seen;

  // cycles in which every migration slot of one bankset holds a taken start, and the most seen
  static longint unsigned all_slots_cycles;
  static int unsigned most_slots_taken;
  // lines whose tag write took a parity fault, by bank and set, until the bank reports the error
  static bit flipped[longint unsigned][tb_addr_t];
  static longint unsigned parity_events;
  static longint unsigned correctable_events;
  static longint unsigned uncorrectable_events;

  // Misses by line, from the Allocate that leaves the locator to the install in the fill bank. The
  // fill bank may forward the fill to the requester before it installs the line, and that copy
  // counts as held by the miss until the install. The tag path writes the directory fields two
  // stages after the tag, so the hold ends INSTALL_CYCLES after the tag write.
  typedef struct {
    int unsigned core;
    int unsigned bank;
    longint unsigned allocate_cycle;
    longint unsigned install_cycle;
    bit installed;
  } miss_t;

  typedef miss_t miss_queue_t[$];

  localparam int unsigned INSTALL_CYCLES = 2;

  static miss_queue_t misses[longint unsigned];
  static longint unsigned misses_seen;
  static longint unsigned forwarded_holds;
  static longint unsigned most_install_wait;

  // lines whose copies, sharers or holders changed in this cycle, checked once every write of
  // the cycle is in
  static bit touched_locator[longint unsigned];
  static bit touched_bank[longint unsigned];

  static function void start(tb_geometry geometry_in, tb_ref_model ref_model_in = null);
    geometry = geometry_in;
    ref_model = ref_model_in;
    tag_bits = 40 - LINE_OFFSET_W - geometry.set_bits - geometry.field_bits;
    if (geometry.num_banksets == 3) tag_bits += 2;
    trace_writes = $test$plusargs("trace_tags");
    enabled = 1;
  endfunction

  static function longint unsigned place_key(int unsigned bankset, int unsigned bank,
                                             int unsigned way, int unsigned set);
    return (longint'(bankset) << 40) | (longint'(bank) << 32) | (longint'(way) << 24) |
        longint'(set);
  endfunction

  static function place_t place_of(longint unsigned key);
    place_t place;
    place.bankset = int'(key >> 40) & 'hff;
    place.bank = int'(key >> 32) & 'hff;
    place.way = int'(key >> 24) & 'hff;
    place.set = int'(key) & 'hffffff;
    return place;
  endfunction

  static function string place_name(longint unsigned key);
    place_t place;
    place = place_of(key);
    return $sformatf("bank %0d way %0d", place.bank, place.way);
  endfunction

  static function string place_text(longint unsigned key);
    place_t place;
    place = place_of(key);
    return $sformatf("bankset %0d bank %0d set %0d way %0d", place.bankset, place.bank, place.set,
                     place.way);
  endfunction

  static function longint unsigned line_key(int unsigned bankset, int unsigned set,
                                            bit [63:0] tag);
    return (longint'(bankset) << 60) | (longint'(set) << 40) | longint'(tag[39:0]);
  endfunction

  static function longint unsigned addr_key(tb_addr_t addr);
    return line_key(geometry.bankset(addr), geometry.set_index(addr), 64'(geometry.tag(addr)));
  endfunction

  // the tag arrays and the locator tables keep a parity bit above the valid bit, unused here
  static function bit entry_valid(bit [63:0] entry);
    return entry[tag_bits];
  endfunction

  static function bit [63:0] entry_tag(bit [63:0] entry);
    return entry & ((64'h1 << tag_bits) - 1);
  endfunction

  static function longint unsigned entry_line(longint unsigned place, bit [63:0] entry);
    place_t where;
    where = place_of(place);
    return line_key(where.bankset, where.set, entry_tag(entry));
  endfunction

  static function tb_addr_t line_addr(int unsigned bankset, int unsigned set, bit [63:0] tag);
    tb_addr_t high;
    int unsigned shift;
    shift = geometry.field_bits + geometry.set_bits;
    if (geometry.num_banksets == 3) begin
      high = tb_addr_t'(tag >> 2);
      return (high << shift) | (tb_addr_t'(set) << geometry.field_bits) | tb_addr_t'(tag & 3);
    end
    return (tb_addr_t'(tag) << shift) | (tb_addr_t'(set) << geometry.field_bits) |
        tb_addr_t'(bankset);
  endfunction

  static function tb_addr_t addr_of(longint unsigned line);
    return line_addr(int'(line >> 60), int'(line >> 40) & 'hfffff, 64'(line & 40'hff_ffff_ffff));
  endfunction

  static function void bank_write(int unsigned bankset, int unsigned bank, int unsigned way,
                                  int unsigned set, bit [63:0] entry);
    longint unsigned key;
    longint unsigned line;
    if (!enabled) return;
    key = place_key(bankset, bank, way, set);
    if (trace_writes) begin
      tb_note($sformatf("bank tag write %s valid %b tag %h", place_text(key), entry_valid(entry),
                        entry_tag(entry)));
    end
    if (bank_entry.exists(key) && entry_valid(bank_entry[key])) begin
      line = entry_line(key, bank_entry[key]);
      bank_places[line].delete(key);
      if (bank_places[line].size() == 0) bank_places.delete(line);
      touched_bank[line] = 1;
      if (!entry_valid(entry)) begin
        emptied_line[key]  = line;
        emptied_cycle[key] = tb_cycle;
      end
    end
    bank_entry[key] = entry;
    if (entry_valid(entry)) begin
      line = entry_line(key, entry);
      bank_places[line][key] = 1;
      touched_bank[line] = 1;
      emptied_line.delete(key);
      emptied_cycle.delete(key);
      install(line, bank);
    end
    bank_writes++;
  endfunction

  static function void locator_write(int unsigned bankset, int unsigned bank, int unsigned way,
                                     int unsigned set, bit [63:0] entry);
    longint unsigned key;
    longint unsigned line;
    if (!enabled) return;
    key = place_key(bankset, bank, way, set);
    if (trace_writes) begin
      tb_note($sformatf("locator tag write %s valid %b tag %h", place_text(key),
                        entry_valid(entry), entry_tag(entry)));
    end
    if (locator_entry.exists(key) && entry_valid(locator_entry[key])) begin
      line = entry_line(key, locator_entry[key]);
      locator_copies[line]--;
      if (locator_copies[line] == 0) locator_copies.delete(line);
      touched_locator[line] = 1;
    end
    locator_entry[key] = entry;
    locator_cycle[key] = tb_cycle;
    if (entry_valid(entry)) begin
      line = entry_line(key, entry);
      if (!locator_copies.exists(line)) locator_copies[line] = 0;
      locator_copies[line]++;
      touched_locator[line] = 1;
    end
    if (clear_deadline.exists(key)) begin
      if (entry_valid(entry)) begin
        tb_fail($sformatf(
                "the locator table names line %s in %s, which the bank emptied at the end of a migration and the table never cleared",
                line_name(entry_line(key, entry)), place_text(key)));
      end
      clear_deadline.delete(key);
    end
    if (fill_deadline.exists(key) && entry_valid(entry) &&
        entry_line(key, entry) == fill_line[key]) begin
      longint unsigned wait_cycles;
      wait_cycles = tb_cycle + 64'(request_bound()) - fill_deadline[key];
      if (wait_cycles > most_fill_wait) most_fill_wait = wait_cycles;
      fill_line.delete(key);
      fill_deadline.delete(key);
    end
    locator_writes++;
  endfunction

  // a directory row write names the sharers of every way of its set
  static function void sharers_write(int unsigned bankset, int unsigned bank, int unsigned way,
                                     int unsigned set, bit [MAX_CORES-1:0] sharers);
    longint unsigned key;
    if (!enabled) return;
    key = place_key(bankset, bank, way, set);
    if (sharers_at.exists(key) && sharers_at[key] == sharers) return;
    sharers_at[key] = sharers;
    if (bank_entry.exists(key) && entry_valid(bank_entry[key])) begin
      touched_bank[entry_line(key, bank_entry[key])] = 1;
    end
  endfunction

  // The tag write that takes an armed parity fault names the line of its way. The locator
  // evicts the line that its table holds in that way, so once the bank reports a parity error in
  // that set the reference model expects a parity eviction of that line.
  static function void tag_flip(int unsigned bankset, int unsigned bank, int unsigned set,
                                bit valid, bit [63:0] tag);
    string text;
    if (!enabled) return;
    flips_seen++;
    text = "an invalid way";
    if (valid) begin
      text = $sformatf("line %h", line_addr(bankset, set, tag));
      flipped[set_key(bankset, bank, set)][line_addr(bankset, set, tag)] = 1;
      install(line_key(bankset, set, tag), bank);
    end
    tb_note($sformatf("tag parity fault taken by bankset %0d bank %0d set %0d, %s", bankset,
                      bank, set, text));
  endfunction

  static function longint unsigned set_key(int unsigned bankset, int unsigned bank,
                                           int unsigned set);
    return place_key(bankset, bank, 0, set);
  endfunction

  // a bank's tag parity event names the line of the request that found the error, in the set of
  // the way in error
  static function void parity_event(int unsigned bankset, int unsigned bank, tb_addr_t addr);
    longint unsigned key;
    bit lines[tb_addr_t];
    if (!enabled) return;
    parity_events++;
    key = set_key(bankset, bank, geometry.set_index(addr));
    if (!flipped.exists(key)) return;
    lines = flipped[key];
    foreach (lines[line]) begin
      if (ref_model != null) ref_model.parity_reported(line);
      tb_note($sformatf("tag parity error reported by bankset %0d bank %0d for line %h, line %h is evicted for it",
                        bankset, bank, addr, line));
    end
    flipped.delete(key);
  endfunction

  static function void ecc_event(int unsigned bankset, int unsigned bank, bit uncorrectable,
                                 tb_addr_t addr);
    if (!enabled) return;
    if (!uncorrectable) begin
      correctable_events++;
      return;
    end
    uncorrectable_events++;
    if (ref_model != null) ref_model.uncorrectable_reported(addr);
  endfunction

  // migration slots, seen on the locator's engine ports
  static function int unsigned slot_key(int unsigned bankset, int unsigned slot);
    return bankset * MIGRATION_SLOTS + slot;
  endfunction

  static function void migration_start(int unsigned bankset, int unsigned slot, tb_addr_t line,
                                       int unsigned source, int unsigned way,
                                       int unsigned destination);
    slot_t entry;
    if (!enabled) return;
    if (slots.exists(slot_key(bankset, slot))) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d starts again before its end", slot,
                        bankset));
    end
    entry.moving_line = addr_key(line);
    entry.source_place = place_key(bankset, source, way, geometry.set_index(line));
    entry.destination_bank = destination;
    entry.start_cycle = tb_cycle;
    slots[slot_key(bankset, slot)] = entry;
  endfunction

  static function void migration_answer(int unsigned bankset, int unsigned slot, bit taken);
    if (!enabled) return;
    if (!slots.exists(slot_key(bankset, slot))) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d answered with no start", slot,
                        bankset));
      return;
    end
    if (!taken) begin
      slots.delete(slot_key(bankset, slot));
      return;
    end
    slots[slot_key(bankset, slot)].taken = 1;
    touched_bank[slots[slot_key(bankset, slot)].moving_line] = 1;
  endfunction

  // The commit names the two ways, and X's way with its set finds the slot, because a way is
  // locked by one migration at a time.
  static function void migration_commit(int unsigned bankset, int unsigned set,
                                        int unsigned moving_bank, int unsigned moving_way,
                                        bit [63:0] moving_tag, int unsigned victim_bank,
                                        int unsigned victim_way, bit victim_valid,
                                        bit [63:0] victim_tag);
    longint unsigned source;
    int found = -1;
    if (!enabled) return;
    source = place_key(bankset, victim_bank, victim_way, set);
    foreach (slots[key]) begin
      if (slots[key].taken && !slots[key].committed && slots[key].source_place == source) begin
        found = int'(key);
      end
    end
    if (found < 0) begin
      tb_fail($sformatf(
              "migration commit in bankset %0d set %0d from bank %0d way %0d matches no taken start",
              bankset, set, victim_bank, victim_way));
      return;
    end
    if (slots[found].cancelled) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d commits after its cancellation",
                        found % MIGRATION_SLOTS, bankset));
    end
    if (moving_bank != slots[found].destination_bank ||
        line_key(bankset, set, moving_tag) != slots[found].moving_line) begin
      tb_fail($sformatf(
              "migration commit in bankset %0d set %0d moves tag %h to bank %0d, the start named line %h to bank %0d",
              bankset, set, moving_tag, moving_bank, addr_of(slots[found].moving_line),
              slots[found].destination_bank));
    end
    slots[found].committed = 1;
    slots[found].commit_cycle = tb_cycle;
    slots[found].destination_place = place_key(bankset, moving_bank, moving_way, set);
    slots[found].moving_tag = moving_tag;
    slots[found].victim_valid = victim_valid;
    slots[found].victim_tag = victim_tag;
    slots[found].victim_line = line_key(bankset, set, victim_tag);
    touched_bank[slots[found].moving_line] = 1;
    if (victim_valid) touched_bank[slots[found].victim_line] = 1;
  endfunction

  static function void migration_cancel(int unsigned bankset, int unsigned slot);
    if (!enabled) return;
    if (!slots.exists(slot_key(bankset, slot)) || !slots[slot_key(bankset, slot)].taken) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d cancelled with no taken start", slot,
                        bankset));
      return;
    end
    slots[slot_key(bankset, slot)].cancelled = 1;
  endfunction

  static function void migration_done(int unsigned bankset, int unsigned slot, bit committed);
    slot_t entry;
    if (!enabled) return;
    if (!slots.exists(slot_key(bankset, slot)) || !slots[slot_key(bankset, slot)].taken) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d ends with no taken start", slot,
                        bankset));
      return;
    end
    entry = slots[slot_key(bankset, slot)];
    if (committed != entry.committed) begin
      tb_fail($sformatf("migration slot %0d of bankset %0d ends with committed %b, seen %b", slot,
                        bankset, committed, entry.committed));
    end
    entry.finish_cycle = tb_cycle;
    ended.push_back(entry);
    slots_ended++;
    if (committed) slots_committed++;
    slots.delete(slot_key(bankset, slot));
  endfunction

  // an Allocate names the requester in core and the fill bank by its destination
  static function void allocate(tb_addr_t addr, int unsigned core, int unsigned bank);
    miss_t miss;
    longint unsigned line;
    if (!enabled) return;
    line = addr_key(addr);
    miss.core = core;
    miss.bank = bank;
    miss.allocate_cycle = tb_cycle;
    miss.install_cycle = 0;
    miss.installed = 0;
    misses[line].push_back(miss);
    misses_seen++;
  endfunction

  // the first miss of the line not yet installed whose fill bank wrote the tag
  static function void install(longint unsigned line, int unsigned bank);
    if (!misses.exists(line)) return;
    foreach (misses[line][index]) begin
      if (!misses[line][index].installed && misses[line][index].bank == bank) begin
        misses[line][index].installed = 1;
        misses[line][index].install_cycle = tb_cycle;
        if (tb_cycle - misses[line][index].allocate_cycle > most_install_wait) begin
          most_install_wait = tb_cycle - misses[line][index].allocate_cycle;
        end
        return;
      end
    end
  endfunction

  // cores whose L1 copy of the line is held by a miss in flight
  static function bit [MAX_CORES-1:0] miss_holders(longint unsigned line);
    bit [MAX_CORES-1:0] cores;
    cores = '0;
    if (!misses.exists(line)) return cores;
    foreach (misses[line][index]) cores[misses[line][index].core] = 1'b1;
    return cores;
  endfunction

  static function int unsigned misses_in_flight();
    return misses.size();
  endfunction

  // Misses end INSTALL_CYCLES after their install, and a miss still open after the request
  // bound is an error, because its forwarded copy would otherwise stay excused.
  static function void end_misses();
    longint unsigned lines[$];
    foreach (misses[line]) lines.push_back(line);
    foreach (lines[index]) begin
      longint unsigned line;
      line = lines[index];
      while (misses[line].size() != 0 && misses[line][0].installed &&
             misses[line][0].install_cycle + INSTALL_CYCLES <= tb_cycle) begin
        void'(misses[line].pop_front());
        touched_bank[line] = 1;
      end
      if (misses[line].size() != 0 &&
          tb_cycle > misses[line][0].allocate_cycle + 64'(request_bound())) begin
        tb_fail($sformatf(
                "line %h allocated to bank %0d for core %0d at cycle %0d is not installed after the request bound",
                addr_of(line), misses[line][0].bank, misses[line][0].core,
                misses[line][0].allocate_cycle));
      end
      if (misses[line].size() == 0) misses.delete(line);
    end
  endfunction

  // a reset ends every migration
  static function void migration_reset();
    misses.delete();
    slots.delete();
    ended.delete();
    locked_victims.delete();
    clear_deadline.delete();
    fill_line.delete();
    fill_deadline.delete();
    flipped.delete();
  endfunction

  static function int unsigned request_bound();
    return (ref_model != null) ? ref_model.cfg.request_bound : 20000;
  endfunction

  static function bit slot_holds(slot_t entry, longint unsigned line);
    return entry.moving_line == line || (entry.committed && entry.victim_valid &&
                                         entry.victim_line == line);
  endfunction

  static function bit slot_place(slot_t entry, longint unsigned place);
    return place == entry.source_place || (entry.committed && place == entry.destination_place);
  endfunction

  // a line of a slot in flight or ended less than END_CYCLES ago
  static function bit migrating(longint unsigned line);
    foreach (slots[key]) if (slots[key].taken && slot_holds(slots[key], line)) return 1;
    foreach (ended[index]) if (slot_holds(ended[index], line)) return 1;
    return 0;
  endfunction

  // Two copies of a line are the stale and the installed copy of a committed swap, in its two
  // ways, from the commit until END_CYCLES after the slot's end.
  static function bit swap_pair(slot_t entry, longint unsigned line, key_queue_t places);
    if (!entry.committed || !slot_holds(entry, line)) return 0;
    foreach (places[index]) if (!slot_place(entry, places[index])) return 0;
    return 1;
  endfunction

  // a way of a slot in flight or ended less than END_CYCLES ago that holds the line
  static function bit slot_way(longint unsigned line, longint unsigned place);
    foreach (slots[key]) begin
      if (slots[key].taken && slot_holds(slots[key], line) && slot_place(slots[key], place)) begin
        return 1;
      end
    end
    foreach (ended[index]) begin
      if (slot_holds(ended[index], line) && slot_place(ended[index], place)) return 1;
    end
    return 0;
  endfunction

  // A fill's victim way keeps the old tag, locked, from the victim report until the fill
  // installs, while the locator table already names the new line there. The old line may miss
  // again and be filled into another way in that time. Such a way is the locked victim while
  // its table entry names another line, written less than the request bound ago, that no bank
  // holds where the table names it.
  static function bit locked_victim(longint unsigned place, longint unsigned line);
    bit [63:0] named;
    longint unsigned filling;
    int unsigned bound;
    key_queue_t holders;
    if (!locator_entry.exists(place)) return 0;
    named = locator_entry[place];
    if (!entry_valid(named)) return 0;
    filling = entry_line(place, named);
    if (filling == line) return 0;
    bound = request_bound();
    if (tb_cycle > locator_cycle[place] + 64'(bound)) return 0;
    holders = places_of(filling);
    foreach (holders[index]) if (named_here(holders[index], filling)) return 0;
    return 1;
  endfunction

  // A line that left a way as a fill victim may miss again while that way still holds its old
  // tag, locked. The new fill bank installs the line once the fill has been forwarded and its own
  // victim has left, which for an empty victim way can come before its victim report reaches the
  // locator, so the table names the new way a few cycles later. A bank copy in the fill bank of
  // an installed miss of the line is awaited like a fill after the end of a slot.
  static function bit filled_ahead(longint unsigned line, longint unsigned place);
    place_t where;
    if (fill_deadline.exists(place) && fill_line[place] == line) return 1;
    if (!misses.exists(line)) return 0;
    where = place_of(place);
    foreach (misses[line][index]) begin
      if (misses[line][index].installed && misses[line][index].bank == where.bank) begin
        fill_line[place] = line;
        fill_deadline[place] = tb_cycle + 64'(request_bound());
        fills_awaited++;
        return 1;
      end
    end
    return 0;
  endfunction

  static function bit named_here(longint unsigned place, longint unsigned line);
    return locator_entry.exists(place) && entry_valid(locator_entry[place]) &&
        entry_line(place, locator_entry[place]) == line;
  endfunction

  static function key_queue_t places_of(longint unsigned line);
    key_queue_t places;
    bit held[longint unsigned];
    if (!bank_places.exists(line)) return places;
    held = bank_places[line];
    foreach (held[place]) places.push_back(place);
    return places;
  endfunction

  static function string table_text(longint unsigned place);
    if (!locator_entry.exists(place) || !entry_valid(locator_entry[place])) begin
      return $sformatf("the table names no line in %s", place_name(place));
    end
    return $sformatf("the table names %s in %s since cycle %0d",
                     line_name(entry_line(place, locator_entry[place])), place_name(place),
                     locator_cycle[place]);
  endfunction

  static function string places_text(longint unsigned line);
    key_queue_t places;
    string text = "";
    places = places_of(line);
    foreach (places[index]) text = {text, " ", place_name(places[index])};
    return text;
  endfunction

  static function void check_line(longint unsigned line);
    key_queue_t held;
    key_queue_t places;
    int unsigned copies;
    int locked;
    bit paired;
    held = places_of(line);
    places = held;
    if (places.size() > most_bank_copies) most_bank_copies = places.size();

    // A fill's locked victim way keeps the old tag until the fill installs, while the table
    // already names the new line there. It is no copy of the line, which may meanwhile be filled
    // again, migrate or be chosen as the victim of a later fill.
    locked = -1;
    if (places.size() > 1) begin
      foreach (places[index]) begin
        if (locked < 0 && locked_victim(places[index], line)) locked = index;
      end
    end
    if (locked >= 0) begin
      if (!locked_victims.exists(line)) victims_allowed++;
      locked_victims[line] = places[locked];
      places.delete(locked);
    end else begin
      locked_victims.delete(line);
    end
    copies = places.size();

    if (copies > 2) begin
      tb_fail($sformatf("line %s is valid in %0d bank ways:%s", line_name(line), held.size(),
                        places_text(line)));
    end else if (copies == 2) begin
      paired = 0;
      foreach (slots[key]) if (slots[key].taken && swap_pair(slots[key], line, places)) paired = 1;
      foreach (ended[index]) if (swap_pair(ended[index], line, places)) paired = 1;
      if (paired) begin
        swaps_checked++;
      end else begin
        tb_fail($sformatf(
                "line %s is valid in two bank ways outside a committed swap and a locked victim:%s (%s, %s)",
                line_name(line), places_text(line), table_text(places[0]),
                table_text(places[1])));
      end
    end else if (copies == 1 && locked >= 0 && !named_here(places[0], line) &&
                 !locked_victim(places[0], line) && !slot_way(line, places[0])) begin
      if (!filled_ahead(line, places[0])) begin
        tb_fail($sformatf(
                "line %s is valid beside its locked victim way in %s, where the table does not name it and no migration or miss holds it:%s (%s)",
                line_name(line), place_name(places[0]), places_text(line),
                table_text(places[0])));
      end
    end

    // until its commit a migrating line stays in its source way
    foreach (slots[key]) begin
      if (slots[key].taken && !slots[key].committed && slot_holds(slots[key], line)) begin
        foreach (places[index]) begin
          if (!slot_place(slots[key], places[index])) begin
            tb_fail($sformatf("line %s of migration slot %0d of bankset %0d is valid in %s",
                              line_name(line), key % MIGRATION_SLOTS, key / MIGRATION_SLOTS,
                              place_name(places[index])));
          end
        end
      end
    end
    check_sharers(line, held);
  endfunction

  // Every L1 copy has an L2 copy whose sharer vector names its core. A line that migrates is
  // left out, because its only copy may be in the engine's buffer or in an Install. The copy of
  // the requester of a miss in flight is held by the miss and needs neither.
  static function void check_sharers(longint unsigned line, key_queue_t places);
    bit [MAX_CORES-1:0] holders;
    bit [MAX_CORES-1:0] sharers;
    bit [MAX_CORES-1:0] held_by_miss;
    if (ref_model == null) return;
    holders = ref_model.holders(addr_of(line));
    if (holders == 0 || migrating(line)) return;
    sharer_checks++;
    sharers = '0;
    foreach (places[index]) begin
      if (sharers_at.exists(places[index])) sharers |= sharers_at[places[index]];
    end
    held_by_miss = miss_holders(line);
    if ((holders & ~sharers & held_by_miss) != 0) forwarded_holds++;
    holders &= ~held_by_miss;
    if (holders == 0) return;
    if (places.size() == 0) begin
      tb_fail($sformatf("line %h is held by L1s %b and has no L2 copy", addr_of(line), holders));
    end else if ((holders & ~sharers) != 0) begin
      tb_fail($sformatf("line %h is held by L1s %b, its L2 copy in%s has sharers %b",
                        addr_of(line), holders, places_text(line), sharers));
    end
  endfunction

  // At the end of a slot each of its ways holds what the locator table names there, unless the
  // table has moved on to another line since.
  static function void check_end(slot_t entry);
    longint unsigned places[$];
    places.push_back(entry.source_place);
    if (entry.committed) places.push_back(entry.destination_place);
    foreach (places[index]) begin
      longint unsigned place;
      bit [63:0] named;
      bit [63:0] held;
      bit expected_valid;
      longint unsigned expected_line;
      place = places[index];
      if (!entry.committed) begin
        expected_valid = 1;
        expected_line = entry.moving_line;
      end else if (place == entry.destination_place) begin
        expected_valid = 1;
        expected_line = entry.moving_line;
      end else begin
        expected_valid = entry.victim_valid;
        expected_line = entry.victim_line;
      end
      named = locator_entry.exists(place) ? locator_entry[place] : '0;
      held = bank_entry.exists(place) ? bank_entry[place] : '0;
      if (entry_valid(named) != expected_valid) continue;
      if (expected_valid && entry_line(place, named) != expected_line) continue;
      // A maintenance invalidation or a parity eviction may follow an Install or an Unlock. The
      // bank then empties the way before the locator clears its entry at OP_CMD_DONE, and the
      // entry must be cleared within the request bound.
      if (expected_valid && !entry_valid(held) && emptied_line.exists(place) &&
          emptied_line[place] == expected_line &&
          emptied_cycle[place] > (entry.committed ? entry.commit_cycle : entry.start_cycle)) begin
        clear_deadline[place] = tb_cycle + 64'(request_bound());
        clears_awaited++;
        continue;
      end
      // A fill may take a way that the slot's Release emptied as its invalid victim and install
      // there before its victim report reaches the table. The table must then name the held
      // line in that way within the request bound.
      if (entry_valid(held) && (!expected_valid || entry_line(place, held) != expected_line)) begin
        fill_line[place] = entry_line(place, held);
        fill_deadline[place] = tb_cycle + 64'(request_bound());
        fills_awaited++;
        continue;
      end
      if (entry_valid(held) != expected_valid ||
          (expected_valid && entry_line(place, held) != expected_line)) begin
        string kind;
        string held_name;
        string named_name;
        kind = "cancellation";
        if (entry.committed) kind = "commit";
        held_name = "no line";
        if (entry_valid(held)) held_name = line_name(entry_line(place, held));
        named_name = "no line";
        if (expected_valid) named_name = line_name(expected_line);
        tb_fail($sformatf(
                "migration %s of line %s ended at cycle %0d: %s holds %s, the locator table names %s",
                kind, line_name(entry.moving_line), entry.finish_cycle, place_name(place),
                held_name, named_name));
      end
    end
  endfunction

  static function string line_name(longint unsigned line);
    return $sformatf("bankset %0d set %0d tag %h", int'(line >> 60), int'(line >> 40) & 'hfffff,
                     line & 40'hff_ffff_ffff);
  endfunction

  // Every cycle the locator table names at most one way for a line, also in the cycle of a
  // commit, and the banks hold at most one copy outside a committed swap.
  static function void end_cycle();
    int unsigned taken[int unsigned];
    if (!enabled) return;
    foreach (slots[key]) begin
      if (slots[key].taken) begin
        if (!taken.exists(key / MIGRATION_SLOTS)) taken[key / MIGRATION_SLOTS] = 0;
        taken[key / MIGRATION_SLOTS]++;
      end
    end
    foreach (taken[bankset]) begin
      if (taken[bankset] > most_slots_taken) most_slots_taken = taken[bankset];
      if (taken[bankset] == MIGRATION_SLOTS) all_slots_cycles++;
    end
    while (ended.size() != 0 && ended[0].finish_cycle + END_CYCLES <= tb_cycle) begin
      slot_t entry;
      entry = ended.pop_front();
      check_end(entry);
      touched_bank[entry.moving_line] = 1;
      if (entry.committed && entry.victim_valid) touched_bank[entry.victim_line] = 1;
    end
    foreach (clear_deadline[place]) begin
      if (tb_cycle > clear_deadline[place]) begin
        tb_fail($sformatf(
                "%s was emptied by the bank at the end of a migration, and the locator table still names its line after the request bound",
                place_text(place)));
      end
    end
    foreach (fill_deadline[place]) begin
      if (tb_cycle > fill_deadline[place]) begin
        tb_fail($sformatf(
                "%s holds line %s, installed ahead of the locator table, and the table does not name it there after the request bound",
                place_text(place), line_name(fill_line[place])));
      end
    end
    end_misses();
    foreach (locked_victims[line]) touched_bank[line] = 1;
    if (ref_model != null) begin
      foreach (ref_model.holders_moved[addr]) touched_bank[addr_key(addr)] = 1;
      ref_model.holders_moved.delete();
    end
    foreach (touched_locator[line]) begin
      if (locator_copies.exists(line) && locator_copies[line] > 1) begin
        tb_fail($sformatf("line %s is valid in %0d ways of the locator table", line_name(line),
                          locator_copies[line]));
      end
    end
    foreach (touched_bank[line]) check_line(line);
    touched_locator.delete();
    touched_bank.delete();
  endfunction

  // With no migration, fill or eviction in flight, the banks hold exactly the lines and ways
  // that the locator tables name, so every resident line has one valid copy.
  static function int unsigned check_quiet(string text);
    int unsigned valid_ways = 0;
    foreach (locator_entry[key]) begin
      if (entry_valid(locator_entry[key])) begin
        valid_ways++;
        if (!bank_entry.exists(key) || !entry_valid(bank_entry[key]) ||
            entry_tag(bank_entry[key]) != entry_tag(locator_entry[key])) begin
          place_t place;
          place = place_of(key);
          tb_fail($sformatf(
                  "%s: the locator table holds tag %h in bankset %0d bank %0d set %0d way %0d, the bank does not",
                  text, entry_tag(locator_entry[key]), place.bankset, place.bank, place.set,
                  place.way));
        end
      end
    end
    foreach (bank_entry[key]) begin
      if (entry_valid(bank_entry[key]) && (!locator_entry.exists(key) ||
                                           !entry_valid(locator_entry[key]))) begin
        place_t place;
        place = place_of(key);
        tb_fail($sformatf(
                "%s: bankset %0d bank %0d set %0d way %0d holds tag %h that the locator table does not name",
                text, place.bankset, place.bank, place.set, place.way,
                entry_tag(bank_entry[key])));
      end
    end
    foreach (bank_places[line]) begin
      if (bank_places[line].size() != 1) begin
        tb_fail($sformatf("%s: line %s is valid in %0d bank ways", text, line_name(line),
                          bank_places[line].size()));
      end
    end
    return valid_ways;
  endfunction

  // the bank and way that hold a line, or bank -1 when it is not resident
  static function void locate(tb_addr_t addr, output int bank, output int way);
    longint unsigned line;
    key_queue_t places;
    line = addr_key(addr);
    places = places_of(line);
    bank = -1;
    way  = -1;
    foreach (places[index]) begin
      place_t place;
      place = place_of(places[index]);
      bank = int'(place.bank);
      way  = int'(place.way);
    end
  endfunction

  static function int unsigned copies_of(tb_addr_t addr);
    longint unsigned line;
    line = addr_key(addr);
    return bank_places.exists(line) ? bank_places[line].size() : 0;
  endfunction

  static function void report();
    if (!enabled) return;
    foreach (clear_deadline[place]) begin
      tb_fail($sformatf(
              "%s was emptied by the bank at the end of a migration, and the locator table still names its line at the end of the test",
              place_text(place)));
    end
    foreach (fill_deadline[place]) begin
      tb_fail($sformatf(
              "%s holds line %s, installed ahead of the locator table, and the table does not name it there at the end of the test",
              place_text(place), line_name(fill_line[place])));
    end
    tb_note($sformatf(
            "copy check: %0d bank and %0d locator tag writes, %0d migrations ended (%0d committed), %0d checks of a swap's two copies, %0d locked fill victims, %0d ways emptied before the table, %0d ways filled before the table (named after at most %0d cycles), %0d sharer checks, %0d parity faults taken",
            bank_writes, locator_writes, slots_ended, slots_committed, swaps_checked,
            victims_allowed, clears_awaited, fills_awaited, most_fill_wait, sharer_checks,
            flips_seen));
    tb_note($sformatf(
            "copy check: %0d misses followed from Allocate to install (at most %0d cycles), %0d checks of an L1 copy held by its miss, %0d misses open",
            misses_seen, most_install_wait, forwarded_holds, misses.size()));
    tb_note($sformatf(
            "error events: %0d tag parity, %0d correctable, %0d uncorrectable", parity_events,
            correctable_events, uncorrectable_events));
    tb_note($sformatf("cover migration.all_slots_taken %0d", all_slots_cycles));
    tb_note($sformatf("copy check: at most %0d migration slots of one bankset taken at once",
                      most_slots_taken));
  endfunction

  // ways of one bank and set whose tag word fails parity
  static function int unsigned parity_ways(int unsigned bankset, int unsigned bank,
                                           int unsigned set);
    int unsigned found = 0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      longint unsigned key;
      key = place_key(bankset, bank, way, set);
      if (bank_entry.exists(key) && ^bank_entry[key]) found++;
    end
    return found;
  endfunction

  static function bit way_failing(int unsigned bankset, int unsigned bank, int unsigned set,
                                  int unsigned way);
    longint unsigned key;
    key = place_key(bankset, bank, way, set);
    return bank_entry.exists(key) && ^bank_entry[key];
  endfunction

  static function bit valid_way(int unsigned bankset, int unsigned bank, int unsigned set,
                                int unsigned way);
    longint unsigned key;
    key = place_key(bankset, bank, way, set);
    return bank_entry.exists(key) && entry_valid(bank_entry[key]);
  endfunction

  // ways of one bank and set that hold a line
  static function int unsigned valid_ways(int unsigned bankset, int unsigned bank,
                                          int unsigned set);
    int unsigned found = 0;
    for (int unsigned way = 0; way < WAYS; way++) found += valid_way(bankset, bank, set, way);
    return found;
  endfunction

  static function void dump_set(int unsigned bankset, int unsigned set);
    foreach (bank_entry[key]) begin
      place_t place;
      place = place_of(key);
      if (place.bankset == bankset && place.set == set && bank_entry[key] != 0) begin
        tb_note($sformatf("bank %0d way %0d entry %h", place.bank, place.way, bank_entry[key]));
      end
    end
    foreach (locator_entry[key]) begin
      place_t place;
      place = place_of(key);
      if (place.bankset == bankset && place.set == set && locator_entry[key] != 0) begin
        tb_note($sformatf("locator bank %0d way %0d entry %h", place.bank, place.way,
                          locator_entry[key]));
      end
    end
  endfunction
endclass
