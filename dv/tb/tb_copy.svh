// Copies of every line in the tag arrays of the banks and in the locator tables, mirrored from the
// write ports of their RAM wrappers by tb_copy_probe. The wrapper ports and the stored entry
// (the tag in the low bits, then a valid bit) are the only facts used about the arrays.
class tb_copy;
  typedef struct {
    int unsigned bankset;
    int unsigned bank;
    int unsigned way;
    int unsigned set;
  } place_t;

  static int unsigned tag_bits = MAX_TAG_W;
  static bit enabled;
  static tb_geometry geometry;
  static tb_ref_model ref_model;

  // tag writes left, by bankset and bank, whose lines a parity fault may have hit
  static int unsigned parity_watch[longint unsigned];

  // raw entries by place, and the places that hold each line valid
  static bit [63:0] bank_entry[longint unsigned];
  static bit [63:0] locator_entry[longint unsigned];
  static int unsigned bank_copies[longint unsigned];
  static int unsigned locator_copies[longint unsigned];
  static longint unsigned locator_writes;
  static longint unsigned bank_writes;
  static int unsigned most_bank_copies;

  // lines whose count changed in this cycle, checked once every write of the cycle is in
  static bit touched_locator[longint unsigned];
  static bit touched_bank[longint unsigned];

  static function void start(tb_geometry geometry_in, tb_ref_model ref_model_in = null);
    geometry = geometry_in;
    ref_model = ref_model_in;
    tag_bits = 40 - LINE_OFFSET_W - geometry.set_bits - geometry.field_bits;
    if (geometry.num_banksets == 3) tag_bits += 2;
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

  static function void count(ref int unsigned copies[longint unsigned], ref bit touched[longint unsigned],
                             input int unsigned bankset, input int unsigned set,
                             input bit [63:0] entry, input int delta);
    longint unsigned line;
    if (!entry_valid(entry)) return;
    line = line_key(bankset, set, entry_tag(entry));
    if (!copies.exists(line)) copies[line] = 0;
    copies[line] = int'(copies[line]) + delta;
    if (copies[line] == 0) copies.delete(line);
    touched[line] = 1;
  endfunction

  // An armed tag fault flips the next tag write of its bank, whichever line moved there, and the
  // arm reaches the bank some cycles after the register write. The lines of the next few valid
  // tag writes of that bank may therefore be evicted poisoned.
  static function void watch_parity(int unsigned bankset, int unsigned bank, int unsigned writes);
    parity_watch[place_key(bankset, bank, 0, 0)] = writes;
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

  static function void bank_write(int unsigned bankset, int unsigned bank, int unsigned way,
                                  int unsigned set, bit [63:0] entry);
    longint unsigned key;
    longint unsigned watch;
    if (!enabled) return;
    watch = place_key(bankset, bank, 0, 0);
    if (parity_watch.exists(watch) && entry_valid(entry) && ref_model != null) begin
      ref_model.allow_poison(line_addr(bankset, set, entry_tag(entry)));
      parity_watch[watch]--;
      if (parity_watch[watch] == 0) parity_watch.delete(watch);
    end
    key = place_key(bankset, bank, way, set);
    if (bank_entry.exists(key)) count(bank_copies, touched_bank, bankset, set, bank_entry[key], -1);
    bank_entry[key] = entry;
    count(bank_copies, touched_bank, bankset, set, entry, 1);
    bank_writes++;
  endfunction

  static function void locator_write(int unsigned bankset, int unsigned bank, int unsigned way,
                                     int unsigned set, bit [63:0] entry);
    longint unsigned key;
    if (!enabled) return;
    key = place_key(bankset, bank, way, set);
    if (locator_entry.exists(key)) begin
      count(locator_copies, touched_locator, bankset, set, locator_entry[key], -1);
    end
    locator_entry[key] = entry;
    count(locator_copies, touched_locator, bankset, set, entry, 1);
    locator_writes++;
  endfunction

  static function string line_name(longint unsigned line);
    return $sformatf("bankset %0d set %0d tag %h", int'(line >> 60), int'(line >> 40) & 'hfffff,
                     line & 40'hff_ffff_ffff);
  endfunction

  // Every cycle the locator table names at most one way for a line, also in the cycle of a
  // commit. A locked way keeps its tag in the bank until its Install, Release or Unlock, so a
  // swap can show a line in two bank ways, never in three.
  static function void end_cycle();
    if (!enabled) return;
    foreach (touched_locator[line]) begin
      if (locator_copies.exists(line) && locator_copies[line] > 1) begin
        tb_fail($sformatf("line %s is valid in %0d ways of the locator table", line_name(line),
                          locator_copies[line]));
      end
    end
    foreach (touched_bank[line]) begin
      if (bank_copies.exists(line)) begin
        if (bank_copies[line] > most_bank_copies) most_bank_copies = bank_copies[line];
        if (bank_copies[line] > 2) begin
          tb_fail($sformatf("line %s is valid in %0d bank ways", line_name(line),
                            bank_copies[line]));
        end
      end
    end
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
    foreach (bank_copies[line]) begin
      if (bank_copies[line] != 1) begin
        tb_fail($sformatf("%s: line %s is valid in %0d bank ways", text, line_name(line),
                          bank_copies[line]));
      end
    end
    return valid_ways;
  endfunction

  // the bank and way that hold a line, or bank -1 when it is not resident
  static function void locate(tb_addr_t addr, output int bank, output int way);
    longint unsigned line;
    line = addr_key(addr);
    bank = -1;
    way  = -1;
    foreach (bank_entry[key]) begin
      place_t place;
      place = place_of(key);
      if (entry_valid(bank_entry[key]) &&
          line_key(place.bankset, place.set, entry_tag(bank_entry[key])) == line) begin
        bank = int'(place.bank);
        way  = int'(place.way);
      end
    end
  endfunction

  static function int unsigned copies_of(tb_addr_t addr);
    longint unsigned line;
    line = addr_key(addr);
    return bank_copies.exists(line) ? bank_copies[line] : 0;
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
