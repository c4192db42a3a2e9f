module tb_mesh_harness
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter string LABEL = "8 cores, 4 banksets"
) (
    input  logic clk_i,
    output logic done_o
);

  // flat endpoint numbering of the testbench
  localparam int unsigned YARD_BASE = 8;
  localparam int unsigned HUB_BASE = 40;
  localparam int unsigned LOCATOR_BASE = 56;
  localparam int unsigned MIGRATION_BASE = 60;
  localparam int unsigned MEM_BASE = 64;
  localparam int unsigned MAINT_PORT = 68;
  localparam int unsigned PORTS = 69;
  localparam int unsigned MEM_SIDES = 2;

  localparam longint unsigned FLIT_WAIT_LIMIT = 2000;
  localparam longint unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned TAG_PORT_W = 8;
  localparam int unsigned TAG_SEQ_W = 32;
  localparam int unsigned SNOOP_SEQ_W = 12;

  // budget from the accepted near probe, in cycles after the adapter's transfer
  localparam longint unsigned HUB_FORWARD_BUDGET = 4;
  localparam longint unsigned HUB_RETURN_BUDGET = 4;
  localparam longint unsigned YARD_BUDGET = 0;
  localparam longint unsigned HOP_CYCLES = 2;
  localparam int unsigned STREAM_FLITS = 16;

  typedef struct {
    cm_flit_t flit;
    longint unsigned sent;
  } expected_t;

  typedef enum int unsigned {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_RESET_NOISE
  } mode_e;

  logic rst_n;
  longint unsigned cycle;
  mode_e mode;
  int unsigned inject_percent;
  int unsigned ready_percent;

  logic [NUM_CLASSES-1:0] tx_valid[PORTS];
  cm_flit_t tx_flit[PORTS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] tx_ready[PORTS];
  logic rx_valid[PORTS];
  cm_flit_t rx_flit[PORTS];
  logic [NUM_CLASSES-1:0] rx_ready[PORTS];

  longint unsigned tx_wait[PORTS][NUM_CLASSES];
  int unsigned flit_sequence[PORTS][NUM_CLASSES];
  cm_flit_t pending[PORTS][NUM_CLASSES][$];
  expected_t expected[int][$];
  int unsigned outstanding;
  longint unsigned delivered;
  longint unsigned last_latency[int];
  longint unsigned first_delivery[int];
  longint unsigned last_delivery[int];
  cm_ep_t destinations[$];

  // mesh-shaped signals
  logic [NUM_CLASSES-1:0] core_tx_valid[MAX_CORES];
  cm_flit_t core_tx_flit[MAX_CORES][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] core_tx_ready[MAX_CORES];
  logic core_rx_valid[MAX_CORES][CORE_INTAKES];
  cm_flit_t core_rx_flit[MAX_CORES][CORE_INTAKES];
  logic [NUM_CLASSES-1:0] core_rx_ready[MAX_CORES][CORE_INTAKES];

  // the local intake of each adapter, a second sink of its port
  logic local_rx_valid[MAX_CORES];
  cm_flit_t local_rx_flit[MAX_CORES];
  logic [NUM_CLASSES-1:0] local_rx_ready[MAX_CORES];
  logic [NUM_CLASSES-1:0] yard_tx_valid[MAX_CORES][MAX_BANKSETS];
  cm_flit_t yard_tx_flit[MAX_CORES][MAX_BANKSETS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] yard_tx_ready[MAX_CORES][MAX_BANKSETS];
  logic yard_rx_valid[MAX_CORES][MAX_BANKSETS];
  cm_flit_t yard_rx_flit[MAX_CORES][MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] yard_rx_ready[MAX_CORES][MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] hub_tx_valid[MAX_BANKSETS][HUB_SUBBANKS];
  cm_flit_t hub_tx_flit[MAX_BANKSETS][HUB_SUBBANKS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] hub_tx_ready[MAX_BANKSETS][HUB_SUBBANKS];
  logic hub_rx_valid[MAX_BANKSETS][HUB_SUBBANKS];
  cm_flit_t hub_rx_flit[MAX_BANKSETS][HUB_SUBBANKS];
  logic [NUM_CLASSES-1:0] hub_rx_ready[MAX_BANKSETS][HUB_SUBBANKS];
  logic [NUM_CLASSES-1:0] locator_tx_valid[MAX_BANKSETS];
  cm_flit_t locator_tx_flit[MAX_BANKSETS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] locator_tx_ready[MAX_BANKSETS];
  logic locator_rx_valid[MAX_BANKSETS];
  cm_flit_t locator_rx_flit[MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] locator_rx_ready[MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] migration_tx_valid[MAX_BANKSETS];
  cm_flit_t migration_tx_flit[MAX_BANKSETS][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] migration_tx_ready[MAX_BANKSETS];
  logic migration_rx_valid[MAX_BANKSETS];
  cm_flit_t migration_rx_flit[MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] migration_rx_ready[MAX_BANKSETS];
  logic [NUM_CLASSES-1:0] mem_tx_valid[MEM_PORTS][MEM_SIDES];
  cm_flit_t mem_tx_flit[MEM_PORTS][MEM_SIDES][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] mem_tx_ready[MEM_PORTS][MEM_SIDES];
  logic mem_rx_valid[MEM_PORTS][MEM_SIDES];
  cm_flit_t mem_rx_flit[MEM_PORTS][MEM_SIDES];
  logic [NUM_CLASSES-1:0] mem_rx_ready[MEM_PORTS][MEM_SIDES];

  // flat ports to the mesh arrays
  for (genvar core = 0; core < MAX_CORES; core++) begin : g_core
    assign core_tx_valid[core] = tx_valid[core];
    assign core_tx_flit[core] = tx_flit[core];
    assign tx_ready[core] = core_tx_ready[core];
    assign rx_valid[core] = core_rx_valid[core][INTAKE_MESH];
    assign rx_flit[core] = core_rx_flit[core][INTAKE_MESH];
    assign core_rx_ready[core][INTAKE_MESH] = rx_ready[core];
    assign local_rx_valid[core] = core_rx_valid[core][INTAKE_LOCAL];
    assign local_rx_flit[core] = core_rx_flit[core][INTAKE_LOCAL];
    assign core_rx_ready[core][INTAKE_LOCAL] = local_rx_ready[core];
    for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_yard
      localparam int unsigned PORT = YARD_BASE + core * MAX_BANKSETS + bankset;
      assign yard_tx_valid[core][bankset] = tx_valid[PORT];
      assign yard_tx_flit[core][bankset] = tx_flit[PORT];
      assign tx_ready[PORT] = yard_tx_ready[core][bankset];
      assign rx_valid[PORT] = yard_rx_valid[core][bankset];
      assign rx_flit[PORT] = yard_rx_flit[core][bankset];
      assign yard_rx_ready[core][bankset] = rx_ready[PORT];
    end
  end

  for (genvar bankset = 0; bankset < MAX_BANKSETS; bankset++) begin : g_bankset
    for (genvar subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin : g_hub
      localparam int unsigned PORT = HUB_BASE + bankset * HUB_SUBBANKS + subbank;
      assign hub_tx_valid[bankset][subbank] = tx_valid[PORT];
      assign hub_tx_flit[bankset][subbank] = tx_flit[PORT];
      assign tx_ready[PORT] = hub_tx_ready[bankset][subbank];
      assign rx_valid[PORT] = hub_rx_valid[bankset][subbank];
      assign rx_flit[PORT] = hub_rx_flit[bankset][subbank];
      assign hub_rx_ready[bankset][subbank] = rx_ready[PORT];
    end
    assign locator_tx_valid[bankset] = tx_valid[LOCATOR_BASE+bankset];
    assign locator_tx_flit[bankset] = tx_flit[LOCATOR_BASE+bankset];
    assign tx_ready[LOCATOR_BASE+bankset] = locator_tx_ready[bankset];
    assign rx_valid[LOCATOR_BASE+bankset] = locator_rx_valid[bankset];
    assign rx_flit[LOCATOR_BASE+bankset] = locator_rx_flit[bankset];
    assign locator_rx_ready[bankset] = rx_ready[LOCATOR_BASE+bankset];
    assign migration_tx_valid[bankset] = tx_valid[MIGRATION_BASE+bankset];
    assign migration_tx_flit[bankset] = tx_flit[MIGRATION_BASE+bankset];
    assign tx_ready[MIGRATION_BASE+bankset] = migration_tx_ready[bankset];
    assign rx_valid[MIGRATION_BASE+bankset] = migration_rx_valid[bankset];
    assign rx_flit[MIGRATION_BASE+bankset] = migration_rx_flit[bankset];
    assign migration_rx_ready[bankset] = rx_ready[MIGRATION_BASE+bankset];
  end

  for (genvar mem = 0; mem < MEM_PORTS; mem++) begin : g_mem
    for (genvar side = 0; side < MEM_SIDES; side++) begin : g_side
      localparam int unsigned PORT = MEM_BASE + mem * MEM_SIDES + side;
      assign mem_tx_valid[mem][side] = tx_valid[PORT];
      assign mem_tx_flit[mem][side] = tx_flit[PORT];
      assign tx_ready[PORT] = mem_tx_ready[mem][side];
      assign rx_valid[PORT] = mem_rx_valid[mem][side];
      assign rx_flit[PORT] = mem_rx_flit[mem][side];
      assign mem_rx_ready[mem][side] = rx_ready[PORT];
    end
  end

  cm_mesh #(
      .NUM_CORES(NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB(BANK_KB)
  ) u_mesh (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_tx_valid_i(core_tx_valid),
      .core_tx_flit_i(core_tx_flit),
      .core_tx_ready_o(core_tx_ready),
      .core_rx_valid_o(core_rx_valid),
      .core_rx_flit_o(core_rx_flit),
      .core_rx_ready_i(core_rx_ready),
      .yard_tx_valid_i(yard_tx_valid),
      .yard_tx_flit_i(yard_tx_flit),
      .yard_tx_ready_o(yard_tx_ready),
      .yard_rx_valid_o(yard_rx_valid),
      .yard_rx_flit_o(yard_rx_flit),
      .yard_rx_ready_i(yard_rx_ready),
      .hub_tx_valid_i(hub_tx_valid),
      .hub_tx_flit_i(hub_tx_flit),
      .hub_tx_ready_o(hub_tx_ready),
      .hub_rx_valid_o(hub_rx_valid),
      .hub_rx_flit_o(hub_rx_flit),
      .hub_rx_ready_i(hub_rx_ready),
      .locator_tx_valid_i(locator_tx_valid),
      .locator_tx_flit_i(locator_tx_flit),
      .locator_tx_ready_o(locator_tx_ready),
      .locator_rx_valid_o(locator_rx_valid),
      .locator_rx_flit_o(locator_rx_flit),
      .locator_rx_ready_i(locator_rx_ready),
      .migration_tx_valid_i(migration_tx_valid),
      .migration_tx_flit_i(migration_tx_flit),
      .migration_tx_ready_o(migration_tx_ready),
      .migration_rx_valid_o(migration_rx_valid),
      .migration_rx_flit_o(migration_rx_flit),
      .migration_rx_ready_i(migration_rx_ready),
      .mem_tx_valid_i(mem_tx_valid),
      .mem_tx_flit_i(mem_tx_flit),
      .mem_tx_ready_o(mem_tx_ready),
      .mem_rx_valid_o(mem_rx_valid),
      .mem_rx_flit_o(mem_rx_flit),
      .mem_rx_ready_i(mem_rx_ready),
      .maint_tx_valid_i(tx_valid[MAINT_PORT]),
      .maint_tx_flit_i(tx_flit[MAINT_PORT]),
      .maint_tx_ready_o(tx_ready[MAINT_PORT]),
      .maint_rx_valid_o(rx_valid[MAINT_PORT]),
      .maint_rx_flit_o(rx_flit[MAINT_PORT]),
      .maint_rx_ready_i(rx_ready[MAINT_PORT])
  );

  // endpoint map of the testbench
  function automatic cm_ep_t port_endpoint(input int unsigned port);
    cm_ep_t ep;
    if (port < YARD_BASE) begin
      ep = ep_core(cm_core_t'(port));
    end else if (port < HUB_BASE) begin
      ep = cm_ep_t'(port);
    end else if (port < LOCATOR_BASE) begin
      ep = ep_hub(cm_bankset_t'((port - HUB_BASE) / HUB_SUBBANKS));
    end else if (port < MIGRATION_BASE) begin
      ep = ep_locator(cm_bankset_t'(port - LOCATOR_BASE));
    end else if (port < MEM_BASE) begin
      ep = ep_migration(cm_bankset_t'(port - MIGRATION_BASE));
    end else if (port < MAINT_PORT) begin
      ep = ep_mem(1'((port - MEM_BASE) / MEM_SIDES));
    end else begin
      ep = EP_MAINT;
    end
    return ep;
  endfunction

  function automatic bit port_present(input int unsigned port);
    bit present;
    if (port < YARD_BASE) begin
      present = port < NUM_CORES;
    end else if (port < HUB_BASE) begin
      present = (port - YARD_BASE) / MAX_BANKSETS < NUM_CORES &&
          (port - YARD_BASE) % MAX_BANKSETS < NUM_BANKSETS;
    end else if (port < LOCATOR_BASE) begin
      present = (port - HUB_BASE) / HUB_SUBBANKS < NUM_BANKSETS;
    end else if (port < MIGRATION_BASE) begin
      present = port - LOCATOR_BASE < NUM_BANKSETS;
    end else if (port < MEM_BASE) begin
      present = port - MIGRATION_BASE < NUM_BANKSETS;
    end else begin
      present = 1'b1;
    end
    return present;
  endfunction

  function automatic bit port_in_hub(input int unsigned port);
    return port >= HUB_BASE && port < MEM_BASE;
  endfunction

  // both ports of a memory interface receive for the same endpoint
  function automatic int unsigned receive_key(input int unsigned port);
    if (port >= MEM_BASE && port < MAINT_PORT) begin
      return MEM_BASE + ((port - MEM_BASE) / MEM_SIDES) * MEM_SIDES;
    end
    return port;
  endfunction

  function automatic int unsigned destination_key(input cm_ep_t dst, input cm_laddr_t addr);
    int unsigned key;
    if (dst < EP_HUB_BASE) begin
      key = int'(dst);
    end else if (dst < EP_LOC_BASE) begin
      key = HUB_BASE + int'(dst - EP_HUB_BASE) * HUB_SUBBANKS +
          int'(addr_subbank(addr, NUM_BANKSETS, BANK_KB));
    end else if (dst < EP_MIG_BASE) begin
      key = LOCATOR_BASE + int'(dst - EP_LOC_BASE);
    end else if (dst < EP_MEM_BASE) begin
      key = MIGRATION_BASE + int'(dst - EP_MIG_BASE);
    end else if (dst < EP_MAINT) begin
      key = MEM_BASE + int'(dst - EP_MEM_BASE) * MEM_SIDES;
    end else begin
      key = MAINT_PORT;
    end
    return key;
  endfunction

  function automatic int flow_key(input int unsigned source_port, input int unsigned receive,
                                  input int unsigned cls);
    return int'((source_port * PORTS + receive) * NUM_CLASSES + cls);
  endfunction

  // route the fabric must write, from the node map
  function automatic cm_router_t expected_route(input int unsigned source_port, input cm_ep_t src,
                                                input cm_ep_t dst);
    if (port_in_hub(source_port)) begin
      return ep_in_hub(dst) ? HUB_ROUTER[BANKSET_W'(dst-EP_HUB_BASE)] : ep_router(dst, NUM_CORES);
    end
    return ep_in_hub(dst) ? ep_center(src, NUM_CORES) : ep_router(dst, NUM_CORES);
  endfunction

  function automatic int unsigned hops(input cm_router_t from, input cm_router_t to);
    int dx;
    int dy;
    dx = int'(from % MESH_DIM) - int'(to % MESH_DIM);
    dy = int'(from / MESH_DIM) - int'(to / MESH_DIM);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  function automatic cm_op_e random_op(input int unsigned cls);
    int unsigned pick;
    pick = $urandom;
    case (cls)
      CLASS_REQ: return cm_op_e'(pick % 14);
      CLASS_SNP: return cm_op_e'(16 + pick % 3);
      default:   return cm_op_e'(24 + pick % 20);
    endcase
  endfunction

  function automatic cm_flit_t random_flit(input int unsigned port, input int unsigned cls);
    logic [FLIT_W+31:0] bits;
    cm_flit_t flit;
    for (int unsigned word = 0; word < FLIT_W / 32 + 1; word++) begin
      bits[word*32+:32] = $urandom;
    end
    flit = bits[FLIT_W-1:0];

    // snoops are built as the coherence engine builds them, other fields zero
    if (cls == CLASS_SNP) begin
      flit = '0;
      flit.hdr.addr = bits[LADDR_W-1:0];
      flit.hdr.core = cm_core_t'($urandom);
      flit.hdr.owner = 1'($urandom);
      flit.hdr.last = 1'($urandom);
    end
    flit.hdr.cls = cm_class_e'(cls);
    flit.hdr.src = port_endpoint(port);
    flit.hdr.op  = random_op(cls);
    flit.hdr.dst = destinations[$urandom%destinations.size()];

    // adapters send many near probes to their own yard banks
    if (port < YARD_BASE && cls == CLASS_REQ && $urandom % 2 == 0) begin
      flit.hdr.op  = OP_REQ_NEAR;
      flit.hdr.dst = ep_yard(cm_core_t'(port), cm_bankset_t'($urandom % NUM_BANKSETS));
    end
    return flit;
  endfunction

  // source port and sequence number go in the data, or in the upper address bits of a snoop
  function automatic cm_flit_t tag_flit(input cm_flit_t flit, input int unsigned port,
                                        input int unsigned number);
    cm_flit_t marked;
    marked = flit;
    if (flit.hdr.cls == CLASS_SNP) begin
      marked.hdr.addr[LADDR_W-1-:TAG_PORT_W] = TAG_PORT_W'(port);
      marked.hdr.addr[LADDR_W-TAG_PORT_W-1-:SNOOP_SEQ_W] = SNOOP_SEQ_W'(number);
    end else begin
      marked.data[TAG_PORT_W-1:0] = TAG_PORT_W'(port);
      marked.data[TAG_PORT_W+:TAG_SEQ_W] = TAG_SEQ_W'(number);
    end
    return marked;
  endfunction

  function automatic int unsigned tag_port(input cm_flit_t flit);
    if (flit.hdr.cls == CLASS_SNP) begin
      return int'(flit.hdr.addr[LADDR_W-1-:TAG_PORT_W]);
    end
    return int'(flit.data[TAG_PORT_W-1:0]);
  endfunction

  function automatic int unsigned tag_sequence(input cm_flit_t flit);
    if (flit.hdr.cls == CLASS_SNP) begin
      return int'(flit.hdr.addr[LADDR_W-TAG_PORT_W-1-:SNOOP_SEQ_W]);
    end
    return int'(flit.data[TAG_PORT_W+:TAG_SEQ_W]);
  endfunction

  function automatic bit is_near_fork(input int unsigned port, input cm_flit_t flit);
    return port < YARD_BASE && flit.hdr.cls == CLASS_REQ && flit.hdr.op == OP_REQ_NEAR &&
        ep_is_yard(flit.hdr.dst) && ep_owner_core(flit.hdr.dst) == cm_core_t'(port);
  endfunction

  function automatic void expect_flit(input int unsigned port, input cm_flit_t flit);
    expected_t entry;
    int key;
    entry.sent = cycle;
    if (is_near_fork(port, flit)) begin
      entry.flit = flit;
      entry.flit.hdr.dst = ep_hub(BANKSET_W'(flit.hdr.dst - EP_YARD_BASE));
      entry.flit.hdr.route = ep_center(flit.hdr.src, NUM_CORES);
      key = flow_key(port, destination_key(entry.flit.hdr.dst, flit.hdr.addr), flit.hdr.cls);
      expected[key].push_back(entry);
      outstanding++;
    end
    entry.flit = flit;
    entry.flit.hdr.route = expected_route(port, flit.hdr.src, flit.hdr.dst);
    key = flow_key(port, destination_key(flit.hdr.dst, flit.hdr.addr), flit.hdr.cls);
    expected[key].push_back(entry);
    outstanding++;
  endfunction

  function automatic void clear_expected();
    expected.delete();
    outstanding = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        pending[port][cls].delete();
        tx_wait[port][cls] = 0;
      end
    end
  endfunction

  initial begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (port_present(port)) begin
        destinations.push_back(port_endpoint(port));
      end
    end
  end

  // sources
  task automatic source_step();
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        bit taken;
        bit load;
        cm_flit_t flit;
        taken = tx_valid[port][cls] && tx_ready[port][cls];
        if (!rst_n || mode == MODE_RESET_NOISE || !port_present(port)) begin
          if (tx_ready[port][cls]) begin
            $fatal(1, "[%s] port %0d class %0d accepted a flit while absent or in reset", LABEL,
                   port, cls);
          end
          flit = random_flit(port, cls);
          flit = tag_flit(flit, port, flit_sequence[port][cls]);
          flit_sequence[port][cls]++;
          tx_valid[port][cls] <= 1'($urandom % 2);
          tx_flit[port][cls]  <= flit;
          continue;
        end
        if (taken) begin
          expect_flit(port, tx_flit[port][cls]);
          tx_wait[port][cls] = 0;
        end else if (tx_valid[port][cls]) begin
          tx_wait[port][cls]++;
          if (tx_wait[port][cls] > FLIT_WAIT_LIMIT) begin
            $fatal(1, "[%s] port %0d class %0d waited %0d cycles for the fabric", LABEL, port, cls,
                   tx_wait[port][cls]);
          end
        end
        if (taken || !tx_valid[port][cls]) begin
          load = 1'b0;
          if (pending[port][cls].size() != 0) begin
            flit = pending[port][cls].pop_front();
            load = 1'b1;
          end else if (mode == MODE_RANDOM && $urandom % 100 < inject_percent) begin
            flit = random_flit(port, cls);
            load = 1'b1;
          end
          if (load) begin
            flit = tag_flit(flit, port, flit_sequence[port][cls]);
            flit_sequence[port][cls]++;
            tx_flit[port][cls] <= flit;
          end
          tx_valid[port][cls] <= load;
        end
      end
    end
  endtask

  // one flit taken by the sink of a port
  function automatic void sink(input int unsigned port, input cm_flit_t flit,
                               input logic [NUM_CLASSES-1:0] ready);
    int key;
    int unsigned source_port;
    if (!rst_n || !port_present(port)) begin
      $fatal(1, "[%s] port %0d received a flit while absent or in reset", LABEL, port);
    end
    if (!ready[flit.hdr.cls]) begin
      $fatal(1, "[%s] port %0d received class %0d while not ready", LABEL, port, flit.hdr.cls);
    end
    if (flit.hdr.dst != port_endpoint(port)) begin
      $fatal(1, "[%s] port %0d (endpoint %0d) received a flit for endpoint %0d", LABEL, port,
             port_endpoint(port), flit.hdr.dst);
    end
    source_port = tag_port(flit);
    key = flow_key(source_port, receive_key(port), flit.hdr.cls);
    if (!expected.exists(key) || expected[key].size() == 0) begin
      $fatal(1, "[%s] port %0d received an unexpected flit from port %0d class %0d seq %0d", LABEL,
             port, source_port, flit.hdr.cls, tag_sequence(flit));
    end
    if (expected[key][0].flit !== flit) begin
      $display("[%s] expected %h", LABEL, expected[key][0].flit);
      $display("[%s] received %h", LABEL, flit);
      $fatal(1, "[%s] port %0d flow from port %0d class %0d out of order or corrupted", LABEL,
             port, source_port, flit.hdr.cls);
    end
    last_latency[receive_key(port)] = cycle - expected[key][0].sent;
    if (!first_delivery.exists(receive_key(port))) begin
      first_delivery[receive_key(port)] = cycle;
    end
    last_delivery[receive_key(port)] = cycle;
    void'(expected[key].pop_front());
    outstanding--;
    delivered++;
  endfunction

  // sinks, the response class is always ready
  // A flit can arrive in the cycle it is sent, so the sources record it before the sinks look.
  always @(posedge clk_i) begin
    source_step();
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (rx_valid[port]) begin
        sink(port, rx_flit[port], rx_ready[port]);
      end
    end
    for (int unsigned core = 0; core < MAX_CORES; core++) begin
      if (local_rx_valid[core]) begin
        sink(core, local_rx_flit[core], local_rx_ready[core]);
      end
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        rx_ready[port][cls] <= cls == CLASS_RSP || $urandom % 100 < ready_percent;
      end
    end
    for (int unsigned core = 0; core < MAX_CORES; core++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        local_rx_ready[core][cls] <= cls == CLASS_RSP || $urandom % 100 < ready_percent;
      end
    end
  end

  // every accepted flit arrives within the limit
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle % 128 == 0) begin
      foreach (expected[key]) begin
        if (expected[key].size() != 0 && cycle - expected[key][0].sent > FLIT_WAIT_LIMIT) begin
          $fatal(1, "[%s] flow %0d: flit sent in cycle %0d not delivered by cycle %0d", LABEL, key,
                 expected[key][0].sent, cycle);
        end
      end
    end
  end

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic drain();
    longint unsigned start;
    start = cycle;
    forever begin
      bit busy;
      @(posedge clk_i);
      busy = outstanding != 0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if (port_present(port) && (tx_valid[port][cls] || pending[port][cls].size() != 0)) begin
            busy = 1'b1;
          end
        end
      end
      if (!busy) begin
        break;
      end
      if (cycle - start > DRAIN_LIMIT) begin
        $fatal(1, "[%s] fabric did not drain: %0d flits outstanding", LABEL, outstanding);
      end
    end
    idle(8);
    if (outstanding != 0) begin
      $fatal(1, "[%s] %0d flits lost", LABEL, outstanding);
    end
  endtask

  task automatic reset_mesh(input int unsigned cycles);
    @(negedge clk_i);
    rst_n = 1'b0;
    mode  = MODE_RESET_NOISE;
    clear_expected();
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  // one flit on an idle fabric, returns the cycles from transfer to delivery
  task automatic measure(input int unsigned port, input int unsigned cls, input cm_ep_t dst,
                         input cm_op_e op, input cm_laddr_t addr, input int unsigned key,
                         output longint unsigned latency);
    cm_flit_t flit;
    flit = random_flit(port, cls);
    flit.hdr.dst = dst;
    flit.hdr.op = op;
    flit.hdr.addr = addr;
    last_latency.delete();
    pending[port][cls].push_back(flit);
    drain();
    if (!last_latency.exists(key)) begin
      $fatal(1, "[%s] no delivery at port %0d", LABEL, key);
    end
    latency = last_latency[key];
  endtask

  // back-to-back flits of one source and class on an idle fabric, returns the cycles from the
  // first delivery to the last
  task automatic stream(input int unsigned port, input int unsigned cls, input cm_ep_t dst,
                        input cm_laddr_t addr, input int unsigned key,
                        output longint unsigned span);
    for (int unsigned index = 0; index < STREAM_FLITS; index++) begin
      cm_flit_t flit;
      flit = random_flit(port, cls);
      flit.hdr.dst = dst;
      flit.hdr.addr = addr;
      pending[port][cls].push_back(flit);
    end
    first_delivery.delete();
    last_delivery.delete();
    drain();
    if (!first_delivery.exists(key)) begin
      $fatal(1, "[%s] no delivery at port %0d", LABEL, key);
    end
    span = last_delivery[key] - first_delivery[key];
  endtask

  task automatic check_latency(input string path, input longint unsigned measured,
                               input longint unsigned budget);
    if (measured != budget) begin
      $fatal(1, "[%s] %s took %0d cycles, the budget gives %0d", LABEL, path, measured, budget);
    end
  endtask

  task automatic latency_phase();
    longint unsigned latency;
    longint unsigned hub_latency;
    longint unsigned yard_worst;
    longint unsigned hub_worst;
    longint unsigned return_worst;
    longint unsigned local_worst;
    longint unsigned far_min;
    longint unsigned far_max;
    longint unsigned mem_min;
    longint unsigned mem_max;
    longint unsigned span_worst;
    cm_laddr_t addr;
    mode = MODE_IDLE;
    ready_percent = 100;
    drain();
    yard_worst = 0;
    hub_worst = 0;
    return_worst = 0;
    local_worst = 0;

    // near probe: yard over the local path and hub copy through the mesh, same cycle
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
        for (int unsigned subbank = 0; subbank < HUB_SUBBANKS; subbank++) begin
          addr = cm_laddr_t'($urandom);
          addr[bankset_field_w(NUM_BANKSETS)+:SUBBANK_W] = SUBBANK_W'(subbank);
          measure(core, CLASS_REQ, ep_yard(cm_core_t'(core), cm_bankset_t'(bankset)), OP_REQ_NEAR,
                  addr, YARD_BASE + core * MAX_BANKSETS + bankset, latency);
          hub_latency = last_latency[HUB_BASE+bankset*HUB_SUBBANKS+subbank];
          check_latency("adapter to own yard bank", latency, YARD_BUDGET);
          check_latency("adapter to hub sub-bank", hub_latency, HUB_FORWARD_BUDGET);
          yard_worst = latency > yard_worst ? latency : yard_worst;
          hub_worst  = hub_latency > hub_worst ? hub_latency : hub_worst;

          measure(HUB_BASE + bankset * HUB_SUBBANKS + subbank, CLASS_RSP, ep_core(cm_core_t'(core)),
                  OP_RSP_DATA, addr, core, latency);
          check_latency("hub sub-bank to adapter", latency, HUB_RETURN_BUDGET);
          return_worst = latency > return_worst ? latency : return_worst;

          measure(YARD_BASE + core * MAX_BANKSETS + bankset, CLASS_RSP, ep_core(cm_core_t'(core)),
                  OP_RSP_DATA, addr, core, latency);
          check_latency("yard bank to own adapter", latency, YARD_BUDGET);
          local_worst = latency > local_worst ? latency : local_worst;
        end
      end
    end
    $display("[%s] latency adapter -> own yard bank (local path): %0d cycles at most", LABEL,
             yard_worst);
    $display("[%s] latency adapter -> hub sub-bank (near probe copy): %0d cycles at most", LABEL,
             hub_worst);
    $display("[%s] latency hub sub-bank -> adapter: %0d cycles at most", LABEL, return_worst);
    $display("[%s] latency yard bank -> own adapter (local path): %0d cycles at most", LABEL,
             local_worst);

    // far yard banks, every router pair of the cores
    far_min = '1;
    far_max = 0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      for (int unsigned other = 0; other < NUM_CORES; other++) begin
        cm_router_t from;
        cm_router_t to;
        if (other == core) begin
          continue;
        end
        from = ep_router(ep_core(cm_core_t'(core)), NUM_CORES);
        to   = ep_router(ep_core(cm_core_t'(other)), NUM_CORES);
        measure(core, CLASS_REQ, ep_yard(cm_core_t'(other), '0), OP_REQ_FWD, '0,
                YARD_BASE + other * MAX_BANKSETS, latency);
        check_latency("adapter to far yard bank", latency, HOP_CYCLES * (hops(from, to) + 1));
        far_min = latency < far_min ? latency : far_min;
        far_max = latency > far_max ? latency : far_max;
      end
    end
    $display("[%s] latency adapter -> far yard bank: %0d to %0d cycles, %0d cycles per hop", LABEL,
             far_min, far_max, HOP_CYCLES);

    // memory corners to yard banks
    mem_min = '1;
    mem_max = 0;
    for (int unsigned mem = 0; mem < MEM_PORTS; mem++) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        for (int unsigned side = 0; side < MEM_SIDES; side++) begin
          cm_router_t to;
          to = ep_router(ep_core(cm_core_t'(core)), NUM_CORES);
          measure(MEM_BASE + mem * MEM_SIDES + side, CLASS_RSP, ep_yard(
                  cm_core_t'(core), cm_bankset_t'(mem)), OP_FILL, '0,
                  YARD_BASE + core * MAX_BANKSETS + mem, latency);
          check_latency("memory corner to yard bank", latency, HOP_CYCLES * (hops(
                        MEM_ROUTER[mem], to) + 1));
          mem_min = latency < mem_min ? latency : mem_min;
          mem_max = latency > mem_max ? latency : mem_max;
        end
      end
    end
    $display("[%s] latency memory corner -> yard bank: %0d to %0d cycles", LABEL, mem_min, mem_max);

    // streams that turn inside a hub group, one flit per cycle
    span_worst = 0;
    for (int unsigned bankset = 0; bankset < NUM_BANKSETS; bankset++) begin
      longint unsigned span;
      addr = cm_laddr_t'($urandom);
      addr[bankset_field_w(NUM_BANKSETS)+:SUBBANK_W] = SUBBANK_W'(1);
      stream(HUB_BASE + bankset * HUB_SUBBANKS, CLASS_RSP, ep_locator(cm_bankset_t'(bankset)), addr,
             LOCATOR_BASE + bankset, span);
      check_latency("hub sub-bank stream to its locator", span, STREAM_FLITS - 1);
      stream(LOCATOR_BASE + bankset, CLASS_REQ, ep_hub(cm_bankset_t'(bankset)), addr,
             HUB_BASE + bankset * HUB_SUBBANKS + 1, span);
      check_latency("locator stream to a sub-bank of its group", span, STREAM_FLITS - 1);
      span_worst = span > span_worst ? span : span_worst;
    end
    $display("[%s] streams inside a hub group: %0d flits delivered in %0d cycles at most", LABEL,
             STREAM_FLITS, span_worst + 1);
  endtask

  // credits are all back once the fabric is empty
  logic [ROUTERS-1:0] router_credits_full;
  logic [MAX_CORES-1:0] node_credits_full;
  logic [cm_mesh_pkg::CENTER_PORTS-1:0] switch_credits_full;
  logic [MEM_PORTS*MEM_SIDES:0] endpoint_credits_full;
  logic credits_full;

  for (genvar router = 0; router < ROUTERS; router++) begin : g_router_credit
    localparam int unsigned LOCALS = (router == 32'(ROUTER_MAINT) ||
                                      router == 32'(ROUTER_SPARE)) ? 1 : 2;
    localparam int unsigned OUTPUTS = cm_mesh_pkg::DIRECTIONS + LOCALS;
    logic [OUTPUTS*NUM_CLASSES-1:0] full;
    for (genvar out = 0; out < OUTPUTS; out++) begin : g_out
      for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
        assign full[out*NUM_CLASSES+vc] =
            32'(u_mesh.g_router[router].u_router.g_output[out].g_credit[vc].credit_count) ==
            VC_DEPTH;
      end
    end
    assign router_credits_full[router] = &full;
  end

  for (genvar slot = 0; slot < MAX_CORES; slot++) begin : g_node_credit
    if (NUM_CORES == MAX_CORES || slot % 2 == 0) begin : g_node
      logic [cm_mesh_pkg::MAX_LOCAL*NUM_CLASSES-1:0] full;
      for (genvar side = 0; side < cm_mesh_pkg::MAX_LOCAL; side++) begin : g_side
        for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
          assign full[side*NUM_CLASSES+vc] =
              32'(u_mesh.g_slot[slot].g_node.u_node.g_inject[side].g_credit[vc].credit_count) ==
              VC_DEPTH;
        end
      end
      assign node_credits_full[slot] = &full;
    end else begin : g_empty
      assign node_credits_full[slot] = 1'b1;
    end
  end

  for (genvar port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin : g_switch_credit
    logic [NUM_CLASSES-1:0] full;
    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
      assign full[vc] =
          32'(u_mesh.u_hub_switch.g_center_out[port].g_credit[vc].credit_count) == VC_DEPTH;
    end
    assign switch_credits_full[port] = &full;
  end

  for (genvar mem = 0; mem < MEM_PORTS; mem++) begin : g_mem_credit
    for (genvar side = 0; side < MEM_SIDES; side++) begin : g_side
      logic [NUM_CLASSES-1:0] full;
      for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
        assign full[vc] =
            32'(u_mesh.g_mem[mem].g_side[side].u_endpoint.g_credit[vc].credit_count) == VC_DEPTH;
      end
      assign endpoint_credits_full[mem*MEM_SIDES+side] = &full;
    end
  end

  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_maint_credit
    logic full;
    assign full = 32'(u_mesh.u_maint.g_credit[vc].credit_count) == VC_DEPTH;
  end

  assign endpoint_credits_full[MEM_PORTS*MEM_SIDES] = g_maint_credit[0].full &&
      g_maint_credit[1].full && g_maint_credit[2].full;
  assign credits_full = &router_credits_full && &node_credits_full && &switch_credits_full &&
      &endpoint_credits_full;

  // hub switch cases that random traffic must reach
  localparam int unsigned SWITCH_SOURCES = MAX_BANKSETS * (cm_mesh_pkg::HUB_SUBBANKS + 3);

  longint unsigned refills[NUM_CLASSES];
  longint unsigned pops_beside_grant;
  longint unsigned last_credit_held[NUM_CLASSES];

  initial begin
    pops_beside_grant = 0;
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      refills[vc] = 0;
      last_credit_held[vc] = 0;
    end
  end

  logic [NUM_CLASSES-1:0] switch_refill[SWITCH_SOURCES];
  logic switch_pop_beside_grant[SWITCH_SOURCES];

  for (genvar source = 0; source < SWITCH_SOURCES; source++) begin : g_switch_source
    assign switch_refill[source] = u_mesh.u_hub_switch.g_source[source].refill_class;
    assign switch_pop_beside_grant[source] = u_mesh.u_hub_switch.turn_pop[source] &&
        u_mesh.u_hub_switch.source_class[source] != '0;
  end

  logic [NUM_CLASSES-1:0] switch_last_credit[cm_mesh_pkg::CENTER_PORTS];

  // a flit waits in the output register of a center port while its class has no credit left
  for (genvar port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin : g_switch_port
    for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
      assign switch_last_credit[port][vc] = u_mesh.center_out_valid[port] &&
          u_mesh.center_out_flit[port].hdr.cls == cm_class_e'(vc) &&
          !u_mesh.u_hub_switch.credit_available[port][vc];
    end
  end

  // a center port sends in the cycle after its choice a flit of the class whose credit it took
  logic [NUM_CLASSES-1:0] switch_take[cm_mesh_pkg::CENTER_PORTS];
  logic [NUM_CLASSES-1:0] switch_take_before[cm_mesh_pkg::CENTER_PORTS];

  for (genvar port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin : g_switch_take
    assign switch_take[port] = u_mesh.u_hub_switch.g_center_out[port].take;
  end

  always @(posedge clk_i) begin
    for (int unsigned port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin
      if (rst_n) begin
        if (u_mesh.center_out_valid[port] !== (switch_take_before[port] != '0) ||
            (u_mesh.center_out_valid[port] &&
             switch_take_before[port] != NUM_CLASSES'(1) << u_mesh.center_out_flit[port].hdr.cls)) begin
          $fatal(1, "[%s] switch port %0d sent valid %b class %0d after taking credits %b", LABEL,
                 port, u_mesh.center_out_valid[port], u_mesh.center_out_flit[port].hdr.cls,
                 switch_take_before[port]);
        end
        switch_take_before[port] = switch_take[port];
      end else begin
        switch_take_before[port] = '0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned source = 0; source < SWITCH_SOURCES; source++) begin
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          if (switch_refill[source][vc]) refills[vc]++;
        end
        if (switch_pop_beside_grant[source]) pops_beside_grant++;
      end
      for (int unsigned port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
          if (switch_last_credit[port][vc]) last_credit_held[vc]++;
        end
      end
    end
  end

  task automatic check_switch_cases();
    $display("[%s] turn register refills by class %0d %0d %0d, pops beside another grant %0d",
             LABEL, refills[CLASS_REQ], refills[CLASS_SNP], refills[CLASS_RSP], pops_beside_grant);
    $display("[%s] center port flits that took the last credit, by class %0d %0d %0d", LABEL,
             last_credit_held[CLASS_REQ], last_credit_held[CLASS_SNP], last_credit_held[CLASS_RSP]);
    for (int unsigned vc = 0; vc < NUM_CLASSES; vc++) begin
      if (refills[vc] == 0) $fatal(1, "[%s] no turn register refill of class %0d", LABEL, vc);
      if (last_credit_held[vc] == 0) begin
        $fatal(1, "[%s] no center port flit of class %0d took the last credit", LABEL, vc);
      end
    end
    if (pops_beside_grant == 0) begin
      $fatal(1, "[%s] no turn register emptied beside a grant of another class", LABEL);
    end
  endtask

  // cores whose adapter or yard banks reach each switch port, and yard banks at each corner port
  logic [MAX_CORES-1:0] switch_adapters[cm_mesh_pkg::CENTER_PORTS];
  logic [MAX_CORES-1:0] switch_yards[cm_mesh_pkg::CENTER_PORTS];
  logic [MAX_CORES-1:0] corner_yards[MEM_PORTS][MEM_SIDES];

  initial begin
    for (int unsigned port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin
      switch_adapters[port] = '0;
      switch_yards[port] = '0;
    end
    for (int unsigned mem = 0; mem < MEM_PORTS; mem++) begin
      for (int unsigned side = 0; side < MEM_SIDES; side++) begin
        corner_yards[mem][side] = '0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin
        if (u_mesh.center_in_valid[port]) begin
          cm_ep_t src;
          src = u_mesh.center_in_flit[port].hdr.src;
          if (ep_is_core(src)) begin
            switch_adapters[port][ep_owner_core(src)] = 1'b1;
          end else if (ep_is_yard(src)) begin
            switch_yards[port][ep_owner_core(src)] = 1'b1;
          end
        end
      end
      for (int unsigned mem = 0; mem < MEM_PORTS; mem++) begin
        for (int unsigned side = 0; side < MEM_SIDES; side++) begin
          if (mem_rx_valid[mem][side] && ep_is_yard(mem_rx_flit[mem][side].hdr.src)) begin
            corner_yards[mem][side][ep_owner_core(mem_rx_flit[mem][side].hdr.src)] = 1'b1;
          end
        end
      end
    end
  end

  // With eight cores every switch port carries one core, its adapter and its yard banks. With
  // four cores every switch port carries either one core's adapter or its yard banks. The two
  // ports of a memory corner take the yard banks of half the cores each.
  task automatic check_sides();
    for (int unsigned port = 0; port < cm_mesh_pkg::CENTER_PORTS; port++) begin
      int unsigned cores;
      cores = $countones(switch_adapters[port] | switch_yards[port]);
      $display("[%s] switch port %0d: adapters %b, yard banks %b", LABEL, port,
               switch_adapters[port], switch_yards[port]);
      if (cores != 1) begin
        $fatal(1, "[%s] switch port %0d carries %0d cores", LABEL, port, cores);
      end
      if (NUM_CORES == MAX_CORES && switch_adapters[port] != switch_yards[port]) begin
        $fatal(1, "[%s] switch port %0d splits a core from its yard banks", LABEL, port);
      end
      if (NUM_CORES < MAX_CORES && switch_adapters[port] != '0 && switch_yards[port] != '0) begin
        $fatal(1, "[%s] switch port %0d carries both an adapter and yard banks", LABEL, port);
      end
    end
    for (int unsigned mem = 0; mem < MEM_PORTS; mem++) begin
      for (int unsigned side = 0; side < MEM_SIDES; side++) begin
        $display("[%s] memory port %0d side %0d: yard banks of cores %b", LABEL, mem, side,
                 corner_yards[mem][side]);
        if ($countones(corner_yards[mem][side]) != NUM_CORES / MEM_SIDES) begin
          $fatal(1, "[%s] memory port %0d side %0d takes the yard banks of %0d cores", LABEL, mem,
                 side, $countones(corner_yards[mem][side]));
        end
      end
      if ((corner_yards[mem][0] & corner_yards[mem][1]) != '0) begin
        $fatal(1, "[%s] memory port %0d takes one core's yard banks on both sides", LABEL, mem);
      end
    end
  endtask

  task automatic random_phase(input int unsigned cycles, input int unsigned inject,
                              input int unsigned ready);
    inject_percent = inject;
    ready_percent = ready;
    mode = MODE_RANDOM;
    idle(cycles);
  endtask

  initial begin
    longint unsigned delivered_before;

    // a falling edge of the asynchronous reset clears the fabric before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    done_o = 1'b0;
    cycle = 0;
    mode = MODE_IDLE;
    inject_percent = 0;
    ready_percent = 100;
    outstanding = 0;
    delivered = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        flit_sequence[port][cls] = 0;
        tx_wait[port][cls] = 0;
      end
    end
    repeat (4) @(negedge clk_i);
    rst_n = 1'b1;

    latency_phase();

    random_phase(1500, 10, 70);
    random_phase(2500, 100, 50);
    mode = MODE_IDLE;
    drain();
    if (!credits_full) begin
      $fatal(1, "[%s] credits missing after drain", LABEL);
    end
    $display("[%s] random traffic: %0d flits delivered", LABEL, delivered);
    check_sides();
    check_switch_cases();

    // reset under saturation, then traffic from the first cycle after it
    random_phase(300 + $urandom % 200, 100, 50);
    delivered_before = delivered;
    reset_mesh(3 + $urandom % 4);
    random_phase(2000, 100, 40);
    random_phase(1000, 30, 90);
    mode = MODE_IDLE;
    drain();
    if (!credits_full) begin
      $fatal(1, "[%s] credits missing after drain", LABEL);
    end
    $display("[%s] after reset under traffic: %0d flits delivered", LABEL,
             delivered - delivered_before);
    done_o = 1'b1;
  end

endmodule
