Implementation
==============

The design is synthesized for the ASAP7 PDK with Yosys and timed with OpenSTA at 333 MHz (3000 ps)
at the slow corner (SS, 0.63 V, 100 C). ``make synth`` runs the flow and writes its report to
``synth/report.txt`` in the build folder. It runs outside CI and needs ``FLOW_HOME`` to point at
an OpenROAD flow installation, from which the ASAP7 Liberty files are read.

Synthesis
---------

The default build is too large to synthesize in one piece on a shared machine. Its 16 routers alone
take about 1.68 million cells (``make synth``, section Results), because every router input buffers
four flits of 361 bits for each of the request and response channels and four snoop entries of 61
bits. ``make synth`` therefore synthesizes every distinct unit of the default build once, at the
parameters it has in the default build, and times it alone with its ports constrained as the top
level drives and loads them. Instances that differ only in their identity inputs (core, bankset,
bank, router and endpoint numbers) share one netlist. Both memory interfaces have the same logic, so
only port 0 is synthesized.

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
     - 2 (the maintenance and spare corners)
   * - ``router_center``
     - ``cm_router``, two local ports with bypass
     - 4
   * - ``router_corner``
     - ``cm_router``, two local ports
     - 10 (the memory corners and the edge routers)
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
ASAP7 platform marks as not to be used excluded. ABC then buffers every net with more than eight
loads, flop outputs included, and sizes the cells against the target. A buffer is placed on every
wire that passes an input straight to an output, so that the timer sees a cell on it.

The hub switch and the locator are mapped with a shorter ABC script, which keeps the delay mapping,
buffering and sizing but leaves out SAT sweeping and structural choices (``&fraig``, ``scorr``,
``dc2`` and ``&dch``). The full script ran for over half an hour on each of them on the shared
machine without finishing. Their netlists are less optimized than those of the other units, so a
long chain of logic in them is not rebalanced by synthesis and has to be written as a tree.

OpenSTA links the netlist against the same cells and the macro Liberty files. ABC sees a net that
feeds macro inputs as one output with the load of one gate, so it leaves a small cell driving all
the macro pins behind it. Before timing, OpenSTA therefore places one ``BUFx12f`` buffer between
such a net and its macro pins whenever the net feeds more than one macro, as placement would.
No other repair of fanout or slew is made, and there are no wires, so the figures are those of the
mapped netlist with these buffers.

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
   * - sidebands (error reports, injection controls, event counts, fill and write-back credits,
       and the ports between the migration engine and its locator other than the cancel mask,
       on both units)
     - 1500 ps
     - logic on both sides
   * - ports of a hub sub-bank other than its endpoint channel
     - 600 ps
     - they meet only the event merger, the init-done register and the injection arbiter of
       their own hub bank, which is fed by registers
   * - identity inputs
     - 0 ps
     - tied to constants at the top

Every port also has a minimum delay of 0 ps for hold. Input and output delays are given from the
clock pin of one register of the unit (``-reference_pin``), not from the clock port. With an ideal
clock, as in ``make synth``, that pin sees the clock edge itself and nothing changes. Once the
clock tree is built, the register on the far side of a port is taken to see the same insertion
delay as the registers of the unit. Measured from the clock port, every input of
``mesh_endpoint`` missed hold by the whole insertion delay (about 260 ps at WC and 150 ps at BC).
Hold repair found 3,199 failing endpoints and stopped the flow in clock tree synthesis at its limit
of 3,983 buffers. From a register's clock pin, the clock tree stage found no setup or hold
violation before repair.

The locator's cancel mask (``mig_cancel_o``) is decoded from the lookup result and the slot choice
of the same cycle, and the migration engine only ORs it into its cancel register. The locator
output therefore keeps the registered budget of 600 ps, and the engine input (``cancel_i``) gets
the remaining 2400 ps. In ``make synth.locator`` the mask arrives at 1,811 ps, +590 ps of slack,
and it would miss the sideband budget by 311 ps. The engine reads its cancel register only in
assertions, so synthesis removes it and ``cancel_i`` drives no timed path.

Timing changes
--------------

The figures in this section were measured by ``make synth.UNIT`` on the RTL of the step they
describe. The section Results gives the figures of the RTL of this release.

The edge node passed a core flit's destination through the injection arbiter, an encoder, the flit
multiplexer and then the route lookup, all within its third of the cycle. Every channel is now
routed ahead of the arbiter, the hub copy of a near probe is turned to its hub bank there as well,
and each grant selects its flit by AND-OR, so the path after the arbiter is a single multiplexer.
The flits to the core and to the yard banks are selected the same way. Neither change adds a
cycle to a hit.

The hub switch passed a flit between two hub endpoints in one cycle through the class choice of
the source, the intake choice of the target and the flit multiplexer, and the ready input of one
target decided the class that a center port offered to every other target. A flit between two
endpoints of one hub group (the sub-banks, the locator and the migration engine of a bankset) now
passes a turn register, one for each source and class. Each target chooses a flit of every class
among the center ports and the turn registers of its group, and each center port a flit of every
class among the endpoints on its side, by round robin and without a ready input. The ready inputs
of the target, or the registered credits of the center router, then choose the class. A center
port therefore takes flits of several classes in one cycle when they go to different targets, and
an endpoint can hand over several classes in one cycle. Grants stay one-hot and select flits
through balanced OR trees. The destination of a source flit selects a bit of a constant mask for
each center router and for its own group, in place of the table lookup and compare. The path from
a center router to a sub-bank and back had no register of the switch in that form, so it added
no cycle to a hub hit. Traffic between the locator and the sub-banks of its bankset takes one
cycle more (see Hub switch in the Architecture chapter).

Every hub endpoint then still offered a whole flit for each class, and every target and center
port selected among its requesters once for each class, which took 607,339 cells (75,733 um2).
Each source of the switch now chooses one class per cycle and offers one flit, each target
selects among 15 requesters (the eight center ports and the seven turn registers of its group)
and each center port among the 12 or 16 hub sources of its side, and a source keeps one turn
register instead of one per class (Architecture chapter, section Hub switch). The switch takes
354,085 cells and 45,351 um2 (``make synth.hub_switch``). Of those cells 35,404 are flops, about
25,000 of them in the center input buffers, 72,625 are the fanout buffers of the grants and flop
outputs, and most of the rest select flits. That form missed the clock by 210 ps from the
destination of a hub source's flit to a center port's output. About 480 ps passed from the input
to the end of the source's eligibility check, and the class choice, the request to the center
port, its arbiter, the grant fanout and the flit selection followed it in the same cycle.

Each center port now registers the flit that it chooses and takes its credit at the choice, as
before (Architecture chapter, section Hub switch). The path from a source flit ends at that
register, and the center router's local input is driven by a flop. Every flit that a hub endpoint
sends through a center router takes one cycle more, so the hub hit takes 14 cycles, the whole of its
target (``make run.latency.1``), and the return budget from a hub sub-bank in the mesh testbench is
4 cycles. The throughput does not change, because the register empties into the center router in
every cycle. With this register alone the switch measured -39.0 ps (357,583 cells). The ready
outputs still depend on the choice at the center port in the same cycle, and the worst path ran from
the destination of a sub-bank's flit (``hub_tx_flit_i[12262]``) through its class choice and the
arbiter of its center port to the ready of a locator source on that port
(``locator_tx_ready_o[6]``). The ready took the grant after two levels of the buffer tree that
spreads it over the flit selection. A path from a center port into a hub endpoint missed by 29.5 ps
(``center_flit_i[1075]`` to ``migration_rx_flit_o[100]``), with five buffers on the class choice of
the center port ahead of the intake arbiters. It had been hidden by the worse path.

Every arbiter whose grant selects a flit now has a second copy that drives the selection alone,
and the destination of a source flit selects one bit of a mask of the destinations that can take
each class, built from the credits and the turn register state. These copies rely on synthesis
keeping both registers of an arbiter, which the quick ABC script does. A full turn register is
also refilled in the cycle in which its flit leaves. A first form of the refill chose its class
after the pop and measured -248.2 ps (366,436 cells) from a center port's flit through the intake
arbiter and the pop to the ready outputs (``center_flit_i[1075]`` to ``hub_tx_ready_o[46]``). With
the refill class chosen before the pop, the switch takes 365,803 cells and 47,404 um2 and misses
by 78.4 ps (``make synth.hub_switch``). The pop of a turn register is known at about 1,780 ps,
after the center port's decode, its class choice and the intake arbiter, and the ready outputs
must leave by 2,010 ps. The ten worst endpoints are all ready outputs on that path. Taking the
refill out again removes it, and that form was not synthesized.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Slack (ps)
     - Start
     - Endpoint
   * - -78.4
     - ``center_flit_i[2519]``
     - ``locator_tx_ready_o[3]``
   * - -68.8
     - ``center_flit_i[2519]``
     - ``locator_tx_ready_o[0]``
   * - -44.7
     - ``center_flit_i[1436]``
     - ``locator_tx_ready_o[7]``
   * - -44.2
     - ``center_flit_i[1436]``
     - ``locator_tx_ready_o[6]``
   * - -43.5
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[1]``
   * - -43.4
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[10]``
   * - -43.4
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[7]``
   * - -43.4
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[4]``
   * - -43.2
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[2]``
   * - -43.1
     - ``center_flit_i[2519]``
     - ``hub_tx_ready_o[0]``

A hub sub-bank counts a response that leaves its output queues in the same cycle as free room
when it issues the next pass. That check depends on the endpoint's ready input, which arrives late.
The pass is now chosen from the ready table entry and the queue heads alone, and the room check
gates only its valid bit and source, so the ready input no longer reaches the tag address.

The decode of a request arriving at a sub-bank then still chose between the ready table entry and
the two input queues, and each queue passed the flit through when it was empty, before the set
address reached the read multiplexers of the flop tag arrays. The tag address is now either the
arriving flit's address or a stored one, and the stored one is chosen from the table entry and
the queue contents, which are registered. The decode of the flit drives only that last
two-input multiplexer. An assertion in the issue stage checks that the address equals that of the
pass it issues.

A one-port RAM small enough to be built from flops captured the addressed word into an output
register, so the address path ran through the whole read multiplexer within the issuing cycle. It
now registers the read address, as a macro does, and selects the word after the clock edge. A
hold register keeps the word from the following cycle on, so a later write to the same address
leaves the output unchanged until the next read, exactly as before. The unit testbench of the RAM
wrappers checks the held word as well.

The locator's lookup took the address of the first copy with a parity error in a set through a
priority chain over all 144 copies of the bankset, and it encoded the hit and the wait of a
transient line through chains as well, each over every copy or entry. An error in the table copy
is only logged, so its address is now found in two stages of its own after the compare. The first
takes the lowest erring way of each bank and its tag, and the second the lowest erring bank and
the line address. Each isolates the lowest erring copy as a one-hot mask and takes its tag by
AND-OR. The hit bank and way are OR reductions of the hit mask, which has one bit set at most. The
wait names the highest matching entry of each source, found by an encoder, and the last matching
source in a fixed order, which is the choice the former loop made.

The migration engine drove its drop event (``drop_o``) from the endpoint input through the
candidate decode and the rate limiter, and the two port budgets of that path add up to more than
the cycle. The event is now registered. The read port of its line buffers was combinational, and
the locator took the word into its command flit in the cycle that it presented the address. The
locator now presents the address one cycle ahead and the engine registers the word. The address
names the beat that the next flit needs if the current one is taken, so the command ready stays
out of it, and a flit that waits keeps its word in a hold register of the locator.

The locator's migration unit drove the engine's start ready (``mig_start_ready_o``) from the
lookup's grant of the start, which depends on the table write of a victim report and on the stall
of the compare stage. The locator timed that output with the registered budget of 600 ps and the
engine timed the same net as a sideband, so the two budgets of the path added up to more than the
cycle. With the sideband budget on every locator port to the engine but the cancel mask, the
locator missed by 272.6 ps (125,502 cells), from a registered response (``response_q``) through
the victim report's table write and the lookup's choice of its next operation to the output. The
migration unit now takes each start into a buffer of two entries, and the lookup takes starts
from its head. The ready to the engine is set while the second entry is free, so it comes from a
flop, and the buffer takes a start in every cycle. The engine counts a slot as starting from the
cycle in which it offers the start, and no answer, cancellation or done can name the slot before
the lookup has decided its start, so the wait in the buffer is not visible to the engine. On
the RTL of this release the locator meets the clock with +113.3 ps and 126,088 cells
(``make synth.locator``). A report of the ports to the engine on the same netlist gives +1,387 ps
to the start ready, +647 ps to the start answer, +1,383 ps to the done port, +280 ps to the read
address and +590 ps to the cancel mask against its registered budget.

The maintenance unit counted the error events of each kind and took the address of the lowest
source in the cycle in which the banks reported them, through a chain over the 36 bank sources.
Every error event and its address are now registered at the input of the error log. The count and
the lowest address, isolated as a one-hot mask and taken by AND-OR, go from those registers
straight into the record. Events still reach the record two cycles after the source reports them,
and every event of a cycle is counted.

The memory interface chose a stored fill line among the ports that could start one and read it in
the same cycle, from the read tracker's register files or, for a read served from the write-back
buffer, from the buffer's register files. The fabric's ready input therefore reached both read
addresses. Each output port now has a line register. A port whose line register is empty takes the
next ready line for it, chosen from registered state alone, and the line is read into the
register. The register starts the fill when its port is ready, in the same cycle as the old launch
would have presented the line. The write data path leaves the buffer's read port to a fill in the
cycle that reads it.

None of these changes adds a cycle to a request. A migration start reaches the lookup one cycle
after the engine's handshake at the earliest, one cycle later than before, because it passes the
locator's start buffer. The fatal report of an error in the locator table leaves the locator one
cycle later than before. A migration commit starts only when the engine's
read register holds the first beat of its moving line, which the locator reads ahead while the
slot waits for its commit, so a slot that becomes ready to commit while the register holds
another word commits one cycle later. The Install flits still leave one per cycle.

A tag parity eviction no longer writes a poison pattern, so the sub-bank's payload
multiplexer lost one input. The worst path of both bank units moved from the response flit to the
write of a line buffer entry from the receive port, at +118.6 ps in ``bank_yard`` (+63.4 ps
before) and +33.3 ps in ``hub_subbank`` (+73.1 ps before), where the line buffer path had not been
among the ten worst.

Results
-------

The table lists every unit of ``make synth`` with its make target. ``make synth.UNIT`` synthesizes
and times one unit alone. Cells count standard cells, area includes the macros, and slack is the
worst setup slack at the slow corner. Every row is from the RTL of this release. ``locator`` was run
on the released tree itself. ``bank_yard`` and ``hub_subbank`` were run after the change of the tag
parity eviction, which is confined to the bank and the locator. ``maint`` was run after that change
too, on a tree that differed only in the VERSION value, one constant of its read multiplexer. The
other eight units were run one at a time by ``make synth.UNIT`` on the RTL before the early
write-back credit of the locator (design review row R20) and the center port registers of the hub
switch, which change no file that these units read other than a comment in ``cm_pkg``, and
``hub_switch`` after the center port registers. By reading, none of the changes since reaches their
logic. The runs shared the 8-core machine with test builds at a load average of 1 to 29. Synthesis
and timing of one unit took from 19 s (``mesh_endpoint``) to 478 s (``hub_subbank``) of wall time.
The report of ``make synth`` (``synth/report.txt``) lists the ten worst setup paths of every unit,
given below.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 12 9 45

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Slack (ps)
     - Measured by
   * - ``router_edge``
     - 87,084
     - 0
     - 12,769
     - +624
     - ``make synth.router_edge``
   * - ``router_center``
     - 109,386
     - 0
     - 15,805
     - +63
     - ``make synth.router_center``
   * - ``router_corner``
     - 106,945
     - 0
     - 15,557
     - +616
     - ``make synth.router_corner``
   * - ``core_port``
     - 62,197
     - 10
     - 10,630
     - +168
     - ``make synth.core_port``
   * - ``edge_node``
     - 52,764
     - 0
     - 6,990
     - +142
     - ``make synth.edge_node``
   * - ``mesh_endpoint``
     - 16,689
     - 0
     - 2,378
     - +546
     - ``make synth.mesh_endpoint``
   * - ``bank_yard``
     - 140,835
     - 56
     - 135,166
     - +119
     - ``make synth.bank_yard``
   * - ``mem_if``
     - 60,731
     - 24
     - 10,203
     - +488
     - ``make synth.mem_if``
   * - ``migration``
     - 26,412
     - 0
     - 3,723
     - +282
     - ``make synth.migration``
   * - ``maint``
     - 31,984
     - 0
     - 4,879
     - +708
     - ``make synth.maint``
   * - ``hub_subbank``
     - 271,752
     - 28
     - 72,808
     - +33
     - ``make synth.hub_subbank``
   * - ``locator``
     - 126,088
     - 144
     - 63,878
     - +113
     - ``make synth.locator``
   * - ``hub_switch``
     - 365,803
     - 0
     - 47,404
     - -78
     - ``make synth.hub_switch``

``hub_switch`` misses the clock by 78.4 ps after its second attempt (see Timing changes), and the
other twelve units meet it. In the default build the 16 routers take about 1.68 million cells: four
center routers, the two memory corners and the eight edge routers with two local ports each
(``router_corner``), and the maintenance and spare corners with one (``router_edge``).

Ten worst paths
~~~~~~~~~~~~~~~

Each list gives the slack in ps, the start point and the end point, from ``make synth.UNIT``.

``router_edge``

::

   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][100]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][101]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][102]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][103]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][104]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][105]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][106]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][107]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][108]_reg/D
   623.7  in_valid_i[0] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[0][109]_reg/D

``router_center``

::

   63.1  in_flit_i[356] -> g_input[4].u_buffer.count_q[8]_reg/D
   65.4  in_flit_i[356] -> g_input[4].u_buffer.count_q[2]_reg/D
   67.2  in_flit_i[356] -> g_input[4].u_buffer.read_q[5]_reg/D
   69.3  in_flit_i[356] -> g_input[4].u_buffer.read_q[1]_reg/D
   70.0  in_flit_i[356] -> g_input[4].u_buffer.count_q[5]_reg/D
   73.9  in_flit_i[356] -> g_input[4].u_buffer.read_q[3]_reg/D
   79.6  in_flit_i[356] -> g_input[4].u_buffer.write_q[4]_reg/D
   82.0  in_flit_i[356] -> g_input[4].u_buffer.write_q[0]_reg/D
   84.6  in_flit_i[356] -> g_input[4].u_buffer.count_q[7]_reg/D
   86.6  in_flit_i[356] -> g_input[4].u_buffer.write_q[2]_reg/D

``router_corner``

::

   616.1  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][352]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][345]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][346]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][347]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][348]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][349]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][350]_reg/D
   616.2  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][351]_reg/D
   616.3  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][100]_reg/D
   616.3  in_valid_i[1] -> g_input[4].u_buffer.g_vc[0].g_full.entry_q[1][101]_reg/D

``core_port``

::

   168.0  ep_rx_flit_i[703] -> u_snoop.g_intake[1].ordered_count[1]_reg/D
   173.9  ep_rx_flit_i[703] -> u_snoop.g_intake[1].ordered_count[0]_reg/D
   176.8  ep_rx_flit_i[703] -> u_snoop.context_head[2]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[30]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[31]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[32]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[33]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[34]_reg/D
   180.3  ep_rx_flit_i[359] -> u_snoop.context_head[35]_reg/D
   182.0  ep_rx_flit_i[359] -> u_snoop.context_head[15]_reg/D

``edge_node``

::

   141.7  core_tx_flit_i[712] -> core_tx_ready_o[0]
   163.9  core_tx_flit_i[712] -> yard_rx_valid_o[0]
   179.0  core_tx_flit_i[1073] -> yard_rx_valid_o[2]
   198.1  core_tx_flit_i[1073] -> yard_rx_flit_o[766]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[1005]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[1006]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[1008]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[989]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[991]
   200.8  core_tx_flit_i[1073] -> yard_rx_flit_o[997]

``mesh_endpoint``

::

   546.1  tx_valid_i[0] -> router_flit_o[358]
   568.7  tx_valid_i[0] -> router_flit_o[355]
   575.6  rx_ready_i[0] -> rx_flit_o[311]
   575.6  rx_ready_i[0] -> rx_flit_o[314]
   575.6  rx_ready_i[0] -> rx_flit_o[318]
   575.6  rx_ready_i[0] -> rx_flit_o[321]
   575.6  rx_ready_i[0] -> rx_flit_o[325]
   575.6  rx_ready_i[0] -> rx_flit_o[327]
   575.6  rx_ready_i[0] -> rx_flit_o[333]
   575.6  rx_ready_i[0] -> rx_flit_o[336]

``bank_yard``

::

   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][208]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][209]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][210]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][211]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][212]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][213]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][214]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][215]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][216]_reg/D
   118.6  ep_rx_flit_i[335] -> g_subbank[0].u_subbank.u_line_buffer.g_beat[1].u_column.g_flop.memory_q[3][217]_reg/D

``mem_if``

::

   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[246]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[247]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[248]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[249]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[250]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[251]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[252]_reg/D
   488.4  ep_tx_ready_i[2] -> g_tx[1].u_tx.second_flit_q[253]_reg/D
   488.7  ep_tx_ready_i[5] -> g_tx[0].u_tx.second_flit_q[235]_reg/D
   488.7  ep_tx_ready_i[5] -> g_tx[0].u_tx.second_flit_q[236]_reg/D

``migration``

::

   282.0  ep_rx_flit_i[341] -> tokens_q[0]_reg/D
   282.0  ep_rx_flit_i[341] -> tokens_q[1]_reg/D
   282.0  ep_rx_flit_i[341] -> tokens_q[2]_reg/D
   324.4  ep_rx_flit_i[289] -> beats_q[6]_reg/D
   324.4  ep_rx_flit_i[289] -> beats_q[7]_reg/D
   324.5  ep_rx_flit_i[289] -> beats_q[10]_reg/D
   324.5  ep_rx_flit_i[289] -> beats_q[11]_reg/D
   324.5  ep_rx_flit_i[289] -> beats_q[14]_reg/D
   324.5  ep_rx_flit_i[289] -> beats_q[2]_reg/D
   324.5  ep_rx_flit_i[289] -> beats_q[3]_reg/D

``maint``

::

   707.6  ep_rx_flit_i[339] -> u_ops.credit_q[3]_reg/D
   708.5  ep_rx_flit_i[339] -> u_ops.credit_q[1]_reg/D
   714.5  ep_rx_flit_i[339] -> u_ops.credit_q[2]_reg/D
   718.8  ep_rx_flit_i[359] -> u_ops.waiting_q[1]_reg/D
   720.8  ep_rx_flit_i[339] -> u_ops.credit_q[0]_reg/D
   728.7  paddr_i[7] -> u_counters.counter_q[1535]_reg/D
   729.6  ep_rx_flit_i[359] -> u_ops.waiting_q[3]_reg/D
   732.2  ep_tx_ready_i[0] -> ep_tx_flit_o[1025]_reg/D
   735.6  paddr_i[7] -> u_counters.counter_q[670]_reg/D
   736.7  paddr_i[7] -> u_counters.counter_q[671]_reg/D

``hub_subbank``

::

   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][208]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][209]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][210]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][211]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][212]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][213]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][214]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][215]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][216]_reg/D
   33.3  rx_flit_i[330] -> u_line_buffer.g_beat[0].u_column.g_flop.memory_q[1][217]_reg/D

``locator``

::

   113.3  response_q[56]_reg/Q -> u_lookup.s2_wait_q[1]_reg/D
   128.3  response_q[56]_reg/Q -> u_lookup.s2_wait_q[2]_reg/D
   128.9  response_q[56]_reg/Q -> u_lookup.s2_result_q[6]_reg/D
   132.3  response_q[56]_reg/Q -> u_lookup.s2_result_q[5]_reg/D
   142.6  response_q[56]_reg/Q -> u_lookup.s2_wait_q[0]_reg/D
   150.5  response_q[56]_reg/Q -> u_lookup.s2_result_q[1]_reg/D
   162.2  response_q[56]_reg/Q -> u_lookup.s2_wait_q[3]_reg/D
   179.5  response_q[56]_reg/Q -> u_lookup.s2_wait_q[5]_reg/D
   182.0  response_q[56]_reg/Q -> u_lookup.s2_result_q[4]_reg/D
   182.2  response_q[56]_reg/Q -> u_lookup.s2_result_q[0]_reg/D

``hub_switch``

::

   -78.4  center_flit_i[2519] -> locator_tx_ready_o[3]
   -68.8  center_flit_i[2519] -> locator_tx_ready_o[0]
   -44.7  center_flit_i[1436] -> locator_tx_ready_o[7]
   -44.2  center_flit_i[1436] -> locator_tx_ready_o[6]
   -43.5  center_flit_i[2519] -> hub_tx_ready_o[1]
   -43.4  center_flit_i[2519] -> hub_tx_ready_o[10]
   -43.4  center_flit_i[2519] -> hub_tx_ready_o[4]
   -43.4  center_flit_i[2519] -> hub_tx_ready_o[7]
   -43.2  center_flit_i[2519] -> hub_tx_ready_o[2]
   -43.1  center_flit_i[2519] -> hub_tx_ready_o[0]

The snoop channel of every router input now stores 61 bits per entry in place of a whole flit
(see Router buffers in the Architecture chapter). The table compares the router units on the RTL
before and after that change, each synthesized and timed by its own target of ``make synth``
(``synth/router_edge.summary`` and the like in the build folder).

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 14 14 13 13

   * - Unit
     - Cells before
     - Cells after
     - Area before (um2)
     - Area after (um2)
     - Slack before (ps)
     - Slack after (ps)
   * - ``router_edge``
     - 158,907
     - 114,995
     - 21,315
     - 15,191
     - +615
     - +616
   * - ``router_center``
     - 204,905
     - 156,438
     - 26,363
     - 19,984
     - -514
     - -418
   * - ``router_corner``
     - 201,689
     - 147,561
     - 25,951
     - 19,047
     - +604
     - +608

The worst paths of ``router_edge`` and ``router_corner`` are the same before and after, from the
valid input of the local port to its request queue and from the class bits of a local flit to a
write pointer. The 16 routers of the default build went from 2.81 to 2.07 million cells.

``router_center`` failed before and after that change on the path that a flit from the hub switch
takes through the bypass of its local input. The flit arrives with 990 ps of the cycle left and
passed the route, the channel choice, the output choice and then the credit counter or the output
multiplexer, about 1,400 ps of logic. Before the snoop change the worst endpoint was the output
register (``in_flit_i[719]`` to ``out_flit_o[343]_reg/D``). The snoop change does not alter the
logic of this path, and the 96 ps between the two runs was not analyzed.

The router now decides the same grants in every cycle with less logic after the local input. Four
tables of its own coordinates give the direction for each value of a route coordinate, so a flit
only selects a table entry with its route field. The route, the channel grant and the output grant
stay one-hot, so the credit check, the credit decrement and the flit selection are AND-OR trees in
place of binary multiplexers. The input buffer writes every arriving flit to its tail slot and
the credit counter precomputes both counts, so the late grant no longer reaches the entry enables
or a carry chain. The first form of the change measured -64 ps (110,729 cells) on
``in_flit_i[716]`` to ``g_input[4].u_buffer.count_q[2]_reg/D``, the count of a local buffer, which
still added the pop in its carry chain. The buffer count now also selects between two precomputed
values. This form measured -22 ps (113,907 cells), from a local flit to the count of the south
input buffer (``in_flit_i[356]`` to ``g_input[2].u_buffer.count_q[8]_reg/D``), and the output
registers fail by 20 ps on the same start.

That path runs from the late local flit through the output arbiter into the pop of another
input, because in a round robin the grant of every requester of an output depends on every other
request. A bypassing local flit is now offered only when no stored flit of its input asks for an
output, and it takes an output only when no stored flit asks for that output (Architecture
chapter, section Mesh fabric). A refused flit is stored and takes its turn from the next cycle,
so no input starves. The grants and pops of the stored flits, of the mesh inputs and of the local
inputs alike, depend on registered state only, and the local flit reaches its own pop, the output
register and the credit counter of its output. The input buffer of a bypassing input
(``ARRIVAL_HEAD`` = 0) shows only its stored flits as heads, and the router takes the arriving
flit from the link itself, so the late link does not pass through the head multiplexer of the
stored flits. The change keeps the one-cycle router, the hit latency of the section Latency and
bandwidth budgets of the Architecture chapter and every port budget of ``syn/cm_l2.sdc``.

A first form of the change computed the output grant for each combination of the two late local
requests and let the late requests select one. It measured -42 ps (111,753 cells) from a local
flit (``in_flit_i[716]``) to the count of the east input buffer, because the selected grant still
reached the other inputs' pops. The form above measured +84 ps (108,140 cells). Its ten worst
paths all start at a route bit of the second local input (``in_flit_i[355]``) and end at the
counts and pointers of the local input buffers.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Slack (ps)
     - Endpoint
   * - +83.6
     - ``g_input[5].u_buffer.count_q[2]_reg/D``
   * - +87.3
     - ``g_input[5].u_buffer.count_q[8]_reg/D``
   * - +88.3
     - ``g_input[5].u_buffer.count_q[1]_reg/D``
   * - +89.0
     - ``g_input[5].u_buffer.write_q[5]_reg/D``
   * - +89.7
     - ``g_input[5].u_buffer.read_q[1]_reg/D``
   * - +91.0
     - ``g_input[5].u_buffer.read_q[0]_reg/D``
   * - +91.1
     - ``g_input[4].u_buffer.read_q[0]_reg/D``
   * - +92.0
     - ``g_input[5].u_buffer.count_q[7]_reg/D``
   * - +92.2
     - ``g_input[5].u_buffer.count_q[5]_reg/D``
   * - +93.5
     - ``g_input[4].u_buffer.read_q[4]_reg/D``

The measurement before the change was repeated on the same machine (``make synth.router_center``)
and gave the same -22.2 ps and the same worst path. ``router_edge`` and ``router_corner`` take
the same inline round robin without late requests and were run again (``make synth.router_edge``
and ``make synth.router_corner``).

On the RTL of this release ``router_center`` meets the clock with +63 ps and 109,386 cells
(``make synth.router_center``, section Results). Its ten worst paths run from a route bit of a
local flit (``in_flit_i[356]``) to the count and pointers of a local input buffer.

The second adapter intake added a beat store, five macros, and about 5,900 cells to
``core_port``. Its first form missed by 149 ps, from the transaction field of an answer
(``ep_rx_flit_i[654]``) to the far flags of the reorder buffer (``u_rob.far_q``), because the
adapter compared the answer's source with the near banks of its slot and then evaluated the next
state of every slot before deciding to go far. The own yard bank always answers on the local
intake and the hub on the mesh intake, and no far answer is owed while a near answer is, so the
intake now names the near bank. The far decision takes the two intakes' answers directly, and
the unit meets the clock with +168 ps. ``edge_node`` lost 22 ps of its margin to the second
intake arbiter.

The hub sub-bank took -262 ps with the ABC buffering alone, with the data-stage set address
(``action_s3_q``) driving 24 data macros and 7 gates through one ``INVx1``, 803 ps of the path.
The macro buffers of the timing step brought the same netlist to -39 ps, from ``rx_flit_i`` through
the request decode and the issue choice to the read multiplexer of the flop tag arrays. The change
to the tag address measured -74 ps on the same path. With the registered read address of the flop
RAMs the read multiplexer is behind the register, and the sub-bank meets the clock with +129 ps.
Its worst path now ends at the write data of a flop tag array.

The locator took -3,334 ps before the change to the parity selection, and -3,536 ps with its first
form, through a chain of 139 ``AO21`` gates that accumulated the erring tag. With one OR reduction
per tag bit it took -1,495 ps (114,681 cells), and the path to the fatal address register
-474 ps. The worst path then ran from a registered response (``response_q``) through the victim
write of the table and its bypass into the compare, the tag compare and the hit chain to
``u_lookup.s2_result_q``. With the copy error stages and the hit encoded by OR reductions the
locator took -110 ps (117,491 cells), from the same register through the transient check to
``u_lookup.s2_wait_q``, whose wait was still a chain over the 16 miss registers. With the wait
encoded as well it meets the target. The compare stage then has +173 ps of slack and the first
copy error stage +326 ps, and the worst path runs from the endpoint input through the request
decode and the issue choice to the read address of the table RAMs.

The hub switch failed by -816 ps from a hub port's request input to another hub port's output in the
same cycle, where the switch logic took about 1,840 ps of the 1,020 ps left between the two client
budgets. The turn registers alone measured -593 ps (537,035 cells, 69,845 um2), from a sub-bank's
ready input (``hub_rx_ready_i``) through a center port's choice of class, the intake arbiter of
another target and a chain of 13 ``AO221`` gates of the flit selection. That form was withdrawn
after ``migration_random_small`` seed 1 failed the copy check at the end of a migration commit, a
check of the testbench that is too strict (see the Known Issues chapter). With the choice by class
and the OR trees, a ready input passes only a three-way arbiter and the class multiplexer, and the
switch took -88.8 ps (606,853 cells) from the destination of a source flit through the route table
and the compare of its center router, the injection arbiter of its class and the flit selection
(``hub_tx_flit_i[15874]`` to ``center_flit_o[358]``). With the constant masks it met the clock
with +94.5 ps and no failing endpoint. The worst path was the same injection path, with 547 ps from
the input to the grant of the injection arbiter and 378 ps of fanout buffers, flit selection and
class selection after it. The cells grew from 399,424 to 607,339 and the area from 49,344 to 75,733
um2, from the turn registers (about 19,000 flops) and the flit selection of each class at every
target.

The memory interface failed by -420 ps from the endpoint's ready input (``ep_tx_ready_i``) to the
read address of the write-back buffer's register files, through about twenty gates of the launch
choice. With the line registers it meets the clock with +475 ps, and its worst path runs from the
ready input to the output flit register.

The migration engine failed by -752 ps from its endpoint input (``ep_rx_flit_i``) to the ``drop_o``
sideband. With the event registered it failed by -351 ps on the read port of its line buffers,
from ``read_line_i`` to ``read_o``, because the locator drove that address from its migration
sequencer and took the word into its command flit in the same cycle, so the path met a sideband
budget of 1500 ps on each side and left the read multiplexer no time. With the address presented a
cycle ahead and the word registered, the engine meets the clock with +282 ps. Its worst path runs
from the endpoint input to the token count of the rate limiter. A report of the paths from the read
address on the same netlist gives +1,149 ps to the word register. The locator's read address outputs were given the sideband
budget with this change. A first form took the next beat from the command ready, which the
locator's command queue gives only for a flit that is valid, so the pick among the slots reached
the address and left it +17 ps. With the beat taken as if the flit is accepted and the hold
register for a flit that waits, the read address outputs have +301 ps in a report of those ports on
the same netlist, and the locator meets the clock with +164 ps, its worst path still in the lookup.
The RTL before this change measured 121,851 cells and +135 ps with the same target (the former row of 116,744 cells and +115 ps was measured on an
earlier RTL), so the change adds 1,424 cells, mostly the hold register of about 300 bits and its
multiplexer.

The maintenance unit failed by -638 ps from the error sideband of a bank
(``bank_ecc_uncorrectable_i``) through about forty gates to the error log register. With the
sidebands registered it meets the clock with +687 ps.

The ten worst endpoints of each unit, each with its worst path, are listed in
``synth/<unit>.summary`` in the build folder.

Layout
------

``make pnr`` takes one unit of the small build (``PNR_UNIT``, default ``mesh_endpoint``) through
the stock OpenROAD flow for ASAP7 with ``syn/config.mk`` and the SDC above, on two threads, at
3000 ps. The flow synthesizes the unit with its own script at the parameters of the small build,
so its cell counts differ from those of ``make synth``. Timing repair and the reports cover the WC
and BC corners. The flit queues of the virtual-channel buffers are flops by design, so
``SYNTH_MEMORY_MAX_BITS`` lets the flow keep inferred memories of up to 16,384 bits as flops.

The flow reads the LEF and Liberty views of every SRAM macro that the RAM wrappers can choose
from the platform. The platform's power grid has macro grids that join the M4 power pins of a
macro to the M5 stripes, with a halo of 2 um around each macro. The macro placer keeps a halo of
5 um (``MACRO_PLACE_HALO``), which leaves 6 um of rows between the grid halos of two neighbouring
macros, more than the 5.4 um pitch of the M5 stripes. With a placement halo of 2 um the first
``bank_data`` run stopped in the power grid, because the halos of two macros touched and left a
row segment that no stripe could reach (PDN-0179). The run with the 5 um halo passed. Its power
grid still warns that one M4 power pin of a macro got no via to M5 (PDN-0110) and that the vias
from one M5 stripe to the rails were removed (PDN-0195). ``make pnr`` does not analyze the power
grid, so these warnings were not examined further.

Hold is repaired after clock tree synthesis and again after global routing, at both corners,
until every hold slack is 20 ps or more (``HOLD_SLACK_MARGIN``). Detailed routing moves the hold
slack by a few picoseconds after the last repair, and the margin absorbs that. It applies only to
the repair, and the checks of ``make pnr-report`` still count from 0 ps.

After the flow, ``make pnr`` runs ``make pnr-report``, which loads the final layout with the
parasitics extracted by OpenRCX. It fails if a signal net has no wire, if the router's DRC report
(``5_route_drc.rpt``) lists a violation, or if any path group has negative setup or hold slack at
either corner. Its summary is written to ``cm_summary.txt`` in the flow's report folder.

The small build is laid out unit by unit, because each of its routers takes more than 80,000 cells
in ``make synth`` (87,084 for ``router_edge``, the smallest). Every unit whose cells fit the memory
of the machine is laid out, and it must pass ``make pnr``. Detailed routing needs the most memory
of all the stages, 6.3 GB for ``mesh_endpoint`` and 8.6 GB for ``migration``, so about 60,000 cells
after the flow's synthesis fit in the 24 GB of the machine, and only one layout runs at a time. A
unit with macros can need more. ``bank_data`` needed 13.8 GB for 16,274 cells, on a die of 216 um
by 216 um that holds its macros (99 um by 99 um for ``migration``). A unit that does not fit is
listed with its cell count and is not laid out. It is never split or cut down to make it fit.
``make pnr-synth`` runs the flow's synthesis alone and prints the cell count. The table gives the
count of every unit, with macros counted among the cells.

.. list-table::
   :header-rows: 1
   :widths: 17 21 34 28

   * - Unit
     - Cells
     - Measured by
     - Layout
   * - ``bank_data``
     - 13,282 (12 macros)
     - ``make pnr PNR_UNIT=bank_data``
     - passes
   * - ``maint``
     - 16,562
     - ``make pnr-synth PNR_UNIT=maint``
     - passes
   * - ``mesh_endpoint``
     - 17,573
     - ``make pnr-synth``
     - passes
   * - ``migration``
     - 27,583
     - ``make pnr PNR_UNIT=migration``
     - passes
   * - ``edge_node``
     - 48,329
     - ``make pnr-synth PNR_UNIT=edge_node``
     - fails after two attempts
   * - ``core_port``
     - 57,818
     - ``make pnr-synth PNR_UNIT=core_port``
     - fits, not laid out yet
   * - ``mem_if``
     - 60,630
     - ``make pnr-synth PNR_UNIT=mem_if``
     - fits, not laid out yet
   * - ``bank_yard``
     - 211,590 (17 macros)
     - ``make pnr-synth PNR_UNIT=bank_yard``
     - does not fit
   * - ``router_edge``
     - 87,084 in the default build
     - ``make synth.router_edge``
     - does not fit
   * - ``router_corner``
     - 106,945 in the default build
     - ``make synth.router_corner``
     - does not fit
   * - ``router_center``
     - 109,386 in the default build
     - ``make synth.router_center``
     - does not fit
   * - ``locator``
     - 126,088 in the default build
     - ``make synth.locator``
     - does not fit
   * - ``hub_subbank``
     - 271,752 in the default build
     - ``make synth.hub_subbank``
     - does not fit
   * - ``hub_switch``
     - 365,803 in the default build
     - ``make synth.hub_switch``
     - does not fit

The edge node is sized by its pins: about 9,100 ports, nearly all of them flit fields to the
core, the yard banks and the router. At the shared core utilization of 40% the die's edge is too
short for them, and the flow stops at pin placement. ``syn/config.mk`` therefore gives this unit
alone a utilization of 12% (51,230 um2 of core). With it the layout passed placement, clock tree
synthesis and global routing, with -145.5 ps of setup slack at WC from a core flit input to a yard
flit output, and detailed routing was killed by the system at 23.8 GB, the whole memory of the
machine. The Known issues chapter, section Targets not met, gives both attempts.

The routers, the locator, the hub sub-bank and the hub switch were not synthesized by the flow,
so their rows give the standard cells of ``make synth`` at the default build, without macros.
Each takes more than 80,000 cells there and is counted as not fitting, although its size at the
small build has not been measured.

The yard bank of the small build does not fit, and it is larger than that of the default build
(143,179 cells in ``make synth``). With 32 sets, the tag array of each of the 16 ways holds less
than the 4,096 bits above which the RAM wrappers choose a macro, so the tags take 15,920 flops and
their read multiplexers. Only the data array (12 ``fakeram_256x128``) and the directory state rows
(5 ``fakeregfile_32x46``) are macros. The data array of one yard bank (``cm_bank_data`` with 32
sets) is the unit ``bank_data``, which exists for ``make pnr`` only. It puts the macros, their
halos and their power grid through a layout, and it does not stand in for the yard bank. Its
write data, injected flips and read data are timed with the sideband budget, because the payload
multiplexer of the sub-bank stands before and after it.

.. list-table::
   :header-rows: 1
   :widths: 16 9 9 9 11 11 11 11 13

   * - Unit
     - Cells
     - Area (um2)
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Measured by
   * - ``mesh_endpoint``
     - 18,889
     - 2,608
     - 0
     - +260.6
     - +16.4
     - +632.1
     - +5.0
     - ``make pnr``
   * - ``maint``
     - 20,198
     - 2,718
     - 0
     - +569.5
     - +44.2
     - +794.9
     - +20.1
     - ``make pnr PNR_UNIT=maint``
   * - ``migration``
     - 27,100
     - 3,856
     - 0
     - +72.2
     - +49.4
     - +522.0
     - +19.6
     - ``make pnr PNR_UNIT=migration``
   * - ``bank_data``
     - 16,274
     - 1,674
     - 0
     - +12.8
     - +52.6
     - +673.1
     - +13.1
     - ``make pnr PNR_UNIT=bank_data``

Cells count the standard cells of the final layout without tap and filler cells and without macros,
and DRC counts the violations left by the router. No unit has an unrouted net. Only ``bank_data``
has macros, 12 ``fakeram_256x128`` with 16,854 um2 that the table leaves out. ``maint`` took 81
minutes of wall time for the whole flow and the report, at a load average of about 17 on 8 cores.
Its worst hold paths end at the interrupt status register, and its worst setup paths at the credit
count of its endpoint. A first run without the hold margin missed hold at BC by 0.5 ps at an event
input register. The ``mesh_endpoint`` row was measured before the hold margin was added and has not
been run again.

``migration`` took 54 minutes of wall time for the whole flow and the report, at a load average
of 2 to 25 on 8 cores. Its first detailed routing was killed after 37 minutes when the machine ran
out of memory, and the flow was resumed from the global routing result with no setting changed.
The 54 minutes are the 11 minutes of the first run up to global routing and the 42 minutes of the
resumed run. The worst setup path at both corners ends at the line buffer of a migration slot
(``data_q``), and the worst hold path at both corners at the candidate queue. Detailed routing and
extraction left the hold slack at BC 0.4 ps below the repair margin. The router needed four
iterations, with 5,605 violations after the first.

``bank_data`` took 59 minutes of wall time for the whole flow and the report, at a load average
of 4 to 16 on 8 cores. The first run with the 2 um halo had stopped in the power grid after
7 minutes. The worst setup path ends at the correctable error output (``correctable_o``) at WC and
at the uncorrectable error output (``uncorrectable_o``) at BC. The worst hold path at both corners
ends at an address pin of a macro, and detailed routing left the hold slack at BC 6.9 ps below the
repair margin. The router needed seven iterations, with 5,016 violations after the first.

The worst setup path of ``mesh_endpoint`` at WC ends at the flit output to its client
(``rx_flit_o``), and its worst hold path at both corners is the reset input to the read pointer of
its ejection buffer. The router needed five iterations, with 3,949 violations after the first. The
machine ran other builds at a load average of 25 to 35 on 8 cores during that run. The stages
took the wall times and peak memory below with two threads. The ``migration`` figures are those of
the run that completed each stage. The stages add up to less than the wall times above, which
also hold the report of ``make pnr-report`` and the start of each stage.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Stage
     - ``mesh_endpoint`` time
     - ``mesh_endpoint`` memory
     - ``migration`` time
     - ``migration`` memory
     - ``bank_data`` time
     - ``bank_data`` memory
   * - synthesis
     - 17 s
     - 351 MB
     - 32 s
     - 377 MB
     - 38 s
     - 334 MB
   * - floorplan and power grid
     - 32 s
     - 398 MB
     - 34 s
     - 437 MB
     - 2 min 53 s
     - 377 MB
   * - placement and resizing
     - 4 min 11 s
     - 712 MB
     - 3 min 12 s
     - 798 MB
     - 2 min 22 s
     - 772 MB
   * - clock tree and timing repair
     - 41 s
     - 518 MB
     - 1 min 1 s
     - 737 MB
     - 35 s
     - 635 MB
   * - global routing
     - 11 min 2 s
     - 807 MB
     - 5 min 33 s
     - 983 MB
     - 1 min 57 s
     - 1,093 MB
   * - detailed routing
     - 67 min 16 s
     - 6,311 MB
     - 39 min 49 s
     - 8,611 MB
     - 46 min 37 s
     - 13,848 MB
   * - fill, extraction and final report
     - 1 min 21 s
     - 905 MB
     - 1 min 38 s
     - 1,189 MB
     - 2 min 23 s
     - 1,561 MB
   * - total
     - 85 min 20 s
     - 6,311 MB
     - 52 min 20 s
     - 8,611 MB
     - 57 min 24 s
     - 13,848 MB

Gate-level simulation
---------------------

``make gates-test`` builds ``tb_top`` with the RTL of the ``make pnr`` unit replaced by its
synthesized netlist (``1_2_yosys.v`` of the flow) and runs the top-level test ``GATES_TEST``
(default ``random_small``) with seed ``GATES_SEED`` (default 1), with the build and run options
that ``dv/tests.list`` gives it. A wrapper in ``dv/gates/`` gives the netlist the ports of the RTL
module. For ``mesh_endpoint`` it flattens the class array of ``tx_flit_i`` with class 0 in the top
bits, as synthesis does. Verilator cannot read the user-defined primitives of the PDK's Verilog
models, so the cells are modelled by the functions of their Liberty views, which Yosys reads and
flattens into one module. ``random_small`` runs the build with four miss registers, and the mesh
endpoint takes no miss register parameter, so its netlist is that of the ``make pnr`` build. All
five mesh endpoints of the small build (four memory links and the maintenance link) run as gates.

``make gates-reset`` simulates the netlist in Icarus Verilog with the PDK's own Verilog models of
the cells. Every register and every flit input starts unknown, and the identity inputs are those of
the maintenance endpoint. The valid and credit inputs are held low and the ready inputs high. Reset
is asserted for 8 cycles and released, and the test fails if ``tx_ready_o``, ``rx_valid_o``,
``router_valid_o`` or ``router_credit_o`` is unknown, or a valid output is high, in any cycle
during reset or in the 32 cycles after it. Icarus does not support some conditional path delays
of the sequential cell models and skips them with a warning, which the script drops from its log.
The delays are zero, so nothing is lost.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Check
     - Netlist
     - Result
     - Measured by
   * - ``random_small`` seed 1 in ``tb_top``
     - ``mesh_endpoint``, 17,573 cells
     - passed, 16,899 cycles, 9,357 requests, one reset with traffic in flight
     - ``make gates-test``
   * - reset from unknown registers in Icarus Verilog
     - ``mesh_endpoint``, 17,573 cells
     - passed, every control output known from the first cycle of reset
     - ``make gates-reset``
   * - the same, on the routed netlist (``6_final.v``) with its clock tree
     - ``mesh_endpoint``, 18,889 cells
     - passed
     - ``make gates-reset`` with ``GATES_NETLIST`` set to ``6_final.v`` of the flow
