Architecture
============

Comoe-L2 is an inclusive, non-uniform shared L2 cache for a cluster of up to eight cores. The
default build holds 9 MiB in 36 banks of 256 KiB with 16 ways and 64-byte lines, joined by a 4x4
mesh. It keeps MESI directory state in every tag, moves lines between banks according to how they
are shared, and reaches memory through two 256-bit AXI4 masters. The whole block runs on one clock
with a target of 333 MHz in the ASAP7 reference flow.

Organization
------------

A line address selects one of NUM_BANKSETS banksets. A bankset has NUM_CORES + 1 banks: a yard
bank beside each core and one hub bank in the middle of the mesh. A line may live in any bank of
its bankset, always at the same set index, and exactly one bank holds it at any time. Within a
bankset, banks are numbered 0 to NUM_CORES - 1 for the yard banks (bank c is the yard bank of core
c) and NUM_CORES for the hub bank.

The yard banks of a core form its yard and sit in the same mesh node as the core. The hub banks
sit on the four center routers and are one mesh hop from every core. Private lines are kept in the
yard of their user and shared lines in the hub, following the layout of "Nahalal: Memory
Organization for Chip Multiprocessors" (Section 4.1).

Every bankset has a locator that keeps a copy of the tags of all its banks, so it knows where each
resident line of the bankset lives. The locator is the serialization point for misses, fills,
evictions, migrations and maintenance operations, and every command to a bank of the bankset
leaves through its one command port. The bank that holds a line is the serialization point for
accesses that hit it and keeps the line's directory state in its tag.

A request first probes the requester's yard bank and the hub bank of the line's bankset in the same
cycle (the near probe). A bank that holds the line serves it. When both miss, the request goes to
the locator, which forwards it to the bank that holds the line or starts a fill from memory. A
fill goes to the requester's own yard bank of the line's bankset, where a line that has just
missed belongs, because it has one user so far (see Placement below).

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 20 30

   * - Parameter
     - Default
     - ``make pnr``
     - Range under test
     - Meaning
   * - NUM_CORES
     - 8
     - 4
     - 4, 8
     - cores and yard banks per bankset
   * - NUM_BANKSETS
     - 4
     - 2
     - 2, 3, 4
     - banksets, hub banks and locators
   * - BANK_KB
     - 256
     - 32
     - 32 and up, a power of two
     - bank capacity in KiB, equal to the number of sets
   * - NUM_MSHRS
     - 16
     - 16
     - 4 to 16
     - miss-status registers per locator

The capacity is (NUM_CORES + 1) x NUM_BANKSETS x BANK_KB KiB, which is 9 MiB in the default build
and 320 KiB in the ``make pnr`` build. The physical address is 40 bits wide. A bank has 16 ways of
64-byte lines, so a 256 KiB bank has 256 sets. A hub bank is split into four sub-banks of
BANK_KB / 4 sets each. The default build has 64 miss-status registers in all.

Fixed sizes that do not depend on the parameters are set in ``cm_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Constant
     - Value
     - Use
   * - ROB_DEPTH
     - 32
     - reorder-buffer entries per core port adapter (5-bit ``txn``)
   * - TXN_TABLE_DEPTH
     - 8
     - transaction-table entries per bank sub-bank
   * - FILL_BUFFERS
     - 4
     - fill buffers per yard bank and per hub sub-bank (2-bit fill id)
   * - MIGRATION_SLOTS
     - 4
     - migrations in flight per bankset
   * - WB_BUFFER_DEPTH
     - 16
     - write-back buffer lines per memory interface
   * - AXI_READS
     - 32
     - outstanding reads per memory interface (5-bit AXI ID)
   * - VC_DEPTH
     - 4
     - flits per virtual channel in each router input

Address map
-----------

Bits [5:0] of the byte address are the line offset, and bits [39:6] form the 34-bit line address
that every unit carries. Above the offset sit the bankset field, the set index and the tag. With S
standing for log2(BANK_KB), the fields are as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 28 24 32

   * - Banksets
     - Bankset
     - Set index
     - Tag
   * - 2
     - bit [6]
     - bits [S+6:7]
     - bits [39:S+7]
   * - 3
     - line address modulo 3
     - bits [S+7:8]
     - bits [39:S+8] followed by bits [7:6]
   * - 4
     - bits [7:6]
     - bits [S+7:8]
     - bits [39:S+8]

The tag is 24 bits wide in the default build, 28 bits in the ``make pnr`` build and at most 29
bits (``MAX_TAG_W``). The decode functions ``addr_bankset``, ``addr_set``, ``addr_tag`` and
``addr_join`` in ``cm_pkg`` are the reference for every unit.

With three banksets the bankset is the line address modulo 3. It is computed without a divider by
summing the base-4 digits of the line address and folding the sum twice (``mod3``). The set index
still starts at bit 8, so bits [7:6] are part of neither the bankset nor the set. Two line
addresses that differ only in bits [7:6] (for example values 0 and 3) can have the same residue,
set and upper tag, so the tag keeps bits [7:6] to keep such lines apart.

Within a hub bank the sub-bank is given by the two low set-index bits (``addr_subbank``).

Banksets with an even number use memory port 0 and those with an odd number use memory port 1
(``bankset_mem_port``). With three banksets, port 0 serves banksets 0 and 2 and port 1 serves
bankset 1. The AXI address of a line is its line address followed by six zero bits.

Placement
---------

A miss fills one bank of its line's bankset, the fill bank. The locator chooses the fill bank when
it allocates the miss-status register, by the policy that the PLACEMENT register selects, and the
miss keeps it to the end. Lines that are already resident stay where they are, because the
locator finds a line in any bank of its bankset.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Policy
     - PLACEMENT.STATIC
     - Fill bank
   * - local (reset value)
     - 0
     - the requester's yard bank, so bank number c for a miss of core c
   * - static
     - 1
     - the line's static bank, from the line address alone

Local placement is the reset value, and every target of the Verification chapter is measured with
it. The fill data of a streaming load then crosses the mesh once, from the memory corner to the
requester's yard bank, reaches the core over the local path, and the L1's later Evict of the line
hits its near probe. Under static placement the data of eight misses in nine cross the mesh a
second time, from another bank to the core, and seven Evicts in nine go on to the locator and to
a far bank. At the bandwidth target of the default build that puts more than one flit per cycle on the
locator intake and on the busiest edge-to-center links (see the Design review chapter, row R15).

The bank picks the victim in the fill bank as for any fill. Under local placement the new lines
of one core fit only in that core's yard banks, and another core reaches them as far hits until
migration moves them (see Migration policy). The static policy spreads the fills of every core
over all banks of the bankset, for workloads in which one core needs more than its yard holds.

The static bank is read from a constant table indexed by the six low bits of the set index,
zero-extended when a bank has fewer than 64 sets, XORed with every six-bit group of the tag from the
low end, the last group zero-extended (``static_bank``). The table entry for index i is i modulo
(NUM_CORES + 1), where the value NUM_CORES names the hub bank. Mixing set bits into the index makes
consecutive lines of one stream rotate over all banks of the bankset. Folding in the whole tag keeps
streams of several cores whose regions are aligned to any power of two from landing on one bank,
where they would share its fill buffers and command queue and wait for each other's victim choice in
the same set.

Under local placement the misses of one core to one bankset share the fill buffers and the
command queue of one yard bank, so that core has at most FILL_BUFFERS (4) reads in flight to each
bankset, 16 in the default build, and its misses to one set wait for each other's victim choice.
Misses of different cores to one set go to different banks and do not wait for each other.

Mesh node map
-------------

The mesh has 16 routers at coordinates (x, y), numbered 4y + x. Every build keeps all 16 routers,
and a router whose endpoint is absent in a smaller build still forwards traffic.

.. list-table::
   :header-rows: 1
   :stub-columns: 1

   * - y \\ x
     - 0
     - 1
     - 2
     - 3
   * - 0
     - memory port 0
     - core 0
     - core 1
     - maintenance
   * - 1
     - core 7
     - hub and locator 0
     - hub and locator 2
     - core 2
   * - 2
     - core 6
     - hub and locator 3
     - hub and locator 1
     - core 3
   * - 3
     - spare
     - core 5
     - core 4
     - memory port 1

An edge node contains one core port adapter and the core's NUM_BANKSETS yard banks. In a four-core
build core c occupies the node of core 2c of the table (``core_slot``), so each of the four center
routers has one core beside it. With two banksets, the hub banks and locators of banksets 0 and 1
sit at (1,1) and (2,2), beside their memory ports. The spare corner is reserved and has no
endpoint. The migration engine of a bankset sits beside its locator.

Traffic between a node outside the hub region and the hub region always passes through one fixed
center router, given by ``SLOT_CENTER``, ``MEM_CENTER`` and ``MAINT_CENTER``.

.. list-table::
   :header-rows: 1

   * - Node
     - Router
     - Center router
   * - core 0 and core 7
     - (1,0) and (0,1)
     - (1,1)
   * - core 1 and core 2
     - (2,0) and (3,1)
     - (2,1)
   * - core 3 and core 4
     - (3,2) and (2,3)
     - (2,2)
   * - core 5 and core 6
     - (1,3) and (0,2)
     - (1,2)
   * - memory port 0
     - (0,0)
     - (1,1)
   * - memory port 1
     - (3,3)
     - (2,2)
   * - maintenance
     - (3,0)
     - (2,1)

Endpoint numbering
~~~~~~~~~~~~~~~~~~

Every unit that sends or receives mesh messages is an endpoint with a 6-bit number, carried in the
``src`` and ``dst`` header fields.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Endpoint
     - Numbers
     - Function
   * - core port adapter of core c
     - 0 to 7
     - ``ep_core(c)`` = c
   * - yard bank of core c in bankset b
     - 8 to 39
     - ``ep_yard(c, b)`` = 8 + 4c + b
   * - hub bank of bankset b
     - 40 to 43
     - ``ep_hub(b)`` = 40 + b
   * - locator of bankset b
     - 44 to 47
     - ``ep_locator(b)`` = 44 + b
   * - migration engine of bankset b
     - 48 to 51
     - ``ep_migration(b)`` = 48 + b
   * - memory interface p
     - 52, 53
     - ``ep_mem(p)`` = 52 + p
   * - maintenance unit
     - 54
     - ``EP_MAINT``
   * - no endpoint
     - 63
     - ``EP_NONE``

The four sub-banks of a hub bank share its endpoint number. The switch picks the sub-bank from the
address of each flit. Endpoints 40 to 51 sit behind the hub switch (``ep_in_hub``).

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Unit
     - Instances
     - Function
   * - core port adapter (``cm_core_port``)
     - one per core
     - accepts core requests, sends near probes, goes to the locator after two misses or a Retry,
       returns responses in request order from a 32-entry reorder buffer, orders snoops against
       responses, answers probe fences
   * - mesh fabric (``cm_mesh``, ``cm_router``, ``cm_edge_node``, ``cm_hub_switch``)
     - 16 routers, 8 edge nodes, one hub switch
     - 4x4 mesh with three virtual channels, the local path of each edge node, and the switch
       between the center routers and the hub endpoints
   * - bank controller (``cm_bank``)
     - NUM_CORES x NUM_BANKSETS yard banks and NUM_BANKSETS hub banks
     - tags with parity, data with SECDED, directory state, pipelined tag path, transaction table,
       fill buffers, tree pseudo-LRU
   * - coherence engine (``cm_coherence_engine``)
     - one in every bank sub-bank
     - expands a sharer vector into snoops or fences, counts the answers, merges dirty data
   * - bankset locator (``cm_locator``)
     - one per bankset
     - location directory with parity, miss-status registers, per-line conflict queue, fill and
       eviction sequencing, command port to the banks
   * - migration engine (``cm_migration_engine``)
     - one per bankset
     - takes candidates from banks, limits their rate, holds the line buffers of up to four swaps
   * - memory interface (``cm_mem_if``)
     - one per AXI port
     - AXI4 master, read tracker, 16-line write-back buffer, write tracker and read-after-write
       checks
   * - maintenance unit (``cm_maint``)
     - one
     - APB4 registers, maintenance operations, error log, counters, interrupt
   * - top level (``cm_l2_top``)
     - one
     - reset synchronizer, instances and sidebands

Each bank controller is one parameterized design. A yard bank has one sub-bank. A hub bank has four
sub-banks, each with its own tag path, data array, fill buffers and transaction table, so each
sub-bank accepts one request per cycle.

A sub-bank issues a pass only when its core and locator output queues have a place for it and for
every pass already behind the tag read. A message that leaves its queue in the issue cycle counts
as gone. With four-entry queues and three stages after issue, a stream of hits that answer with one
flit is then issued every cycle while the response link takes a flit every cycle, and a stream of
data hits keeps the link busy once the queue has filled.

A migration holds a way across several commands, so its lock is kept apart from the transaction
table in a lock table of MIGRATION_SLOTS entries per sub-bank, each holding a set and a way. A
locked way keeps its tag, data and directory fields, never matches a lookup and is never chosen as
a victim, and an Unlock only clears the entry. Install data waits in a buffer of BANK_CMD_CREDITS
lines per sub-bank, taken in command order. An Allocate that finds no way it may choose is parked
in the transaction table and tries again whenever an entry is released or a lock ends, so the
commands behind it, among them the Install, Release or Unlock that frees a way, go on. A
LockVictim that finds no way is answered with Nack, because the migration that holds the way may
wait for this one.

A sub-bank forwards every fill beat to the requester as it arrives, or as soon as the Allocate
arrives when the beat came first, with the state that the locator granted in the Allocate. Beats
wait in the fill buffer, which shares its read port with the install and gives the install the
port first. A forward unit keeps the requester of each fill id and the beats already read, and a
two-entry queue holds the beats until the response link takes them. The install waits until the
victim has left and both beats have been read out, writes the line with the requester as its one
sharer, and answers the core no more.

Every bank command of a locator leaves through its command port, one per cycle, into a two-entry
request queue. A migration command goes first. The Allocate of a miss and the command of a lookup
(a forward, a parity eviction or a maintenance command) take turns, so after an Allocate the next
lookup command goes first and then the waiting Allocate. No miss issues while a maintenance
command waits. An Allocate that holds its command and write-back credits therefore waits behind
at most one lookup command, besides migration commands.

Mesh fabric
-----------

The mesh carries three message classes on separate virtual channels: request, snoop and response.
A flit holds a full header (``cm_hdr_t``) and a 256-bit payload, and a message that carries a
line travels as two consecutive flits of its class. Links use credit flow control per virtual
channel. Routing is XY. A router takes one cycle and a link takes one cycle. Allocation is
round-robin, so no input starves.

The center routers take the flits of the hub switch on their local inputs without a register
(``LOCAL_BYPASS``), so a flit can leave in the cycle in which it arrives. The hub switch drives
these inputs from the output registers of its center ports. A bypassed flit is offered only when
no stored flit of its input wants an output, and it takes an output only when no stored flit of
any input asks for that output. A flit that is refused is stored and from the next cycle takes its
turn in the round robin like any other. The grants of the stored flits therefore never depend on
the bypassed input, which was needed when the switch drove these inputs late in the cycle and is
kept because it costs no cycle.

Delivery is in order for each source port, destination and class, because the path is fixed and
every buffer is a FIFO. The four sub-banks of a hub bank count as separate sources and
destinations for this rule, although they share an endpoint number. A memory interface sends to a
given destination always through the same one of its two ports, and an edge node sends each class
through one fixed local port.

The fabric fills the ``route`` header field when a flit enters it. A flit between two endpoints
outside the hub region is routed to the destination's router. A flit into the hub region is routed
to the source's center router and a flit out of it enters the mesh at the destination's center
router. A flit between two endpoints of one hub group (the sub-banks, the locator and the migration
engine of a bankset) passes through the switch only, and a flit to a hub endpoint of another
bankset enters the mesh at that bankset's center router.

Router buffers
~~~~~~~~~~~~~~

Every router input holds VC_DEPTH flits for each virtual channel in its own circular queue, and
the credit for a flit returns to the sender one cycle after the flit leaves. The request and
response queues store whole flits, because both classes carry lines. The response class carries
read data, write-back, snoop and fill data and the locked line of a migration, and the request
class carries OP_MEM_WRITE and OP_INSTALL. The snoop class never carries data. OP_SNP_INVALIDATE,
OP_SNP_DOWNGRADE and OP_FENCE set only the fields listed below, so a snoop entry stores those
fields alone (``cm_snoop_entry_t``). The buffer rebuilds the flit when it reads the entry, with
the class set to CLASS_SNP and every other field zero, so a receiver sees the flit exactly as it
was sent. An assertion in the buffer checks that every arriving snoop has zero in the fields that
are not stored.

.. list-table::
   :header-rows: 1
   :widths: 16 54 14 16

   * - Class
     - Stored per entry
     - Bits
     - Bits per input
   * - request
     - whole flit
     - 361
     - 1,444
   * - snoop
     - ``route``, ``dst``, ``src``, ``op``, ``addr``, ``core``, ``owner``, ``last``
     - 61
     - 244
   * - response
     - whole flit
     - 361
     - 1,444

An input therefore holds 3,132 bits instead of 4,332. The same buffer serves the ejection ports
of the edge nodes and mesh endpoints and the center inputs of the hub switch.

Edge node
~~~~~~~~~

An edge node joins the core's adapter and its yard banks to the edge router, which has two local
ports. Traffic between the adapter and its own yard banks stays inside the node on a local path,
which runs from the adapter's output register to the bank input without a register. Other traffic
uses the router's local ports.

The node injects the request class through the first local port and the snoop and response
classes through the second. A class never changes port, so the flits of one class enter the mesh
in the order in which the node sent them, exactly as through a single port, and the ordering rule
of the section Mesh fabric holds. The near-probe copies and the far requests of the adapter never
wait behind the yard banks' data responses, credits and victim reports. The request queue of the
second router input and the snoop and response queues of the first are never written. The router
delivers to the node through the local port that the side table gives the source (see Local port
sides), as at the other routers with two local ports, and the node keeps an ejection buffer for
each port. Every yard bank takes flits from both ejection buffers and from the
local path under one round-robin arbiter.

The adapter has two intakes, each of one flit per cycle. The mesh intake takes the flits of both
ejection buffers, and the local intake takes those of the node's own yard banks, each under a
round-robin arbiter of its own. A yard bank of the node always reaches the adapter on the local
intake and every other source on the mesh intake, so the flits of one source and class reach the
adapter in order. Both intakes can deliver a response, a snoop, a fence or an ordered invalidation
in the same cycle, and the adapter takes both at once.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Adapter part
     - Per intake
   * - reorder buffer
     - one answer per cycle, with a beat store of ROB_DEPTH x 2 beats written by that intake only.
       Both beats of an answer come from one bank and so use one intake, which the slot records
   * - near-probe, far-request credits
     - one return per cycle, so a pool can get two returns in one cycle
   * - snoop unit
     - a snoop queue and an ordered-invalidation queue. The four queue heads take turns, one
       ordering decision per cycle
   * - probe fences
     - one fence per cycle into the four shared fence entries. The local intake is ready for the
       snoop class only while an entry is left for it after the mesh intake's
   * - WriteBack buffers
     - one Pull and one Ack per cycle. A pulled buffer waits for its beats, and the buffers that
       are ready send in turn

A near probe leaves the adapter as one flit addressed to the yard bank. The edge node delivers it
over the local path and, in the same cycle, sends a copy addressed to the hub bank into the mesh.
The adapter's request channel is ready only when both copies can go.

Hub switch
~~~~~~~~~~

The hub switch joins the four center routers, with two local ports each, to the hub sub-banks,
the locators and the migration engines. A core enters and leaves the hub region through the center
router beside its edge router, so every hub bank is one mesh hop from every core. A flit from a
center router passes the switch without a register. It is decoded in the cycle between the center
router's output register and the sub-bank's tag macro, which registers the address. A flit from a
hub endpoint waits one cycle in the switch, in an output register of its center port or in a turn
register. Without the switch, a core would be up to three hops from the hub bank of its line and
the hub-hit target could not be met.

Every source of the switch moves at most one flit per cycle. The sources are the eight center
ports, each sub-bank, each migration engine and two for each locator. The locator's request class
uses one source and its snoop and response classes the other, so a locator can send a command and
a credit or snoop in the same cycle. The locator's transmit channels keep one valid and one flit
per class, and the switch splits them. Each source chooses one of its classes by round robin in
every cycle, and the choice moves on only when the chosen flit leaves. A class takes part in the
choice only if it can leave at once:

* A flit of a center port, when its hub endpoint was ready for the class in the previous cycle.
* A flit of a hub endpoint for another hub group or outside the hub region, when the center port
  it leaves through has a credit for the class.
* A flit of a hub endpoint for its own group, when the source's turn register is empty and the
  target was ready for the class in the previous cycle.

The chosen flit therefore waits at most for the round robin of the one center port or hub endpoint
that it competes for, and a class that is held by its credits or by its target never delays the
other classes of its source. In particular a response never waits behind a request that cannot
move, as Flow control and credits requires. The ready inputs are registered before the choice so
that they do not pass the class choice and the intake arbiter in one cycle. The hub endpoint still
checks its ready input of the present cycle, and a flit whose class is no longer ready stays where
it is, so a ready input that falls costs one idle cycle of that endpoint and never a flit.

Each hub endpoint takes one flit per cycle, chosen by round robin among the center ports and the
turn registers of its group that offer it a flit. Each center port sends one flit per cycle into
its center router, chosen by round robin among the hub sources of its side that offer it a flit,
and takes the credit of that flit's class. The chosen flit is held in the port's output register
for one cycle, because the choice starts from the destination of a hub endpoint's flit, which
arrives late in the cycle, and the center router's local input leaves too little of the cycle to
pass it on. The snoop class keeps only the fields of a router's snoop entry through the class
choice and the turn registers (see Router buffers), and an assertion checks every snoop that a hub
source sends.

A flit that turns inside a hub group waits one cycle in the turn register of its source, one
register for each source. The source fills an empty register through its class choice. A full
register whose flit leaves in a cycle is refilled in the same cycle when the source has chosen no
other class, so a stream of one source to its own group moves one flit per cycle. The choice of the
other classes does not wait for that refill, because the turn register learns late in the cycle
whether its flit has left.

Each arbiter whose grant selects a flit (the class choice of a source and of a center port, the
intake of a hub endpoint and the output of a center port) has a second copy with the same requests
and pointer, whose grant only selects the flit. The handshakes and the credits are taken from the
first copy and do not wait behind the buffer tree that spreads the grant over every bit of the
flit. Assertions check that both copies agree in every cycle. The refill arbiter of a turn
register has no copy, and its grant drives both the flit selection and the source's ready.

Every class of a source reaches a given destination through one center port or through its one
turn register, and every center port and router buffer is a FIFO, so delivery stays in order for
each source, destination and class. The switch carries assertions on every source channel
(handshake, class and source fields), on the single class moved by a source per cycle, on the
turn registers (no overwrite, no pop when empty, one target, a refill only when no other class
moves), on the credits of every center port and on every flit it delivers (destination, sub-bank,
ready input).

Local port sides
~~~~~~~~~~~~~~~~

A router with two local ports delivers a flit through the port that a constant table gives its
source (``side_table``), so every flow keeps one path. The table spreads the cores over the eight
ports of the hub switch, so that the traffic of two cores never shares a center-router port. With
eight cores the two cores of a center router take different ports, and each core's adapter and
yard banks share one. With four cores each center router has one core, and its adapter and its
yard banks take different ports.

.. list-table::
   :header-rows: 1
   :widths: 22 14 32 32

   * - Center router
     - Local port
     - Eight cores
     - Four cores
   * - (1,1)
     - 0
     - core 0
     - adapter of core 0
   * - (1,1)
     - 1
     - core 7
     - yard banks of core 0
   * - (2,1)
     - 0
     - core 2
     - yard banks of core 1
   * - (2,1)
     - 1
     - core 1
     - adapter of core 1
   * - (1,2)
     - 0
     - core 6
     - yard banks of core 3
   * - (1,2)
     - 1
     - core 5
     - adapter of core 3
   * - (2,2)
     - 0
     - core 4
     - adapter of core 2
   * - (2,2)
     - 1
     - core 3
     - yard banks of core 2

The other endpoints use port 1, except the hub endpoints of banksets 0 and 1 and memory
interface 0, which use port 0. At a memory corner the yard banks of half the cores arrive on each
port (cores 0, 2, 4 and 6 on port 0 with eight cores, cores 1 and 3 with four), and with four
banksets the two banksets of a memory port arrive on different ports. In the other direction a hub
source enters its center router on a fixed port: sub-banks 0 and 2 and the locator's request
source on port 0, sub-banks 1 and 3, the locator's snoop and response source and the migration
engine on port 1.

Memory corners
~~~~~~~~~~~~~~

Each memory interface has two local ports on its corner router, because one port cannot carry the
fill data of an AXI port that is 85% busy together with its other traffic. The maintenance and
spare corners are the only routers with one local port.

Sidebands
---------

Some signals travel on registered point-to-point wires instead of the mesh.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Sideband
     - From and to
     - Content
   * - miss read (``cm_miss_read_t``)
     - each locator to the memory interface of its bankset
     - line, MSHR number, fill id and fill bank of a miss, in the cycle after its miss-status
       register is allocated, or later when the fill bank has no free fill buffer or a read left
       in the cycle before
   * - FillSent (``cm_fill_sent_t``)
     - memory interface to the locators of its banksets
     - bankset and MSHR number, in the cycle after the line leaves the read tracker for its
       output register
   * - write-back credit return
     - memory interface to each locator
     - a 2-bit count of write-back credits returned per bankset and cycle
   * - write-back drain
     - maintenance unit to both memory interfaces and back
     - a request level held until both answer done, once every write marked at the request has
       its B response (see the Protocol chapter, section Maintenance operations)
   * - request event (``cm_event_t``)
     - every adapter to the maintenance unit
     - one per completed request with opcode, served location and latency
   * - error events
     - banks, locators and memory interfaces to the maintenance unit
     - correctable and uncorrectable data errors, tag parity errors, locator parity errors, AXI
       read and write errors, each with its line address
   * - configuration and error injection
     - maintenance unit to banks, migration engines and locators
     - migration enables, thresholds, rate limiter, placement policy, armed error injections
   * - migration control
     - migration engine and its locator
     - start, commit and cancellation of a migration, and the line-buffer read of the Installs,
       whose address leads the word by one cycle because the engine registers the word (see the
       Protocol chapter, section Migration)
   * - initialization done
     - every bank and locator to the top level
     - tag sweep ended, combined into ``init_done_o``

Flow control and credits
------------------------

A request-class flit never waits in the mesh for its destination. Every flow of request-class
messages holds end-to-end credits for the queue at its destination, and a credit is taken when the
message is sent. Every response-class message is consumed at once into storage that is reserved for
it, and no unit blocks its response intake on its own output. The snoop class is not credited end
to end. An adapter holds back a snoop only while a response for the same line that was sent before
the snoop is still on its way, which the response class always delivers.

.. list-table::
   :header-rows: 1
   :widths: 20 18 18 22 22

   * - Pool
     - Holder and queue
     - Size
     - Taken with
     - Returned by
   * - near probe, yard
     - adapter, near-probe queue of its yard bank
     - YARD_REQ_CREDITS (4) per yard bank
     - OP_REQ_NEAR
     - the bank's first answer to the probe (OP_RSP_MISS, OP_RSP_PULL, OP_RSP_ACK or beat 0 of
       OP_RSP_DATA)
   * - near probe, hub
     - adapter, near-probe queue of each hub sub-bank
     - HUB_REQ_CREDITS (2) per sub-bank
     - OP_REQ_NEAR (the sub-bank of the address)
     - as for the yard
   * - far request
     - adapter, locator input queue
     - LOC_REQ_CREDITS (4) per locator
     - OP_REQ_FAR
     - OP_CREDIT (CREDIT_LOC_REQ) when the request leaves the input queue
   * - maintenance request
     - maintenance unit, locator input queue
     - 1 per locator
     - OP_MAINT_REQ
     - OP_CREDIT (CREDIT_MAINT) when the request leaves the input queue
   * - bank command
     - locator, command queue of each yard bank and hub sub-bank
     - BANK_CMD_CREDITS (4) each
     - every command (forward, Allocate, migration, parity eviction, maintenance)
     - the OP_VICTIM of an Allocate or LockVictim that chooses a way (``credit`` =
       CREDIT_BANK_CMD), or for every other command, a parked Allocate included, OP_CREDIT
       (CREDIT_BANK_CMD) with the command's address when the command leaves the queue
   * - fill buffer
     - locator, fill buffers of each yard bank and hub sub-bank
     - FILL_BUFFERS (4) each, with ids 0 to 3
     - the miss read (the id travels in the Read, the Allocate and every fill flit)
     - OP_CREDIT (CREDIT_FILL) with the id, after the line is installed
   * - write-back
     - locator, write-back buffer of its memory interface
     - WB_BUFFER_DEPTH divided by the number of banksets on that port (8 in the default build)
     - OP_ALLOCATE, OP_PARITY_EVICT and OP_MAINT_WAY
     - see below

A parked Allocate returns its command credit at once. Were it returned with the victim report,
BANK_CMD_CREDITS Allocates parked in different sets of one bank would hold every credit, and the
Install, Release or Unlock that frees one of their ways could never be sent.

The near-probe queue of a yard bank holds 4 entries and that of a hub sub-bank 2 x NUM_CORES
entries, the sum of the credits that can point at it. The locator input queue holds
LOC_REQ_CREDITS entries per core plus one for maintenance.

The write-back buffer pairs the second beat of a write-back with its first by source and line
address. The sub-banks of a hub bank share the bank's endpoint, and their write-backs can
interleave in the mesh.

A write-back credit comes back in one of three ways. The locator returns it to its own pool when
the answer to its command shows that no write-back can follow. That answer is a victim report
with ``valid_line`` = 0, a victim report of a line that is clean in the bank and that no L1 holds
in E or M (``dirty`` = 0, ``state`` I or S), a VictimDone with ``dirty`` = 0 whose report returned
no credit, or a command completion with ``dirty`` = 0.
Otherwise the memory interface returns it on the sideband when the entry's data leaves the buffer
after its last W beat. When a second write-back replaces data still held in the buffer, the memory
interface returns one credit at once, because the replacement takes no new entry.

Each memory interface can hold every read that its locators' miss-status registers can issue, so
the read of a miss is always accepted. The read travels on the miss read sideband, not in the
mesh. A locator sends at most one read every other cycle, and the memory interface takes one read
per cycle from its two locators in turn, so the two-entry read queue it keeps for each locator
never overflows.

Any wait that remains after these rules is a wait on one line behind a transaction that needs only
snoop answers, fence answers, fill data or write-back acknowledgments to finish, all of which
travel in the response class.

Storage
-------

Arrays of more than 4,096 bits sit behind RAM wrappers (``cm_ram_1p`` and ``cm_ram_1r1w``) that
map them onto ASAP7 macros. The fakeram macros have one port and no write mask, and the
fakeregfile macros have one read and one write port. Smaller arrays are flops.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Array
     - Contents per entry
     - Organization
   * - data
     - one 256-bit beat and 32 check bits
     - one-port macros, the two beats of a line in separate columns read in the same cycle, every
       write a whole beat
   * - address tag
     - tag and one parity bit
     - one one-port macro per way, written only when a line is installed, evicted or moved
   * - directory
     - MESI state (2 bits), sharer vector (8), dirty (1), sticky shared (1), migration counter (2)
     - 1R1W register files or flops, so that an update never takes a read cycle from the tag path
   * - replacement
     - tree pseudo-LRU, 15 bits per set
     - flops
   * - locator table
     - tag, valid and parity for every way of every bank of the bankset
     - one access reads a set for all banks

Data is protected by a (72,64) SECDED code, four code words per beat. Poison is stored as a
reserved check-bit pattern (the correct check bits XOR 8'hfe) in all four words of a beat. No
single-bit error produces that syndrome, and one further bit error turns it into an uncorrectable
syndrome, so a poisoned beat never decodes as clean or correctable. The address tags and the
locator table carry one parity bit per entry.

Latency and bandwidth budgets
-----------------------------

The tables below are design budgets. The measured values are printed by ``make test``, and the
requirements are those of the section Targets of the Verification chapter.

Uncontended read hits, in cycles from the cycle in which the request is accepted (cycle 0) to the
cycle that drives the first data beat to the core:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Cycle
     - Yard hit
     - Hub hit
   * - 1
     - adapter drives the local path, tag macro registers the address
     - adapter writes the edge router's local input
   * - 2
     - tag read and compare
     - edge router to the link
   * - 3
     - data read, both beats
     - link to the center router
   * - 4
     - ECC correction, response register
     - center router to its output register
   * - 5
     - local path to the adapter
     - switch decodes, tag macro registers the address
   * - 6
     - adapter drives the first beat
     - tag read and compare
   * - 7
     -
     - data read, both beats
   * - 8
     -
     - ECC correction, response register
   * - 9
     -
     - switch to the output register of its center port
   * - 10 to 13
     -
     - center router, link, edge router, adapter
   * - 14
     -
     - adapter drives the first beat
   * - budget
     - 6 of 10
     - 14 of 14

A far hit takes a near probe, a trip to the locator and a forward, about 40 cycles.

For the bounded wait, eight ReadUniques to one line are served one after the other by the bank
that holds it. Each handoff costs a snoop to the previous owner, its data back, a pass through the
bank and the response, at most about 40 cycles across the mesh. Eight handoffs and one first miss
come to about 400 cycles of the 600 allowed.

For memory bandwidth, 85% of two 256-bit ports is 0.85 lines per cycle. With 16 miss-status
registers per locator, 64 in all, this needs a register lifetime of at most 75 cycles. A 50-cycle
memory (AR handshake to first R beat) leaves 25 cycles for the locator pipeline (3), the miss read
sideband (1), the read queue and AR issue (2), the second beat (1), FillSent (1) and the wait of a
freed register for the next miss. The read goes on its own wires because in the mesh it waited
behind Allocates and forwards at the locator's command port and then crossed the busiest links of
the hub region. It leaves in the cycle of allocation and does not wait for the Allocate, which can
be held at the command port, because the fill buffers take data that arrives before its Allocate.
The budget is also why a miss-status register is freed at FillSent and not at
installation. A core that streams at 0.106 lines per cycle with a miss latency of about 110 cycles
keeps 12 misses outstanding, which the 32-entry reorder buffer allows. Each memory corner sends 0.85
fill flits per cycle through its two local ports. The miss reads leave the hub region on their own
wires, which keeps 0.85 flits per cycle off its eight switch ports.

At that rate a core also sends an Evict or WriteBack for every line it loads. Each load and each
Evict or WriteBack sends a near-probe copy, and every load goes far. Under local placement the
Evict or WriteBack hits its line in the core's own yard bank, so the request port of an edge node
carries 0.106 x (2 + 1), about 0.32 flits per cycle. Under static placement seven in nine of them
also go far, which gives 0.106 x (2 + 1 + 7/9), about 0.40 flits per cycle. Its second port carries the data responses, credits and victim reports of the four yard
banks and the adapter's snoop answers. The two streams use separate ports so that the near probe
and the far request never wait behind the data of an install.

A far request holds its credit from the adapter until the locator's OP_CREDIT is back at the
adapter. The credits are sized for static placement, the heavier case. In a stream every load goes
far, and under static placement so does every Evict or WriteBack whose line was filled into
another core's yard bank, which is seven in nine. A core that streams 0.106 lines per cycle
therefore sends 0.047 far requests per cycle to each of four locators (0.027 under local
placement). The credit came back 42 cycles after the request was sent, on average in the
bandwidth test with two credits and static placement (``make run.bandwidth.1``). That rate and
that loop keep 0.047 times 42, about 2 credits, in use on average, which leaves no room for the
burst of far requests that follows a group of near answers. LOC_REQ_CREDITS is therefore 4, and
the locator input queue has 33 entries.

Migration policy
----------------

Lines move between the banks of their bankset by the policy of "Nahalal: Memory Organization for
Chip Multiprocessors" (Section 4.2). Each line is mapped to one bankset by its address and may live
in any bank of that bankset. A line that more than one core uses is moved to the hub, and a line
used by one core is moved toward that core's yard. Lines move gradually, one swap at a time, and
never leave their bankset, so both lines of a swap are locked by the same locator.

A line is classified shared when a core accesses it while the sharer bit of another core is set.
The sticky shared bit records this and keeps the classification until the line leaves the hub. A
shared line belongs in the hub, and a private line belongs in the yard of the core that accesses
it. An access is a ReadShared, ReadUnique or Upgrade. Every access that a bank serves, near or
forwarded, increments the line's 2-bit migration counter when the line is not where it belongs and
clears it when it is. When the counter reaches the configured threshold (one for the yard and one
for the hub), the bank sends a candidate to its bankset's migration engine and clears the counter.
An Evict or WriteBack gives the line up, so it changes neither the counter nor the sticky shared
bit. Counting it would mark a line shared when one core drops it while another holds it, and would
move a line toward a core that has just let it go.

Candidates are hints. The engine drops a candidate when migration toward its destination is
disabled, when its candidate queue is full, or when the rate limiter has no token. The rate
limiter holds up to a configured number of tokens and adds one every configured period. The
thresholds, enables and rate-limiter settings are registers (see the Registers chapter).

A migration swaps the line with a victim chosen in the destination bank at the same set index. An
empty way makes it a plain move. When the destination is the hub and its set is full, the victim
is the least recently used line of that hub set, which spills to the yard slot that the incoming
line leaves. The sequence is specified in the Protocol chapter, section Migration.

The average access time that migration should reach is estimated with Equation 1 of the reference
document (Section 5.2.2), T_L = T_b + 2δ(P_p N_p + P_s N_s + P_ws N_s), where T_b is the bank
access time, δ the latency of one hop, P_p, P_s and P_ws the fractions of accesses to private
lines, to shared lines and of writes to shared lines, and N_p and N_s the average distances in hops
to private and shared lines.
