Implementation
==============

The design is synthesized for the ASAP7 PDK with Yosys and timed with OpenSTA at 333 MHz (3000 ps)
at the slow corner (SS, 0.63 V, 100 C). ``make synth`` runs the flow and writes its report to
``synth/report.txt`` in the build folder. It runs outside CI and needs ``FLOW_HOME`` to point at
an OpenROAD flow installation, from which the ASAP7 Liberty files are read.

Synthesis
---------

The default build is too large to synthesize in one piece on a shared machine. Its 16 routers
alone exceed two million cells, because every router buffers four flits of 361 bits for each of
three virtual channels on each port. ``make synth`` therefore synthesizes every distinct unit of the
default build once, at the parameters it has in the default build, and times it alone with its
ports constrained as the top level drives and loads them. Instances that differ only in their
identity inputs (core, bankset, bank, router and endpoint numbers) share one netlist. Both memory
interfaces have the same logic, so only port 0 is synthesized.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Top module and parameters
     - Instances in the default build
   * - ``core_port``
     - ``cm_core_port``
     - 8
   * - ``edge_node``
     - ``cm_edge_node``
     - 8
   * - ``router_edge``
     - ``cm_router``, one local port
     - 8 (the edge routers) and the maintenance and spare corners
   * - ``router_center``
     - ``cm_router``, two local ports with bypass
     - 4
   * - ``router_corner``
     - ``cm_router``, two local ports
     - 2 (the memory corners)
   * - ``mesh_endpoint``
     - ``cm_mesh_endpoint``
     - 5 (four memory links and the maintenance link)
   * - ``hub_switch``
     - ``cm_hub_switch``
     - 1
   * - ``bank_yard``
     - ``cm_bank``, HUB = 0
     - 32
   * - ``hub_subbank``
     - ``cm_bank_subbank``, HUB = 1
     - 16 (four in each hub bank)
   * - ``locator``
     - ``cm_locator``
     - 4
   * - ``mem_if``
     - ``cm_mem_if``, PORT = 0
     - 2
   * - ``maint``
     - ``cm_maint``
     - 1

Every unit is read with ``read_slang`` with ``SYNTHESIS`` and ``CM_MACRO_BLACKBOX`` defined, so
that the SRAM macros chosen by the RAM wrappers stay black boxes with the pins of their Liberty
views. The standard cells are the RVT cells of the slow corner. Yosys flattens the unit, maps
the flops and then maps the logic with ABC at a 3000 ps delay target, with the cells that the
ASAP7 platform marks as not to be used excluded. A buffer is placed on every wire that passes an
input straight to an output, so that the timer sees a cell on it. OpenSTA links the netlist
against the same cells and the macro Liberty files. Neither Yosys nor OpenSTA repairs fanout or
slew after mapping, so a high-fanout net that ABC leaves on a small cell is timed as it stands.

Timing constraints
------------------

The constraints are in ``syn/cm_l2.sdc``. The clock is ideal and there are no wire parasitics, so
the results do not include clock skew or wire delay beyond the pin loads. Recovery and removal
checks of the asynchronous reset are disabled because the reset tree is built at placement, so
only data pins are timed. A unit's identity inputs (core, bankset, bank, sub-bank, router and
endpoint numbers) are tied to constants at the top. They are timed as if a register launched them
at the clock edge, because a few outputs only copy them into a header, and every endpoint must be
timed.

Each port gets an input or output delay, the share of the cycle that the top level spends outside
the unit on that port. A port launched or captured by a register on the other side leaves a fifth
of the cycle for the wire and the flop. A message on an endpoint channel passes the sending unit,
the fabric (edge node, hub switch or mesh endpoint) and the receiving unit in one cycle, so each
gets a third of it. A sideband between two units is split in half.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Ports
     - Outside the unit
     - Reason
   * - mesh links between routers, credits, the core channels of the adapter, AXI, APB,
       ``init_done_i``, ``rst_ni``
     - 600 ps
     - registered on the other side
   * - endpoint channel ports of a client unit (``ep_*`` of the adapter, the banks, the locator,
       the memory interface and the maintenance unit)
     - 2010 ps
     - the fabric and the other client take two thirds
   * - client-side ports of the fabric, and the fabric's injection into its router
     - 990 ps
     - each client takes a third
   * - local input ports of a router
     - 2010 ps
     - they arrive from a client through the fabric
   * - sidebands (error reports, injection controls, event counts, fill and write-back credits)
     - 1500 ps
     - logic on both sides
   * - ports of a hub sub-bank other than its endpoint channel
     - 600 ps
     - they meet only the event merger, the init-done register and the injection arbiter of
       their own hub bank, which is fed by registers
   * - identity inputs
     - 0 ps
     - tied to constants at the top

Timing changes
--------------

The edge node passed a core flit's destination through the injection arbiter, an encoder, the flit
multiplexer and then the route lookup, all within its third of the cycle. Every channel is now
routed ahead of the arbiter, the hub copy of a near probe is turned to its hub bank there as well,
and each grant selects its flit by AND-OR, so the path after the arbiter is a single multiplexer.
The flits to the core and to the yard banks are selected the same way. The hub switch had the same
structure and now uses the same selection. Neither change adds a cycle, so the hit latencies stay
at 6 cycles in the yard and 13 in the hub (test ``latency``).

A hub sub-bank counts a response that leaves its output queues in the same cycle as free room
when it issues the next pass. That check depends on the endpoint's ready input, which arrives late.
The pass is now chosen from the ready table entry and the queue heads alone, and the room check
gates only its valid bit and source, so the ready input no longer reaches the tag address.

Results
-------

The table lists the units that ``make synth`` took to the end, in one run per unit with one Yosys
job at a time on the shared machine. Cells count standard cells, area includes the macros, and
slack is the worst setup slack at the slow corner. The before column is the same unit before the
timing changes above.

.. list-table::
   :header-rows: 1
   :widths: 16 11 8 12 13 13 27

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Slack (ps)
     - Before (ps)
     - Worst path
   * - ``edge_node``
     - 35,992
     - 0
     - 4,916
     - +35
     - -202
     - ``core_tx_flit_i`` to ``core_tx_ready_o``
   * - ``mesh_endpoint``
     - 21,896
     - 0
     - 3,187
     - +438
     - +438
     - ``tx_valid_i`` to ``router_flit_o``
   * - ``hub_subbank``
     - 232,707
     - 28
     - 69,062
     - -320 (RTL before the room check change)
     - -662 (earlier sideband budgets)
     - ``tx_ready_i`` to the read data register of a flop tag array

Units that did not finish are listed below with the reason.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - State
   * - ``hub_switch``
     - Not finished. The flattened switch is about 496,000 gates before mapping, and ABC ran for
       over 30 minutes on the loaded machine without finishing. It was stopped so that the other
       units could run. The version before the timing changes was stopped the same way.
   * - ``locator``, ``core_port``, ``mem_if``, ``migration``, ``maint``, ``router_edge``,
       ``router_center``, ``router_corner``, ``bank_yard``
     - Not run to the end in the time available. ``locator`` spent over 25 minutes in ABC. The
       earlier measurements (``core_port`` +114 ps and ``router_edge`` +608 ps with the ABC speed
       script) are older than the current RTL.

The ``hub_subbank`` row is the netlist from before the change to the room check, timed with the
current constraints. Its 232,707 cells include the flop tag arrays of the hub configuration. The
change takes the ready input off the path to the tag address, but the unit was not synthesized
again after it, so its effect is not measured. The next paths of that netlist start at the tag
being written in the data stage (``action_s3_q``). It bypasses the tag array output and so feeds
the tag compare and the whole decision of the tag stage, with -288 ps at the coherence engine and
-266 ps at the transaction table. About 800 ps of that path is one inverter that drives 32 loads
of the way compare, a net that ABC leaves unbuffered and placement would repair.

Before the constraint change for the sidebands of a hub sub-bank, its worst path ran from
``tx_ready_i`` to ``parity_valid_o`` (-662 ps), because both ports had a share of the cycle that
assumed another unit on the far side. Inside a hub bank both ports meet only a few gates, so the
path does not exist at the top.

Every failing path of the measured units is in ``hub_subbank``. The table gives the worst path
of each of its ten worst groups of endpoints, read with OpenSTA from the same netlist and
constraints. Register names are those of the netlist.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Start
     - End
   * - -320
     - ``tx_ready_i``
     - ``u_tag_path.g_way[*].u_tag.g_flop.rdata_q`` (416 endpoints)
   * - -308
     - ``tx_ready_i``
     - ``u_tag_path.g_way[*].u_tag.g_flop.memory_q`` (26,618)
   * - -288
     - ``action_s3_q``
     - ``u_engine.remaining_q`` (40)
   * - -266
     - ``action_s3_q``
     - ``u_txn_table.entry_q`` (944)
   * - -249
     - ``action_s3_q``
     - ``u_plru.tree_q`` (960)
   * - -186
     - ``action_s3_q``
     - ``action_s3_q`` (22)
   * - -164
     - ``action_s3_q``
     - ``u_engine.addr_q`` (272)
   * - -147
     - ``action_s3_q``
     - ``u_engine.keep_q`` (64)
   * - -145
     - ``action_s3_q``
     - ``u_engine.fence_q`` (64)
   * - -145
     - ``action_s3_q``
     - ``u_engine.snoop_q`` (64)

Layout
------

``make pnr`` was run once for ``mesh_endpoint`` of the small build with two threads. The first
run stopped in synthesis, because the flow refuses any inferred memory over 4,096 bits and the
flit queues of the virtual-channel buffers are flops by design. ``syn/config.mk`` now raises that
limit. The second run passed synthesis (24,406 cells, 3,332 um2), floorplan, global placement and
the resizer, whose report gives a worst setup slack of +286 ps at the slow corner with parasitics
estimated from placement. It was in detailed placement when the work stopped, so no clock tree,
routed result, hold slack or DRC count exists.
