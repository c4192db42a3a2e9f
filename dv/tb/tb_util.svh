typedef bit [LADDR_W-1:0] tb_addr_t;

// one line with its poison bit per beat
typedef struct packed {
  bit [1:0]   poison;
  bit [511:0] data;
} tb_line_t;

longint unsigned tb_cycle;

// set once the run has received SIGTERM, as from the wall-clock time-out of scripts/sim.sh
import "DPI-C" function bit tb_terminated();

// a failing run still reports the cover points it reached
typedef class tb_coverage;
tb_coverage tb_active_coverage;

function automatic void tb_fail(string message);
  $display("[%0d] ERROR %s", tb_cycle, message);
  if (tb_active_coverage != null) begin
    tb_coverage coverage;
    coverage = tb_active_coverage;
    tb_active_coverage = null;
    coverage.report("");
  end
  $fatal(1, "%s", message);
endfunction

function automatic void tb_note(string message);
  $display("[%0d] %s", tb_cycle, message);
endfunction

// failed target and cover checks, kept so that the run still reaches its data checks
string tb_failures_at_end[$];

function automatic void tb_fail_at_end(string message);
  foreach (tb_failures_at_end[index]) if (tb_failures_at_end[index] == message) return;
  tb_failures_at_end.push_back(message);
  $display("[%0d] check failed, the run will fail at its end: %s", tb_cycle, message);
endfunction

// The first kept failure is the run's first ERROR line, and each later one follows it, so that
// none of them is hidden behind another.
function automatic void tb_end_test();
  foreach (tb_failures_at_end[index]) begin
    $display("[%0d] ERROR %s", tb_cycle, tb_failures_at_end[index]);
  end
  if (tb_failures_at_end.size() != 0) $fatal(1, "%s", tb_failures_at_end[0]);
  $display("TEST PASSED");
  $finish;
endfunction

function automatic bit [63:0] tb_mix64(bit [63:0] x);
  bit [63:0] z;
  z = x + 64'h9e37_79b9_7f4a_7c15;
  z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
  z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
  return z ^ (z >> 31);
endfunction

// xorshift generator, one per component so that runs repeat for a seed
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed, bit [63:0] stream);
    state = tb_mix64(seed ^ tb_mix64(stream));
    if (state == 0) state = 64'h1;
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // uniform in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % (64'(high) - 64'(low) + 64'd1));
  endfunction

  function bit chance(int unsigned percent);
    return range(0, 99) < percent;
  endfunction

  function bit permille(int unsigned rate);
    return range(0, 999) < rate;
  endfunction
endclass

// memory contents before any write, a fixed function of the line address
function automatic tb_line_t tb_initial_line(tb_addr_t addr);
  tb_line_t line;
  line.poison = '0;
  for (int word = 0; word < 8; word++) begin
    line.data[64*word+:64] = tb_mix64({27'h5a5a, addr, 3'(word)});
  end
  return line;
endfunction

function automatic bit [255:0] tb_beat(tb_line_t line, int beat);
  return line.data[256*beat+:256];
endfunction

function automatic string tb_line_str(tb_line_t line);
  return $sformatf("p=%b w0=%h w4=%h", line.poison, line.data[63:0], line.data[319:256]);
endfunction

// lines equal where the expected beat is clean; poisoned beats must stay poisoned
function automatic bit tb_line_match(tb_line_t expected, tb_line_t seen);
  for (int beat = 0; beat < 2; beat++) begin
    if (expected.poison[beat]) begin
      if (!seen.poison[beat]) return 0;
    end else if (seen.poison[beat] || tb_beat(expected, beat) != tb_beat(seen, beat)) begin
      return 0;
    end
  end
  return 1;
endfunction

function automatic string tb_req_name(cm_req_e op);
  case (op)
    REQ_READ_SHARED: return "ReadShared";
    REQ_READ_UNIQUE: return "ReadUnique";
    REQ_UPGRADE: return "Upgrade";
    REQ_WRITEBACK: return "WriteBack";
    REQ_EVICT: return "Evict";
    default: return "illegal";
  endcase
endfunction

function automatic string tb_mesi_name(cm_mesi_e state);
  case (state)
    MESI_I:  return "I";
    MESI_S:  return "S";
    MESI_E:  return "E";
    default: return "M";
  endcase
endfunction

function automatic string tb_served_name(cm_served_e served);
  case (served)
    SERVED_YARD: return "yard";
    SERVED_HUB: return "hub";
    SERVED_FAR: return "far";
    default: return "memory";
  endcase
endfunction

// address decode written from the address map of the Architecture chapter
class tb_geometry;
  int unsigned num_cores;
  int unsigned num_banksets;
  int unsigned bank_kb;
  int unsigned set_bits;
  int unsigned field_bits;

  // placement policy of new misses, and the cycle of its last change
  bit placement_static;
  longint unsigned placement_cycle;

  function new(int unsigned num_cores, int unsigned num_banksets, int unsigned bank_kb);
    this.num_cores = num_cores;
    this.num_banksets = num_banksets;
    this.bank_kb = bank_kb;
    set_bits = $clog2(bank_kb);
    field_bits = (num_banksets == 2) ? 1 : 2;
  endfunction

  function int unsigned bankset(tb_addr_t addr);
    if (num_banksets == 3) return int'(addr % 3);
    return int'(addr) & (num_banksets - 1);
  endfunction

  function int unsigned set_index(tb_addr_t addr);
    return int'((addr >> field_bits) & (tb_addr_t'(bank_kb) - 1));
  endfunction

  function tb_addr_t tag(tb_addr_t addr);
    tb_addr_t high;
    high = addr >> (field_bits + set_bits);
    if (num_banksets == 3) high = (high << 2) | (addr & 3);
    return high;
  endfunction

  // bank number num_cores is the hub bank
  function int unsigned static_bank(tb_addr_t addr);
    int unsigned index;
    tb_addr_t high;
    index = set_index(addr);
    for (high = tag(addr); high != 0; high >>= 6) index ^= int'(high & 63);
    return (index & 63) % (num_cores + 1);
  endfunction

  // bank that a miss of the core fills under either policy
  function int unsigned fill_bank(tb_addr_t addr, int unsigned core, bit static_policy);
    return static_policy ? static_bank(addr) : core;
  endfunction

  function void set_placement(bit static_policy);
    if (static_policy != placement_static) placement_cycle = tb_cycle;
    placement_static = static_policy;
  endfunction

  function int unsigned mem_port(tb_addr_t addr);
    return bankset(addr) & 1;
  endfunction

  function int unsigned subbank(tb_addr_t addr);
    return set_index(addr) & 3;
  endfunction

  function int unsigned ep_yard(int unsigned core, int unsigned set);
    return 8 + 4 * core + set;
  endfunction

  function int unsigned ep_hub(int unsigned set);
    return 40 + set;
  endfunction

  function int unsigned ep_locator(int unsigned set);
    return 44 + set;
  endfunction

  function int unsigned ep_bank(int unsigned bank, int unsigned set);
    return (bank == num_cores) ? ep_hub(set) : ep_yard(bank, set);
  endfunction

  // a line address with the given bankset, set, static bank and a tag from the seed
  function tb_addr_t find_line(int unsigned set, int unsigned set_number, int unsigned bank,
                               int unsigned start);
    set_number = set_number % bank_kb;
    for (int unsigned high = start; high < start + 100000; high++) begin
      tb_addr_t addr;
      addr = (tb_addr_t'(high) << (field_bits + set_bits)) | (tb_addr_t'(set_number) << field_bits);
      if (num_banksets == 3) begin
        for (int low = 0; low < 4; low++) begin
          tb_addr_t candidate;
          candidate = addr | tb_addr_t'(low);
          if (bankset(candidate) == set && static_bank(candidate) == bank) return candidate;
        end
      end else begin
        addr = addr | tb_addr_t'(set);
        if (static_bank(addr) == bank) return addr;
      end
    end
    tb_fail("find_line found no address");
    return '0;
  endfunction
endclass
