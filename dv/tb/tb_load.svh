// flits per cycle through the points of the fabric, counted by tb_link_load over a window
class tb_load;
  typedef enum int {
    GROUP_LINK,
    GROUP_ROUTER_LOCAL,
    GROUP_SWITCH_CENTER,
    GROUP_SWITCH_HUB,
    GROUP_LOCATOR_INTAKE,
    GROUP_ADAPTER_INTAKE,
    GROUP_SHARE,
    GROUPS
  } group_e;

  typedef struct {
    group_e group;
    string name;
    longint unsigned flits;
  } point_t;

  static bit enabled;
  static longint unsigned window_start;
  static longint unsigned window_end;
  static point_t points[int];

  // point ids, one range per group
  localparam int LINK_BASE = 0;
  localparam int LOCAL_IN_BASE = 100;
  localparam int LOCAL_OUT_BASE = 150;
  localparam int CENTER_IN_BASE = 200;
  localparam int CENTER_OUT_BASE = 220;
  localparam int HUB_TX_BASE = 300;
  localparam int HUB_RX_BASE = 320;
  localparam int LOCATOR_TX_BASE = 340;
  localparam int LOCATOR_RX_BASE = 350;
  localparam int MIGRATION_TX_BASE = 360;
  localparam int MIGRATION_RX_BASE = 370;
  localparam int ADAPTER_BASE = 400;
  localparam int ADAPTER_LOCAL_BASE = 450;

  static function string router_name(int unsigned router, int unsigned num_cores);
    string kind;
    kind = "";
    case (router)
      ROUTER_MEM0:  kind = "memory 0";
      ROUTER_MEM1:  kind = "memory 1";
      ROUTER_MAINT: kind = "maintenance";
      ROUTER_SPARE: kind = "spare";
      5, 6, 9, 10:  kind = "center";
      default: begin
        for (int unsigned slot = 0; slot < MAX_CORES; slot++) begin
          if (router == int'(SLOT_ROUTER[slot])) begin
            if (num_cores == MAX_CORES) kind = $sformatf("core %0d", slot);
            else if (slot % 2 == 0) kind = $sformatf("core %0d", slot / 2);
            else kind = "empty edge";
          end
        end
      end
    endcase
    return $sformatf("%s (%0d,%0d)", kind, router % MESH_DIM, router / MESH_DIM);
  endfunction

  static function void define(int id, group_e group, string name);
    point_t point;
    point.group = group;
    point.name  = name;
    point.flits = 0;
    points[id]  = point;
  endfunction

  static function void start(longint unsigned cycles);
    enabled = 1'b1;
    window_start = tb_cycle;
    window_end = tb_cycle + cycles;
    foreach (points[id]) points[id].flits = 0;
    window_fills = 0;
    window_evicting = 0;
  endfunction

  static function bit counting();
    return enabled && tb_cycle >= window_start && tb_cycle < window_end;
  endfunction

  static function void add(int id, int unsigned flits = 1);
    if (counting()) points[id].flits += longint'(flits);
  endfunction

  static function real load(int id);
    return real'(points[id].flits) / real'(window_end - window_start);
  endfunction

  static function string group_title(group_e group);
    case (group)
      GROUP_LINK: return "mesh links, one direction each";
      GROUP_ROUTER_LOCAL: return "router local ports of edge and corner routers";
      GROUP_SWITCH_CENTER: return "hub switch center ports";
      GROUP_SWITCH_HUB: return "hub switch endpoint ports";
      GROUP_LOCATOR_INTAKE: return "locator intakes";
      GROUP_ADAPTER_INTAKE: return "adapter intakes";
      default: return "adapter intake flits by origin (part of the intake above)";
    endcase
  endfunction

  // Loads are also scaled to the target rate of 0.85 lines per cycle, in proportion to the lines
  // per cycle that the memory ports delivered in the window.
  static function void report(real lines_per_cycle, real target_lines_per_cycle);
    int ids[$];
    real scale;
    scale = (lines_per_cycle > 0.0) ? target_lines_per_cycle / lines_per_cycle : 0.0;
    $display(
        "fabric load over %0d cycles, flits per cycle, at %0.3f lines per cycle and scaled to %0.2f:",
        window_end - window_start, lines_per_cycle, target_lines_per_cycle);
    for (int group = 0; group < int'(GROUPS); group++) begin
      $display("  %s", group_title(group_e'(group)));
      foreach (points[id]) begin
        if (points[id].group == group_e'(group)) begin
          $display("    %-52s %6.3f %6.3f", points[id].name, load(id), load(id) * scale);
        end
      end
    end

    foreach (points[id]) if (points[id].group != GROUP_SHARE) ids.push_back(id);
    ids.rsort() with (points[item].flits);
    $display("ten busiest points, flits per cycle, measured and scaled to %0.2f lines per cycle:",
             target_lines_per_cycle);
    foreach (ids[rank]) begin
      real measured;
      if (rank >= 10) break;
      measured = load(ids[rank]);
      $display("  %2d %-52s %6.3f %6.3f", rank + 1, points[ids[rank]].name, measured,
               measured * scale);
    end
  endfunction

  // Fills and their victims, from the Allocates and LockVictims that leave the locators and the
  // victim reports that reach them. At most one victim choice is pending per bank and set, so a
  // report is matched to the command pending in its bank endpoint and set.
  typedef enum int {
    PENDING_ALLOCATE,
    PENDING_LOCK_VICTIM
  } pending_e;

  typedef struct {
    pending_e kind;
    longint unsigned cycle;
  } pending_t;

  static pending_t pending[longint unsigned];
  static int unsigned empty_victims[longint unsigned];
  static longint unsigned recent_fills;
  static longint unsigned recent_evicting;
  static int unsigned window_fills;
  static int unsigned window_evicting;
  static int unsigned unmatched_reports;
  static int unsigned doubled_commands;

  static function longint unsigned choice_key(int unsigned endpoint, int unsigned set);
    return longint'(endpoint) * 1024 + longint'(set);
  endfunction

  static function void victim_command(int unsigned endpoint, int unsigned set, bit allocate);
    longint unsigned key;
    pending_t entry;
    key = choice_key(endpoint, set);
    if (pending.exists(key)) doubled_commands++;
    entry.kind   = allocate ? PENDING_ALLOCATE : PENDING_LOCK_VICTIM;
    entry.cycle  = tb_cycle;
    pending[key] = entry;
  endfunction

  static function void victim_report(int unsigned endpoint, int unsigned set, bit valid_line);
    longint unsigned key;
    key = choice_key(endpoint, set);
    if (!pending.exists(key)) begin
      unmatched_reports++;
      return;
    end
    if (pending[key].kind == PENDING_ALLOCATE) begin
      if (!valid_line) begin
        if (!empty_victims.exists(key)) empty_victims[key] = 0;
        empty_victims[key]++;
      end
      recent_fills = valid_line ? recent_fills + 1 : 0;
      if (enabled && pending[key].cycle >= window_start && pending[key].cycle < window_end) begin
        window_fills++;
        if (valid_line) window_evicting++;
      end
    end
    pending.delete(key);
  endfunction

  // every bank and set that took a fill has had all its ways filled from empty, and the last
  // fills in a row all evicted
  static function bit sets_full(int unsigned ways, int unsigned in_a_row);
    if (empty_victims.size() == 0 || recent_fills < longint'(in_a_row)) return 0;
    foreach (empty_victims[key]) if (empty_victims[key] < ways) return 0;
    return 1;
  endfunction

  static function void fill_report();
    $display(
        "fills allocated in the window %0d, with a valid victim %0d; bank sets filled %0d; victim reports without a command %0d; commands over a pending choice %0d; choices still pending %0d",
        window_fills, window_evicting, empty_victims.size(), unmatched_reports, doubled_commands,
        pending.size());
  endfunction
endclass
