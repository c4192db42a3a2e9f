Verification
============

Comoe-L2 is verified at the top level by a class-based, constrained-random SystemVerilog testbench
that checks the block against one transaction-level reference model. The testbench and the model
are written from this specification and the port list of ``cm_l2_top``, not from the RTL. The
hardest units also have testbenches of their own, the protocol is model-checked, and the
properties that simulation finds hardest to reach are proved formally. Every simulation runs on
Verilator 5.052 with assertions enabled and a random initial state.

Testbench
---------

The testbench top instantiates ``cm_l2_top`` with the parameters of the configuration under test.
A test is chosen at run time with ``+TEST`` and a seed with ``+seed``. A failed check of data,
ordering, protocol or progress prints an ``ERROR`` line and ends the run with ``$fatal`` at once.
A failed target check or check of a cover point that the test must reach (a required cover point,
a race window, a swept cycle) prints a note instead, and the run goes on through the test's
read-back, the copy report and the end-of-test checks of the environment. After them the run prints
one ``ERROR`` line for each such failure, in the order they were found, and ends with ``$fatal``,
or prints ``TEST PASSED`` when there was none. A missed target therefore cannot hide a data error
later in the run, because that error ends the run first. A cycle watchdog fails any test that stops
making progress.

Verilator ends a run at the first failed check or RTL assertion without running ``final``
blocks, so ``dv/tb/tb_exit.cpp`` registers an exit callback that prints
``stopped at cycle N, seed S`` in that case. The same file notes SIGTERM, which the wall-clock
time-out of ``scripts/sim.sh`` sends, and the testbench then fails at its next cycle.
``scripts/sim.sh`` gives the cycle on the result line of every failed run.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Function
   * - L1 agent, one per core
     - A small MESI cache with random loads, stores and evictions over an address pool set by the
       test, so that evictions and conflicts are frequent. It writes E lines silently, evicts
       by Evict or WriteBack, and meets every obligation of the Interface chapter (section
       Obligations of the L1). Every store writes a fresh value made of the core, the line and a
       sequence number. The agent can apply random backpressure within those obligations. Every
       output of the agent comes from its own state at the last clock edge and never from a ready
       input of the same cycle, so WriteBack and snoop data beats start in the cycle after their
       request or snoop answer is accepted, at the earliest.
   * - AXI memory model, one per port
     - A memory with random latency, random backpressure on all five channels, read data out of
       order across IDs, SLVERR and DECERR injected on reads and writes at rates set by the test,
       and poison stored from WUSER and returned on RUSER. A fixed mode answers every read 50
       cycles after the AR handshake without backpressure. Initial contents are a fixed function
       of the address.
   * - APB driver
     - Reads and writes registers, and checks ``pslverr_o`` where the test expects it.
   * - reference model
     - Keeps the current value of every line. A store by the agent that holds the line in M
       updates it. Every read is checked against the last write ordered before it. A line filled
       poisoned by an AXI read error keeps the memory value beside its poisoned copy. While no L1
       has written the line or returned it dirty, its write-back is an error, and a later fill
       brings the memory value back clean.
   * - scoreboard
     - Follows every request to its response and checks that each is answered exactly once, in
       request order per core, within a bound.
   * - coverage collector
     - Samples the cover points listed below.

The reference model and the scoreboard check the following on every run.

* A data response delivered with grant S, E or M carries the current value of the line.
* The data of a ReadShared that completes with grant I equals a value that the line held between
  the acceptance of the request and the delivery of the response.
* A beat poisoned by an injected uncorrectable error or an AXI read error is delivered poisoned on
  every later read until the line is filled again from memory, and no other beat is ever
  delivered poisoned. A fill brings the poison back only when the poisoned line was written back.
* Poison is accepted only on a line that an error named when it was reported. These are the line
  of a bank's uncorrectable data error event and the line of an AXI read with SLVERR or DECERR. A
  tag parity error never poisons a line.
  A request accepted after a bank reported an uncorrectable error on a line must receive at least
  one beat poisoned, until an L1 returns the line's data or the line is filled again from memory.
* Every AXI write carries the current value of its line, data and poison per beat, or an older
  value only when a core has been granted the line in E or M since the line held it. A line
  filled poisoned by an AXI read error and not written since is never written. Once a bank
  reports a tag parity error in the set of the way whose tag write took a parity fault, the line
  of that write is written only if an L1 has returned its data since its last fill or write,
  because a parity eviction of a clean line writes nothing. This holds until the line is next
  read or written on AXI.
* In every cycle a line is held in E or M by at most one agent, and then by no other agent in S.
* Every touched line holds its current value at the end of the test, checked by reading it back or
  in memory after a full flush.
* In every cycle the locator table of a bankset names at most one way for a line, and the tag
  arrays of its banks hold a line valid in at most two ways, the second being the locked source of
  a swap. Whenever no request, migration or install is in flight, the valid ways of the banks are
  exactly those that the locator tables name, so every resident line has exactly one valid L2
  copy, and every line held by an L1 has it. These checks run in the migration tests below.
* No snoop, response or AXI transaction appears before ``init_done_o`` and no request is accepted
  before it.

Unit testbenches cover the infrastructure modules, the mesh, the bank controller, the locator, the
memory interface, the maintenance unit, the migration engine and the core port adapter. Each
except the adapter's has its own reference model, and all follow the same conventions.

The core port adapter's testbench (``core_port``) drives both intakes of the adapter and plays
the L1, which takes every snoop and response at once and answers every snoop clean. Its expected
values come from the flits it sends and from the rules of the Protocol chapter, section Snoops and
responses.

* Ordering. One request of the core meets a snoop to its line: a ReadUnique and an Upgrade meet a
  sharer Invalidate, and a ReadShared and a ReadUnique meet an OP_INV_ORDERED. The snoop and the
  first answer come both from the hub, or the snoop from the hub and the answer from the yard, or
  the snoop from the yard and the answer from the hub, each on the intake of its bank. The answer
  arrives in every cycle from three cycles before the snoop to four cycles after it, the same
  cycle included when the two use different intakes, and the other near bank misses. The core must
  take the snoop once and every beat with the data and node sent, never take the snoop in the
  cycle of the first beat or between the beats, and take it before the response exactly when the
  answer arrives two or more cycles after the snoop. The request must retire. An answer one cycle
  after the snoop reaches the adapter in the cycle in which the snoop is ordered, and the cover
  point ``snoop_meets_answer`` must count that window.
* Two answers at once. Two reads are answered with data by the hub and by the yard, the younger
  shifted by -3 to 3 cycles, and their misses then arrive together. Both must reach the core in
  request order with their own data and grant. A read whose two near banks miss in the same cycle
  must send exactly one far request to its locator and complete with the far bank's data.
* Snoops, fences and Pulls on both intakes. Two Downgrades, then two fences, then an Invalidate and
  a fence arrive together on the two intakes. Every snoop must reach the core once, and every snoop
  answer and fence answer must go to the bank that sent it. Two WriteBacks pulled in the same cycle
  by the hub and by the yard must each send their own data once to their own bank, and both must
  retire when acknowledged together.
* Random rounds. Forty rounds of 2 to 16 reads are each served by the yard, by the hub or, after two
  misses, by a far bank on either intake, with every answer flit and locator credit at a random
  cycle on the intake of its bank. The reads must reach the core in request order with their own
  data, each read that both near banks missed must go far once, and every request must retire. The
  run must see data beats on both intakes in one cycle and both near answers of one request in one
  cycle, or it fails.

The mesh testbench (``mesh`` in the default build and ``mesh_small`` in the small build) drives
every endpoint of ``cm_mesh`` with random flits of every class and keeps a queue of expected flits
for each source port, destination and class. A delivered flit must be the head of its queue, at
the endpoint it names and while that endpoint is ready for its class, and every flit must arrive
within 2,000 cycles. The receivers lower the ready inputs of the request and snoop classes at
random and keep the response class ready, as a hub endpoint does. The testbench first measures
every path on an idle fabric against its budget (no cycle over the local path, 4 cycles from an
adapter to a hub sub-bank, 4 back and 2 per mesh hop), then runs random phases, drains, checks
that every credit is back, resets the mesh under saturation and sends again from the first cycle
after the reset. It also records which cores' adapters and yard banks reach each port of the hub
switch and which cores' yard banks reach each port of a memory corner. Each switch port must carry
exactly one core (its adapter and yard banks with eight cores, one of the two with four), and each
memory corner port the yard banks of half the cores (design review row R16). The random phases
must also refill a turn register of the hub switch in the cycle that its flit leaves for every
class, empty a turn register in a cycle in which its source moves another class, and hold a flit
of every class in a center port's output register after it took the last credit of its class, or
the run fails.

The migration engine's testbench plays the locator and the banks. It checks drops with the engine
disabled, with an empty token bucket and with a full candidate queue, counts starts against a
token-bucket model under a steady stream of candidates (within one token, because the refill phase
is not specified), checks that starts follow accepted candidates in order and name a free slot, and
runs migrations with every order of the two lock answers, interleaved beats, a Nack, an empty
victim way and a cancellation. The line buffers must return the lock fields, data and poison that
the banks sent in the cycle after the address, and the word must not change with the address before
the clock edge. A fifth candidate must wait until one of four open slots is freed. A Nack
from the destination bank must be reported as a lock with the victim way not locked.

The locator's testbench plays the engine, whose line-buffer word it returns from a register in the
cycle after the address, and answers the migration commands for the banks. It checks that a start of an absent line or of a line named at the wrong way is refused, that Lock
and LockVictim carry the slot, line, bank and way, that nothing else is sent before both lock
answers, that a commit sends the Installs with the buffered fields and data and a Release for a
move, and that later requests are forwarded to the new ways. A request for a migrating line must
cancel the migration, wait, and be forwarded to the line's own way after the Unlocks. A Nack from
X must be followed by an Unlock of Z alone, and a Nack from Z by an Unlock of X alone. A tag parity
report of the moving line must cancel the migration, and the line's parity eviction must follow the
Unlocks. Two slots that end in the same cycle, one after its commit and one on two Nacks, must both
be answered on the done port, at six offsets between the two ends.

The locator's bank model reports a way in tag parity error as a bank does. It keeps one report
per bank queue outstanding until the eviction or repair of that way has ended, and a way found in
error meanwhile is reported on a later Retry. In a directed case, misses to two bank queues are
allocated with their fill data held for 200 cycles, and both lines install with a flipped tag.
Each bank reports its way once the victim report has reached the locator, so both reports find
their line transient and are held. A third bank then reports a resident line, and a request for
each of the three lines follows. All three lines must be evicted, every request must end in an
allocation, and a held report must be taken while both holds are full (the condition of cover
point ``parity_taken_from_full_holds``, counted by the testbench).

The locator's testbench also keeps its own copy of the locator table, updated from the table's
write and pair ports and cleared when the tag sweep runs. In the cycle after every table read, the
valid bit and tag of every bank and way must equal the copy of the set that was read, with a write
or pair write of that cycle to the same set shown through. A read followed at once by a write to
another set must show the old entry. The report counts the reads checked and those with a write
to the same set in the compare cycle. In a directed case, a resident line is forced as the victim
of a miss to its set, and every core asks for the victim line while the fabric takes no forward,
so that the lookups queue behind the first one. The fabric becomes ready at a delay swept from six
cycles before the victim report is let go to six cycles after it, and the queued lookups drain
while the report writes the set. The testbench counts the cycles in which the report's write meets
the compare stage of a lookup of the victim line and fails when no delay reaches one.

The locator's testbench also plays the maintenance unit for operations by address, and its bank
model answers a Clean with a write-back. The conflict queue notes for each entry, in assertion
logic, whether the wait it holds has ended since it was stored. No entry may be taken for replay
before its wait ended (``conflict_take_after_end``), and a replay may stay on the tag it waited on
only after that wait ended (``conflict_replay_after_end``). Such a stay is legal because a miss
register or slot can be freed and taken again by a new transient of the same bank and set before
the replay. In a directed case, a Clean of a resident line waits in the conflict queue behind the
victim choice of a miss to its bank and set, and the victim report ends the choice while the
miss's fill data is held. A second miss of that bank and set is then sent, and FillSent, which
frees the register, is let go at a delay swept from zero to eight cycles after the second miss
reaches the locator. When the second miss takes the same register and its Allocate leaves before
the Clean replays, the Clean must stay on the same tag and be sent only after the second victim
report. The testbench counts these stays and fails
when no delay reaches one, and the Clean must reach its bank exactly once and end with MaintDone
after its credit.

The locator's testbench drives the placement input itself. Its directed cases and first random
phase run under static placement, because they pick lines by their static bank. The basic, burst
and local cases and a random phase with a slow fabric then run under local placement, and after a
reset in mid-traffic the policy is changed under traffic. Every Allocate and every Read must name
the fill bank of the policy in force when the request reached the locator, or of either policy for
a request that arrived before the last change, and the Read of a miss must come no later than its
Allocate. In the local case every core misses on a line of one set while the victim reports of as
many cores as the write-back share allows are held. Each miss must fill its own core's yard bank
and none may wait for another core's report, while a second miss of core 0 to the set must wait
for the first one's report.

The locator's write-back pool is compared with the model in every cycle. The credits in use must
equal those that the locator took, less those that the model returned, where a victim report of an
invalid victim or of a clean victim that no L1 holds in E or M returns one, as does a VictimDone
without a write-back whose report returned none, and the memory interface returns the rest on the
sideband. A credit that a message returns reaches the pool one cycle after the model counts it.

The testbench of the locator's maintenance slots (``slots``) starts and ends commands at random,
in phases that fill and drain the eight slots, and keeps its own copy of them. A free slot must be
offered whenever one is idle and only an idle one, each completion must raise the end event of its
own slot, and a completion of an invalidating command must name the bank, set and way to clear.

The copy checks mirror every write into the RAM wrappers (``cm_ram_1p``) of the tag arrays of
every bank and of the locator tables, through hierarchical references to the wrappers' write ports.
An entry holds the tag in its low bits and a valid bit above it. They also read, by hierarchical
reference, the directory write and tag fault ports of every tag path, the migration start,
answer, commit, cancel and done ports of every locator, and the error event outputs of every bank
(``ecc_valid_o``, ``ecc_uncorrectable_o``, ``ecc_addr_o``, ``parity_valid_o`` and
``parity_addr_o``), which carry the line address that the error log receives. The sharer bit of an
L1 copy is checked at the ports only: a write after a migration must invalidate every sharer, and
the single-writer check above fails when a sharer bit was lost.

The sharer check takes the misses in flight from the Allocates that leave each locator, read at
the hub switch's locator ports (``locator_tx_valid_i``, ``locator_tx_flit_i`` and
``locator_tx_ready_o`` of the request class). An Allocate names the line, the requester in
``core`` and the fill bank in ``dst``. The miss ends at its install, the first tag write of the
line into a way of the fill bank, and two cycles later, because the tag path writes the directory
fields two stages after the tag. Until then the fill bank may already have forwarded the fill to
the requester (Architecture chapter, section Request flow), and the requester's L1 copy counts as
held by the miss. It needs neither an L2 copy nor a sharer bit. Every other L1 copy must still
have an L2 copy whose sharer vector names its core, so an L1 copy with no miss in flight and no L2
copy fails. A miss that has not installed within the request bound (20,000 cycles) also fails.
The settle step of the migration tests waits, besides the migrations, until no miss is in flight.

A line may be valid in two ways of the tag arrays in two cases only. The first is the stale and
the installed copy of a committed swap, in the swap's two ways, from the commit until two cycles
after the slot ends. The second is a fill's locked victim. A victim way keeps the old tag, locked,
until the fill installs, while the locator table already names the new line there, so the old line
may miss again and be filled into another way in that time. A copy is taken as the locked victim
only while the table entry of its way names another line, was written less than the request bound
(20,000 cycles) ago, and no bank holds that other line where the table names it. The second copy
must be in the way that the table names for the line, or be the line's live copy chosen since as
the victim of a later fill, whose table entry is then the newer of the two.

At the end of a migration slot each of its ways must hold what the locator table names there. A
maintenance invalidation or a parity eviction that follows the Install or the Unlock empties the
way before its OP_CMD_DONE reaches the locator. A way that the bank emptied of the expected line
after the commit (after the start, for a cancelled slot) is therefore accepted while the table
still names the line, and the table must then clear that entry within the request bound and before
the test ends. A fill can also choose a way that the slot's Release emptied as its invalid victim
and install its line there before its victim report reaches the locator table. A way that holds
another line than the one expected, which the table does not name there, is therefore accepted at
the end of the slot, and the table must then name that line in that way within the request bound
and before the test ends. A second copy of the line is still found by the checks above.

The copy check also follows the migration slots from the locator's engine ports and reports the
cycles in which every slot of one bankset holds a taken start as cover point
``migration.all_slots_taken``. It is a report only. In seed 1, ``migration_source_nack_small``
reaches it in 770 cycles and ``migration_move_queued`` in none.

The top-level migration tests take their expected locations from the migration policy. After a
private line has been served from another core's yard as often as the yard threshold, it must be
served from its user's yard, and for a swap exactly one line of the user's full yard set must be
found in the yard that the line left. A line read by two cores must be served from the hub. The
cancellation test sends requests from two other cores at increasing delays after the access that
raises the candidate and requires at least one cancelled migration, counted in the testbench from
the locator's cancel output. In the other migration tests, and in the protocol model tests that
start from a line in its user's yard, the read that raises the candidate keeps the line in its L1
until the migration has committed, because an Evict that reaches the locator before the commit
cancels the migration.

The bank controller's testbench plays the locator and the migration engine for the migration
commands. Its directed cases move a line into an empty hub way, swap a line into a full hub set
whose pseudo-LRU line spills to the yard, lock a way and check that a LockVictim in the same set
never takes it, refuse a Lock of a locked and of an absent line, hold a Lock behind a snoop that
is still open, answer near probes to a locked line with Miss and forwarded ones with Retry until
the commit, and lock lines that carry a correctable and an uncorrectable data error. Expected lock
data, victim ways and candidates come from the testbench's own data, replacement and migration
counter models. During the random phases it also starts migrations at random and commits or
cancels them as a locator would.

The testbench counts a bank's command credits as a locator does, from OP_CREDIT and from a victim
report that carries CREDIT_BANK_CMD, and fails on a count above BANK_CMD_CREDITS and on a credit
that has not come back when the traffic has drained. A LockVictim's victim report must carry the
credit. A data answer to a miss must grant E to a ReadShared and M otherwise, and the answers
that arrive while the miss register is still open are counted. In the parked-Allocate case all
four fills must reach their cores before a way is chosen, and four victim reports must come
without the credit.

Configurations
--------------

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 14 44

   * - Cores
     - Banksets
     - Bank KiB
     - MSHRs
     - Use
   * - 8
     - 4
     - 256
     - 16
     - default build, directed tests, latency, bandwidth and migration targets
   * - 4
     - 2
     - 32
     - 4
     - random tests with few miss registers and small banks
   * - 8
     - 3
     - 32
     - 16
     - three-bankset decode and aliasing, random tests
   * - 4
     - 4
     - 64
     - 4
     - four banksets with four miss registers, random and directed runs of ``dv/regress.list``
   * - 4
     - 2
     - 32
     - 16
     - the ``make pnr`` build (Implementation chapter, section Layout)

Together they cover 4 and 8 cores, 2 to 4 banksets, banks of 32, 64 and 256 KiB and 4 to 16 miss
registers. CI runs the default and the small build from ``dv/tests.list`` and lints and
elaborates all five. The runs of the three-bankset build and of the build with four banksets and
four miss registers are listed in ``dv/regress.list``, which has the same format, together with the
longer runs. CI runs every test of those two builds in the small build (section Continuous
integration).

Placement policy
~~~~~~~~~~~~~~~~

The random tests, the target tests and the tests ``smoke``, ``alias``, ``regs``, ``counters``,
``migration_config``, ``reset_traffic`` and ``reset_first_cycle`` run with the PLACEMENT register
at its reset value (local placement) unless the run option ``+placement=static`` is given. Every
other directed test picks its lines by their static bank and expects a miss to fill that bank, so
it runs with the static policy unless the run names a policy (``+placement=local`` or
``+placement=static``). ``RUN_ARGS`` adds plusargs to every run of a make, so
``make test TESTS="..." RUN_ARGS=+placement=local`` runs directed tests under local placement.
A directed test whose scenario needs a miss to fill its line's static bank then loses its
scenario and can fail: ``model_inv_ordered`` arms a tag parity fault in a bank that the fill no
longer reaches, and ``model_wb_credit`` presses victims in a bank that no longer holds the line.
With the static policy the testbench writes PLACEMENT.STATIC after
every reset, once the tag sweep has ended and before the test sends any request. The scoreboard
expects a miss to be served by the fill bank of the policy in force when the request was accepted,
and accepts either policy's fill bank for a request accepted before the last change of the
policy. A directed test that places a line in a chosen bank through that line's static bank
writes the static policy around the placement and writes the run's own policy back afterwards
(``make_resident_static``), so its measured accesses run under the run's own policy. The targets
are measured with local placement. The runs ``random_default_placement``,
``random_small_placement`` and ``regress_random_small_placement`` use the static policy, and
``random_default_placement_switch``, ``random_small_placement_switch`` and
``regress_random_small_placement_switch`` change the policy under traffic
(``+placement_switch``).

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Case
     - Stimulus and expected outcome
     - Covers, test
   * - request types in every state
     - ReadShared, ReadUnique, Upgrade, WriteBack and Evict against a line in I, S, E and M at the
       requester and at other cores, in the own yard, the hub, a far bank and memory. Grants,
       data and served location match the Protocol chapter, section Directory.
     - directory table, ``states``
   * - near-probe hit racing departure
     - A core probes a line while the line is chosen as a victim by a fill to its set. The
       request is served once, by Retry and a refill if needed. The same race with a migration is
       ``migration_probe_race``.
     - requirement, ``probe_race``, ``migration_probe_race``
   * - swap victim being written back
     - A migration chooses its victim in a set where an L1 is writing back that line. The
       WriteBack data reaches the line wherever it lives and nothing is lost.
     - requirement, ``migration_writeback``
   * - two Upgrades in one cycle
     - Two sharers send an Upgrade to one line in the same cycle. One gets M without data, the
       other receives an Invalidate and then M with the winner's data.
     - requirement, ``upgrade_race``
   * - hub full of shared lines
     - Every way of one hub set holds a shared line, and further shared lines of that set become
       candidates. The least recently used hub line spills to a yard and no line is lost.
     - requirement, ``migration_hub_full``
   * - correctable error on a migrating line
     - A single-bit data error is injected in a line that then migrates. The line arrives
       corrected, every bank read of the flipped beat before the move logs the error once, and
       reads of the moved line log nothing.
     - requirement, ``migration_ecc``
   * - uncorrectable error never returned clean
     - An AXI read error and an injected double-bit error each poison a line. The poison is seen
       by a reader, survives an M grant, a Downgrade, a WriteBack, a write-back to memory with
       WUSER set and a refill with RUSER set, and raises the interrupt.
     - requirement, R7, ``poison_axi``, ``poison_inject``
   * - two migrations and a fill on one hub set
     - A fill and two migrations choose victims in one hub set at once. Every line keeps exactly
       one copy.
     - R1, no test yet
   * - yard queue stalled across a migration
     - A core's yard probe is held while the line moves from the hub into that yard. The line is
       granted once.
     - R2, ``model_migration_fence``
   * - silently written E victim under a full write-back buffer
     - A line granted E is written by its L1 and then chosen as a victim while every write-back
       credit is in use. The dirty data reaches memory and all credits return.
     - R3, P5, ``silent_victim``, ``model_wb_credit``
   * - fill before Allocate
     - With zero memory latency and a blocked bank command queue, a read is served from the
       write-back buffer before its Allocate. The line is installed once.
     - R4, ``writeback_hit``
   * - sixteen moves out of one hub set
     - Sixteen lines move out of one hub set into empty yard ways, then fills target that set.
       Every fill completes.
     - R5, ``model_release``
   * - every command credit of a bank held by parked Allocates
     - Four sets of one yard bank have fifteen ways in tag parity error, with their repair held,
       and a migration locks the last way of each. An Allocate to each set parks, and the commits
       then free the ways through the bank's command queue. Every credit returns and every fill
       completes.
     - R17, bank unit test (not built at the top level)
   * - fill forwarded before its install
     - A fill reaches the requester while its Allocate is parked, before and after the Allocate
       arrives and under random traffic. The grant is E for a ReadShared and M otherwise, and the
       installed line has the requester as its one sharer.
     - R19, bank unit test, and the copy check of every top-level run with a miss, which counts
       the forwarded copy as held by its miss
   * - three-bankset aliasing
     - Addresses that differ only in bits [7:6] and above are written with distinct values and
       read back.
     - R6, ``alias_small``, and ``alias_three`` under ``make regress``
   * - tag parity on a forwarded hit and on a victim
     - A tag parity error is injected in each case. The line is evicted, every core answers the
       Invalidate, and the error is logged. The next read returns the line's own data clean,
       the store of the owner in the dirty case.
     - R8, P4, ``tag_parity`` and ``tag_parity_small``
   * - hub throughput
     - Back-to-back hits to one hub sub-bank are accepted every cycle.
     - R14, ``hub_throughput``
   * - buffered grant lowered by a snoop
     - Core 0 has a 150-cycle miss outstanding when its ReadUnique of a resident line is granted
       M. Another core's ReadShared (a Downgrade) or ReadUnique (an Invalidate) then reaches core
       0, whose grant must arrive lowered to S or I. Core 0 sends the ReadUnique again, and in the
       Downgrade rounds the other core's Upgrade and its Invalidate are timed from 16 cycles
       before to 12 cycles after that retry. The retry completes in M.
     - P1, ``keep_race``
   * - snoop waiting at the core port
     - As in the case above, core 0 has a 150-cycle miss outstanding when its ReadUnique or
       ReadShared of a resident line is answered, and another core's read or store snoops the
       line. Core 0 holds its snoop ready low until 30 cycles after the older miss has completed.
       Core 0 must take the snoop before the response, whose grant arrives lowered to S or I, and
       a lowered ReadUnique is sent again and completes in M.
     - P7, ``snoop_wait``
   * - answer in the cycle a snoop is ordered
     - Core 0 sends a burst of eight loads that hit hub lines and then a ReadShared or an Upgrade
       of a hub line, and core 1 sends a ReadUnique of the same line from 4 cycles before to 11
       cycles after core 0's request. The burst's answers queue at core 0's mesh port ahead of
       the answer to its request, so that the snoop of core 1's store can reach the adapter
       with that answer. The reference model checks the data and the order, and the store that
       completes last must hold the line in M. The testbench counts the cycles of the cover
       point ``snoop_meets_answer`` of every core port's snoop unit through a hierarchical
       reference to its condition, and the test fails unless a round hit it. The options
       ``+kinds``, ``+places``, ``+span``, ``+lead`` and ``+burst`` widen the sweep to a
       ReadUnique against a ReadUnique and a ReadShared against an Upgrade, and to lines in
       either core's yard, a third core's yard or memory.
     - P8, ``snoop_answer_small``
   * - answer in the ordering cycle through a parity eviction
     - Core 0 reads a line that lies in the yard bank of core NUM_CORES/2, with both migration
       thresholds at one and a rate limiter of one token, so that the line then moves into core
       0's own yard bank of the bankset, where a tag flip is armed for the Install. Loads of
       twelve resident lines of that set by core 0, one every eight cycles, find the flip, and
       the parity eviction sends OP_INV_ORDERED to core 0 over the local path, while the far
       bank's answer crosses the mesh behind a burst of 12 far hits by every core to the far
       core's yard bank of the other bankset. The burst starts from 8 cycles before to 14 cycles
       after the request, in steps of two. The testbench records the cycles in which core 0's
       port takes the first answer and the OP_INV_ORDERED for the line, and the test fails
       unless a round hit ``snoop_meets_answer``.
     - P8, ``snoop_parity_small``
   * - delayed fill data
     - Misses to lines of one bank with memory latency of at most two cycles, while every core
       holds its response ready low for 150 to 350 cycles, so that fill data waits in the mesh
       while its miss-status register is freed and reused. Every line is read from memory once
       and delivered with its own data.
     - P2, ``fill_id_reuse``
   * - delayed near probe across eviction and refill
     - A near probe is held while its line is evicted and refilled into the core's other near
       bank. The line is served once.
     - P3, ``probe_race`` within one bank, ``model_victim_fence`` across banks
   * - two sharers ask for M with ReadUnique
     - Two cores hold a line in S and store to it in the same cycle with ReadUnique (and with a
       ReadUnique and an Upgrade). Each request meets the other's Invalidate while unanswered.
       Both complete with M (test ``sharer_read_unique``).
     - P1
   * - tag parity found right after a fill
     - A tag parity error is injected on a hub fill, and the other cores probe the line at 24
       delays after the miss. Every request completes and the error is logged (test
       ``parity_fill``).
     - R8, P4
   * - near probe beside a maintenance invalidation
     - A line held in S or M by a second core lies in the prober's yard bank or in the hub, and
       a clean and invalidate by address of the line starts from 8 cycles before to 54 cycles
       after the prober's load, with and without six loads of a third core to the same bank.
       The operation and the load must each complete within 6,000 cycles, the second core must
       lose its copy and memory must hold the line's last value. The test passes with the
       change of P13 withdrawn as well, so it does not reach that case.
     - P13, ``probe_fence_small``
   * - tag parity reports while evictions wait
     - Two ways of one set of a yard bank and one way each of two other banks take tag faults
       while one core holds its snoops for 600 cycles, so that both parity eviction slots wait
       for its answers. Near probes and retried forwards meet the faulty set meanwhile, and the
       error of the last bank is found while both slots are taken. Every request must complete
       within 8,000 cycles, and the clean line of the last fault must be delivered with its own
       data and no poison.
     - P10, ``parity_flood_small``
   * - tag parity on an empty way
     - A tag flip on an empty way (INJECT.KIND 3) is armed and lands on the invalidation of a
       maintenance operation by address. This is done for one way of a yard set and of a hub set,
       for four ways of one set, and for one way while a fill from each core, at most one per
       miss-status register, waits for its held read data. In the last case the way must be repaired while the fills wait. New
       lines are then filled into the set, one at a time, until all 16 ways hold a line, within
       48 fills. The tag parity record must count exactly one error per way in error, at a line
       that a request to that set named.
     - R8, ``parity_empty_one``, ``parity_empty_several``, ``parity_empty_inflight``
   * - two ways in tag parity error in one bank
     - A yard bank holds a flipped tag in one way of each of two sets. The first is reported by a
       forward, and its parity eviction waits 600 cycles for a core that holds its snoops. Retried
       forwards find the second way and a near probe finds the first way again meanwhile. No
       second report may be sent before the eviction ends, and after it the tag parity record
       must count exactly two errors.
     - R8, P10, ``parity_one_report_small``
   * - parity report after its way's eviction
     - A yard way is evicted for a flipped tag with INJECT.KIND 3 armed, so it is left empty with a
       flipped tag. A burst of near probes from the bank's own core, half hits and half misses,
       starts at a later point of the eviction in each of 24 rounds. The empty way must be
       reported and repaired in every round, and the record must count two errors a round.
     - R8, P14, ``parity_overtake_small``
   * - parity eviction meeting a stale WriteBack
     - A core answers a clean and invalidate of its M line from a WriteBack accepted after the
       snoop's delivery, and holds its responses so that the WriteBack stays in flight. The line
       is refilled for another core with a tag parity flip and stored to, and the first core
       answers the parity eviction's Invalidate last, with ``dirty`` = 0 because its first
       answer gave the data. Memory must hold the store.
     - P15, ``stale_writeback_small``
   * - parity eviction of a clean line
     - With local placement, migration disabled and a fixed 20-cycle memory, a tag flip is armed
       in core 2's yard bank of bankset 1 and core 2 reads a line of that bankset from memory, so
       that the install takes the flip. The Evict of core 2 finds the parity error. Every core
       must receive one Invalidate, the Evict must complete at the locator, the tag parity record
       must count one error at the line, and neither write address channel may offer a write of
       the line up to 200 cycles after the Evict completes. The next read must return the line's
       memory data clean.
     - R8, ``parity_clean_evict_small``
   * - parity eviction of a line dirty in the L2 alone
     - With YARD_THRESHOLD 1 (MIGRATION = 0x0000_0311), core 0 stores to a line that fills its
       yard and writes it back, a tag flip is armed in core 1's yard bank of the bankset, and
       core 1's far ReadShared raises the migration whose Install takes the flip. The ports show
       nothing of the move, so core 1 sends its Evict 800 cycles later, and the test fails as a
       missing migration unless that Evict finds the parity error. Memory must then take exactly
       one write of the line, with the stored data and no poison on either beat, and core 0's
       next read must return that data clean.
     - R8, ``parity_dirty_evict_small``
   * - parity eviction of a modified L1 line
     - A tag flip is armed in core 2's yard bank, core 2 stores to a line with a ReadUnique that
       fills it there, and core 0's ReadShared finds the parity error by its forward. Core 2 must
       lose the line, memory must take exactly one write of it with the data that core 2 returned
       and no poison, and core 0 must receive that data clean.
     - R8, ``parity_dirty_l1_small``
   * - read of a line being written back
     - A miss to a line whose write-back is buffered is served from the buffer. A miss to a line
       whose write waits for B is issued after it.
     - R11, ``writeback_hit``
   * - every write of a port waiting for B
     - For each bankset of the port, one core writes back a modified line in each of
       WB_BUFFER_DEPTH / (banksets of the port) - 1 sets of its own yard bank, and then modifies a
       line of a further set whose install takes an armed tag flip. Every line has that yard bank
       as its static bank, so the fills land there under either placement. With the port's B
       responses held, clean fills of 32 lines per set push the modified lines out, and 16 minus
       the number of the port's banksets writes must then wait for B. Another core then reads each
       flipped line, its forward finds the parity error, and the parity evictions must take the
       last entries, so that 16 writes wait. Once B is released, memory must hold the last value
       of each flipped line. An earlier form of the test queued each Evict behind the load of its
       line, which holds back every later operation of the core, so its fills ran one at a time
       (a victim write every 5,200 cycles) and it stopped after 20,000 cycles at 4 writes.
     - ``full.axi_writes``, ``axi_writes_full`` (port 0), ``axi_writes_full_small`` (both ports), ``axi_writes_full_three`` in ``make regress``
   * - every miss register of a locator busy
     - With the read data of both ports held, every core but the last loads lines of bankset 0
       that have its own yard bank as static bank, each in a set of its own, at least one more
       line than NUM_MSHRS (three per core with eight cores). Exactly NUM_MSHRS AXI reads of the
       bankset must be outstanding 300 cycles after the last of them, no load may have completed,
       and a load of a resident line of the bankset by the last core, which has nothing else
       outstanding, must complete meanwhile. Once the data is released
       every load completes in E from memory and each line is read once.
     - Interface chapter, section Where requests meet, ``full.miss_registers``,
       ``miss_registers_full``, ``miss_registers_full_small`` (four registers),
       ``miss_registers_full_three`` in ``make regress``
   * - requests from I to lines held elsewhere
     - Each core in turn sends a ReadShared for a line that another core holds in E, a
       ReadShared for a line that two other cores hold in S, and a ReadUnique for a line that
       another core holds in E. The grants must be S, S and M, each with data from the L2, and
       the other holders must end in S, S and I. The served location is not checked, so the
       test does not depend on the placement policy.
     - ``state.ReadShared.I.E``, ``state.ReadShared.I.S``, ``state.ReadUnique.I.E``,
       ``state_holders``, ``state_holders_small``, ``state_holders_three`` in ``make regress``
   * - AXI errors
     - SLVERR and DECERR on reads and on writes are logged and raise the interrupt as the
       Registers chapter specifies.
     - errors, ``axi_errors``
   * - more lines than ways in one set
     - Twenty-four lines of one set of one bank. Core 0 writes sixteen, the other cores take the
       rest while core 0 reads its lines back, and then every core loads, stores and evicts at
       random over the set. Victims, back-invalidations, conflict queues and refills meet, and
       some line must be refilled.
     - ``set_conflict``
   * - refill with queued requests
     - A line held in S or M is the least recently used of a full set when fills push it out,
       while three other cores request it, with delays of 0 to 39 cycles. Every request completes
       with current data, and the line is refilled in at least one round.
     - ``refill_conflict``
   * - maintenance by address and by way
     - Clean, invalidate and clean and invalidate of a line held in M by one core, of a line shared
       after a write, and of a line that is not resident, each by address and by every way of the
       line's set in its static bank. Memory holds the last written value afterwards, an
       invalidated line has no L1 copy and is refilled from memory, a cleaned line is still
       served from the L2.
     - Registers chapter, MA1, MA2
   * - full flush
     - Flushes under random traffic with backpressure, then a clean flush and an invalidating
       flush of a quiet cache. The reference model checks every read before, during and after,
       and after each quiet flush every touched line is current in memory (and in no L1 after an
       invalidating flush). The flush time is printed.
     - Registers chapter, MA4, MA5
   * - invalidating flushes under crowded traffic
     - Every core sends loads, stores and evictions in 30% of cycles to 24 lines in each of two
       sets of every bankset, so that fills keep choosing victims and reusing miss-status
       registers. After 800 cycles an invalidating full flush is started, the test waits for its
       done interrupt, checks and clears DONE, and repeats this. Before each flush a few
       lines of further sets, which the traffic never names, are made resident in the L2 alone,
       half of them dirty. At DONE these lines must be current in memory and their next fill must
       come from memory, and every L1 copy must come from a read answered after the flush
       started. Lines that the traffic refills during a flush are not checked, because the
       Registers chapter allows them to survive it. The test counts the flushes during which
       requests were accepted and fills completed, and fails when a flush saw no request. CI runs
       four flushes with seeds 3 and 4, and ``make regress`` runs 16 flushes with seeds 1 to 4
       (``flush_traffic_long_small``).
     - Registers chapter, Maintenance operations, ``flush_traffic_small``,
       ``flush_traffic_long_small``
   * - maintenance behind a miss
     - Clean, invalidate and clean and invalidate by address of a line whose ReadShared or
       ReadUnique miss is in flight, started 16, 28 and 40 cycles after the request is accepted,
       to a yard bank and to the hub. The operation must wait in the line's conflict queue, so it
       completes only after the request, and then memory is current and an invalidated line is
       refilled from memory.
     - Protocol chapter, Maintenance operations, ``maint_queued``
   * - flush time
     - An invalidating flush of the empty cache, then one after each core has read 256 lines of
       its own and given them back, writing every fourth. Every line is current in memory and
       in no L1 afterwards, and a sample of the lines is refilled from memory. The test prints
       both flush times, cycles per way and cycles per resident line.
     - MA5, ``maint_flush_time``
   * - migration settings under traffic
     - With random traffic on shared and private lines, the thresholds and the rate limiter are
       rewritten while migrations are in flight, then MIGRATION.ENABLE is cleared. No migration may
       start later than two cycles after that write, and 3,000 to 5,000 cycles later every started
       migration must have committed or been cancelled. Setting the enable again must start
       migrations again. The reference model checks every read.
     - Registers chapter, Migration control, MA8, ``migration_config``
   * - maintenance beside a migration
     - Core 1 reads a dirty line of core 0's yard, which then swaps into core 1's full yard set.
       After 0 to 30 cycles a clean or a clean and invalidate names a way of core 1's yard that
       the swap does not take, the way of the moving line, or every line (a flush). An operation
       issued after the migration started completes only after the commit or cancellation. Only
       an operation that names the moving line may cancel it, and a cancelled line is current in
       memory. After a flush every touched line is current in memory. The test reports the rounds
       in which the migration was in flight when the operation was issued, and fails when a kind
       never reaches its window. 18 rounds in the small build, 9 with one flush in the default
       build.
     - MA7, Protocol chapter, Maintenance operations, ``maint_migration``
   * - maintenance errors and interrupt
     - A start with a reserved OP or TARGET, a bank, bankset or set outside the build, and a start
       while a flush runs answer ``pslverr`` and change nothing. The done interrupt is seen with
       its enable clear and set, and both status bits clear.
     - Registers chapter
   * - protocol-model counterexamples
     - Every counterexample reported by the protocol models is replayed as a directed case (see
       Protocol model counterexamples below).
     - models

The bandwidth test for R10 and R12 and the latency test for R13 are listed under Targets, and the
reset tests for R9 under Reset tests.

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models (the Protocol chapter, section Findings) has a directed
top-level test. The test drives the sequence of the counterexample as far as the ports allow and
sweeps the delay of the racing step over several rounds. The ports do not show whether the race
window was hit in a given round, so a pass means that no check failed over the swept delays.
Tests marked as needing migration first wait until a line moves by the migration policy and fail
when it never does.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Counterexample
     - Test
     - Sequence
   * - fill_id
     - ``model_fill_id``
     - Cores 1 and 2 load, store and evict 22 lines of one hub set with memory latency of at most
       four cycles, while their response channels stall in turns, so that fill ids are reused while
       fills and victims are in flight.
   * - victim_fence
     - ``model_victim_fence``
     - A hub line moves into the yard of core 0. Core 1 pushes it out with sixteen lines of that
       yard set while core 0 loads it, 0 to 42 cycles later, so that core 0's hub probe can meet the
       refill in the hub. Needs migration.
   * - parity_fence
     - ``model_parity_fence``
     - As above, with a tag parity error armed in the yard of core 0 when the line moves in, so that
       the line leaves by a parity eviction. Needs migration.
   * - inv_ordered
     - ``model_inv_ordered``
     - A line is installed with a bad tag and granted E or M to core 0. Core 0 evicts it, writes it
       back or keeps it while cores 1 and 2 ask for it, 0 to 3 cycles apart. The parity eviction's
       ordered Invalidate meets every one of these requests, and the error is logged for the line.
       The tag error can only be injected when the line is installed and its first lookup finds it,
       so no core can hold the line in S for an Upgrade when the Invalidate is sent.
   * - wb_credit
     - ``model_wb_credit``
     - Two sets of one bankset hold lines clean and dirty in the L2, written silently in E,
       unwritten in E and in M at an L1. Twenty fills per set push them out while the AXI writes of
       the port wait for AWREADY (even rounds) or for their B responses (odd rounds) for 2,000
       cycles, four rounds in a row. Every written line reaches memory.
   * - migration_fence
     - ``model_migration_fence``
     - A hub line moves into the yard of core 0 while core 0 keeps loading and evicting it and core
       1 loads it. Needs migration.
   * - release
     - ``model_release``
     - Sixteen lines of one hub set move into empty ways of the yard of core 0, then sixteen fills
       target that hub set. Needs migration.
   * - park
     - ``model_park``
     - Four hub lines move into one full yard set of core 0 while a fill targets that set. Needs
       migration.
   * - pulled_data
     - ``model_pulled_data``
     - Core 0 writes a line installed with a bad tag and sends a WriteBack while core 1 sends a
       ReadUnique 0 to 4 cycles later, so that the parity eviction meets the pulled WriteBack. Cores
       2 and 3 then read the line and must see core 1's value. One round in three has no tag error.
   * - parity_wait
     - ``model_parity_wait``
     - A line is installed with a bad tag by core 0 while every other core requests it 2 to 13
       cycles later with zero memory latency, so that the error can be found before FillSent. The
       error must be logged for that line.
   * - wb_reserve
     - ``model_wb_reserve``
     - A set holds a line with a bad tag and fifteen dirty lines. With the AXI writes of its port
       held for 3,000 cycles, fills push out dirty lines of twelve other sets and four misses target
       the bad set while the bad line is looked up.
   * - dir_bypass
     - ``model_dir_bypass``
     - Every core sends a request to one of three resident lines of one set in the same cycle, four
       times per round, 12 rounds.
   * - busy_ahead
     - ``model_busy_ahead``
     - Half of the cores own twelve lines of one bank in M and hold their snoop ready low for 200 to
       450 cycles while the other cores ask for those lines, so that snooping transactions fill the
       bank's transaction table.
   * - table_bypass
     - ``model_table_bypass``
     - A miss chooses the least recently used line of a full set as its victim while the other cores
       ask for the new line and for the victim 0 to 27 cycles later with zero memory latency. The
       new line must be read from memory once.
   * - mshr_ahead
     - ``model_mshr_ahead``
     - Every core misses on one line, in the same cycle or one or two cycles apart. The line must be
       read from memory once.
   * - victim_nack
     - ``model_victim_nack``
     - A line static in the yard of core 0 and used by core 1 and a line static in the yard of core
       1 and used by core 0, at one set index, raise candidates 0 to 5 cycles apart while the snoops
       of core 2 are held, so that four ways of each full set have open transactions. At least two
       migrations must start, and every core reads both lines afterwards. Six rounds.
   * - maint_lock, maint_fence, maint_owner
     - ``model_maint_race``
     - Core 0 holds a line of its yard or of the hub while two other cores crowd the line's hub
       sub-bank. Core 0 evicts the line, an invalidation by address starts 0 to 3 cycles later, and
       core 1 misses on the line. Every third round is a clean of a line that core 0 holds in M,
       after which memory must hold the stored value at the done interrupt.
   * - maint_wait, maint_drain
     - ``model_maint_wait``
     - A miss evicts the pseudo-LRU line of a full hub set, which is dirty in the L2, and a clean by
       address of that line starts 0 to 11 cycles later. Memory must hold the line's value at the
       done interrupt. The small build runs it in ``make test`` and the default build as
       ``model_maint_wait_default``.
   * - drop_behind
     - ``model_drop_behind``
     - Core 1 stores to six to nine lines of one hub sub-bank that core 0 holds in M, with the
       snoops of core 0 held, and cores 2 and 3 then read one of those lines in the same cycle.
   * - victim_event
     - ``model_victim_event``
     - A miss to a full set while two other cores read and store its pseudo-LRU victim 0 to 8
       cycles later with zero memory latency. The new line must be read from memory once.
   * - start_victim
     - ``migration_victim_race``
     - A set whose only choosable way holds a line of core 0's yard, a read of that line by core
       1 and a read by core 0 that starts a LockVictim in the set, at offsets from -18 to 15
       cycles (Migration tests below).
   * - parity_repair
     - ``parity_repair_small``
     - A tag flip on an empty way lands on the invalidation of a maintenance operation by
       address. Fills of the set must then take the repaired way.
   * - sharer_unique
     - ``sharer_read_unique``
     - Two cores hold a line in S and store to it in the same cycle, with two ReadUniques in
       three rounds and a ReadUnique against an Upgrade in three more. Both must complete in M.

Migration tests
~~~~~~~~~~~~~~~

These tests set both migration thresholds to 1 and let the rate limiter refill every cycle, so
that each access served away from where the line belongs starts one migration. Each runs in the
default and the small build (suffix ``_small``). The expected victim of a full set comes from a
tree pseudo-LRU model fed with the order of the test's own accesses and the ways of the lines,
which the copy checks read. A race is steered by the delay after the port response of the access
that raises the candidate, and the migration state at the acceptance of the racing request is
taken from the start, commit and cancel events of the locators. Each race window is a cover point
printed as ``cover migration.NAME``, and a test fails when one of its windows was never reached.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Test
     - Stimulus and expected outcome
     - Windows
   * - ``migration_steps``
     - A line in the yard of core 0 is written by core 1, whose yard set is full, and swaps with
       the pseudo-LRU line there while core 1 holds it in M. A read by core 2 then downgrades core
       1. Core 3 reads the line alone and it moves into an empty way of core 3's yard. Cores 3 and
       2 read it and it moves to the hub with both sharers, which a write by core 0 then
       invalidates. Every step is checked at the ports, by the served location, and in the tag
       arrays.
     - none
   * - ``migration_hub_full``
     - Sixteen lines of one hub set are read by two cores each. A line of that set in the yard of
       core 0 is then read by core 0 and core 1. It moves to the hub, and the pseudo-LRU hub line
       spills to the way that it left, where core 0 finds it in its yard.
     - none
   * - ``migration_probe_race``
     - Core 1 reads a line from the yard of core 0, and core 0 loads or writes it 0 to 62 cycles
       after core 1's request is accepted, in 32 rounds. The request is answered once with current data wherever
       the line ends up.
     - accepted before the start, while the migration is in flight and after its commit, and a
       round with a cancellation
   * - ``migration_writeback``
     - Core 1 holds every line of its full yard set in M when a line of core 0's yard moves in. It
       writes back the expected victim and then the other lines 0 to 66 cycles after the access
       that raised the candidate, in 12 rounds. Then sixteen lines move out of one yard set into
       empty ways, and sixteen fills to that set must take the released ways.
     - victim written back before and after the commit, sixteen moves
   * - ``migration_cancel_cases``
     - While a line swaps from the yard of core 0 into the full yard of core 1, core 2 reads the
       moving line and core 3 writes it, or core 2 reads the expected victim and core 3 writes
       the moving line, 0 to 44 cycles after core 1's request that raises the candidate is
       accepted, in 24 rounds, and then a clean of the moving line is started at the same delays
       in 12 rounds.
     - cancellation by each of the three, requests accepted during a swap that still commits
   * - ``migration_move_queued``
     - Core 1 reads a line of a full set of core 0's yard, and the line moves into an empty way of
       core 1's yard. Core 2 reads it and core 3 writes it 0 to 46 cycles after the start, in
       steps of 2, in 24 rounds. A request that reaches the locator before the commit cancels the
       move and is replayed after the Unlock, and the reference model checks every answer. When
       the line has left core 0's yard, a fill to the set must take the way that it left and
       keep the other fifteen lines. In seed 1 of both builds only the round at delay 0 is
       cancelled, and the move commits in the other 23 rounds.
     - both requests accepted before a cancellation that no Nack or victim report explains, both
       accepted before a commit as a move, a released way taken by a fill
   * - ``migration_delayed_probe``
     - Cores 4 to 7 hold lines of one hub sub-bank in M and their snoops for 400 cycles while
       cores 1 to 5 ask for them, so that the sub-bank's transaction table is full and a request
       waits at the head of its near-probe queue. Core 0 then reads a shared line of its own yard,
       which starts the line's move into that sub-bank while core 0's hub probe waits in the
       queue. The request is answered once and the line is placed in the hub. The core receives
       the yard answer at once, so the wait of the hub probe is taken from the first hub credit
       return to core 0 after the request is accepted. The four-core build (``_small``) has only
       eight credits for the sub-bank, so a clean of a busy line and two misses to the sub-bank,
       whose memory reads are held for the same 400 cycles, go first and take entries as
       commands. Six rounds, in the default and small builds, and in the three-bankset build
       (``_three``) under ``make regress``.
     - migration started while the probe waits, line placed after the answer
   * - ``migration_victim_race``
     - Fifteen ways of one set of core 0's yard fail tag parity, so the line in the last way is
       the only victim that a fill or a LockVictim may take there. Core 1 reads that line, which
       starts its move to core 1's yard. From 18 cycles before to 15 cycles after core 1's
       request, in steps of 3, core 2 misses on another line of the set, or core 0 reads a line
       of the same set in core 2's yard, which starts a LockVictim in the set, in 24 rounds.
     - victim report of a fill or of another slot's LockVictim naming the moving line, Nack from
       a destination with no way to choose
   * - ``migration_source_nack``
     - Fifteen ways of one set of core 2's yard fail tag parity and the last one is busy with a
       read behind a held snoop, so a fill to the set waits for a way and its victim choice stays
       pending. Core 2 reads four lines of that set in core 1's yard, whose migrations take every
       slot and wait for the choice. Core 2 then reads a line of core 0's yard, whose candidate
       waits in the engine's queue while an invalidation by address removes the line and a fill
       brings it back to the same way with a tag fault. When the snoop is released, the slots end
       and the queued start is taken, and the source bank answers its Lock with a Nack.
     - Nack from the source bank
   * - ``migration_ecc``
     - A single-bit error is injected into a line of core 2's yard, and core 1 then pulls the
       line into its yard. The error is logged exactly once by the access and the move together,
       and reads in the new place log none and return the corrected data. A double-bit error in beat 1 of another line
       moves with the line, which every later reader and an M grant receive with beat 1
       poisoned. Last, a single-bit error in a line that core 0 filled into its own yard must be
       logged by a read.
     - none

The last two tests make ways that no victim choice may take with tag parity faults. A fault armed
in a bank lands on the next valid tag written there, here the fill of each line in turn. The
victim choice of the next fill reports the first failing way, and its parity eviction waits for
the Invalidate that core 3 holds, so every later failing way is reported behind it, dropped, and
left in place until core 3 takes its snoops again.

Random tests
------------

Random tests run on fixed seeds in each configuration. They mix small address pools, which force
conflicts on one line and one set, with large pools, which force misses and victims. Every random
run has random backpressure on every core channel and every AXI channel, stretches in which the
AXI writes or write responses of one port and the responses of one core are held for 100 to 600
cycles, SLVERR and DECERR on reads and writes, correctable data errors and tag parity errors armed
in random banks, and resets at random cycles in mid-traffic. Uncorrectable data errors are left to
the directed tests, because an L1 may keep a clean S copy of a line whose L2 copy a Downgrade's
data has just poisoned, which the reference model cannot tell from a stale copy. Migration runs
with its reset settings, and with migration disabled. Fill placement runs with its reset value,
local placement, and with the static policy in ``random_small_placement`` and
``random_default_placement`` and the long forms ``regress_random_small_placement`` and
``regress_random_default_placement_static`` under ``make regress``. The option
``+placement=static`` is read by the environment, so any test can take it. The test
``migration_random`` runs the same traffic with both thresholds at 1 and a token every eight
cycles, in the default build, the small build, the build with three banksets and the build
with four banksets and four miss registers (``migration_random_default`` and ``_small``, and
``_three`` and ``_quad`` under ``make regress``). It runs the copy checks in every cycle and once more after the read-back, and
fails unless a migration committed and one was cancelled after the last reset. A tag fault flips
the next tag write of its bank, which may belong to a line that migration brought there. The copy
checks record the line of that write, which is evicted once the bank reports a tag parity error
in its set.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Option of ``random``
     - Effect
   * - ``+cycles=N``
     - cycles of random traffic before the drain and the read-back
   * - ``+shared=N``, ``+private=N``, ``+conflict=N``, ``+wide=N``
     - lines in the pools shared by all cores, private to each core, in one set of one bank, and
       spread with a stride of 7 lines
   * - ``+conflict_sets=N``
     - N sets of ``+conflict`` lines each, in one bank of each bankset in turn (default 1)
   * - ``+backpressure``
     - random ready and valid on every core and AXI channel
   * - ``+stalls``
     - held AXI writes or write responses and held core responses, in random stretches
   * - ``+write_stalls=N``
     - each AXI port holds either its write address and data channels or its write responses for
       N/2 to N cycles, then runs freely for N to 3N cycles, while traffic goes on
   * - ``+read_stalls=N``
     - each AXI port holds either its read address channel or its read data for N/2 to N cycles,
       then runs freely for N to 3N cycles, paced independently of the write stalls
   * - ``+read_errors=N``, ``+write_errors=N``
     - AXI read and write errors per thousand transactions
   * - ``+inject=N``
     - a correctable data error or a tag parity error armed in a random bank about every N
       cycles
   * - ``+stall_parity=N``
     - while an AXI port holds its write responses, a tag parity flip on a valid tag armed about
       every N cycles in a bank of each bankset of that port, half of the time in the bank of that
       bankset's conflict set
   * - ``+resets=N``
     - resets at random cycles in the middle half of the run
   * - ``+migration=0``
     - migration disabled
   * - ``+placement=static``
     - after every reset the environment writes PLACEMENT_STATIC into REG_PLACEMENT and reads it
       back, and the run fails unless the bit reads 1, so that misses fill the line's static bank
   * - ``+placement=local``
     - the reset value is kept, also in a directed test that would otherwise take the static policy
   * - ``+placement_switch=N``
     - the placement policy written to the other value about every N cycles, under traffic. The run
       fails if it never changed.
   * - ``+cover_require=G,...``
     - the run fails unless every cover point of the named groups was hit

CI keeps its random runs short. The long runs are described below.

Long random runs
~~~~~~~~~~~~~~~~

``make regress`` runs the random tests of ``dv/regress.list`` outside CI, on further seeds and for
100,000 cycles of traffic (60,000 in ``regress_random_default_conflict``). The runs named ``regress_random_BUILD`` and
``regress_migration_BUILD`` require every cover point of the groups ``state``, ``transient``,
``full`` and ``reset``. The ``migration`` runs use the test ``migration_random``. The ``_conflict``
runs use small pools and one conflict set and require no cover point.

Four kinds of cover point need stimulus that the short runs do not give. A write-back to memory
comes only from a victim, and migration spreads the lines of one set index over every bank of the
bankset, so a conflict set causes victims only when it has more lines than (NUM_CORES + 1) x 16
ways. The long runs therefore use four conflict sets of 100 lines in the builds with four cores
and of 200 lines in the builds with eight cores (three sets in the build with three banksets), in
the banksets in turn. Memory then sees about one write-back every 50 cycles on each port. The
``+write_stalls=4000`` option holds the write address and data channels or the write responses of
each port for 2,000 to 4,000 cycles at a time. Victims that are read again while their write waits
in the buffer reach ``transient.read_from_writeback_buffer``, and held write responses let writes
pile up toward ``full.axi_writes``.

Each locator keeps one write-back credit for parity evictions, so victims alone fill at most 15
entries of a port whose share one locator owns, and 14 in the builds where two locators share a
port. The last entries are taken only by tag parity evictions while the other writes wait for B.
The option ``+stall_parity`` arms a tag parity fault in every bankset of a port while its write
responses are held, so that a parity eviction can take the kept credit of each locator of the
port. It is set to 200 in the small build and to 100 in the builds where two locators share a
port, because both of them need a parity eviction within the same stall.

``full.miss_registers`` needs every miss-status register of one locator to hold an AXI read at
once. Each locator of the default build has 8 write-back credits, one of them kept, and every miss
takes one until its victim report or VictimDone shows that no write-back can follow, so 16 misses
in flight need at least 9 with an empty or clean victim. Before read stalls, the runs of the builds with 16 miss
registers had at most 8 to 12 reads of one bankset outstanding. The option ``+read_stalls=N``
holds the read address channel or the read data of each port for N/2 to N cycles at a time. Only
a held R channel lets accepted reads pile up, because reads are counted from their AR handshake
and a released AR channel lets the waiting reads through over many cycles while the first ones
already return. It is set to 1,000 in the builds with four miss registers and to 4,000
in the others.

The ``state`` points ``ReadShared.I.S``, ``ReadShared.I.E`` and ``ReadUnique.I.E`` need a request
from I to a line that another L1 holds in S or E, and ``Upgrade.S.S`` and ``ReadUnique.S.S`` a
line held in S by two L1s. Only the shared pool and the conflict sets are common to all cores, and
conflict lines rarely stay in two L1s because their set keeps evicting them. The chance that a
request meets a line that another L1 holds grows in proportion to the shared pool, so the long
runs of the builds with eight cores, whose pools hold 900 to 1,300 lines per core, use 128 shared
lines (``+shared=128``) instead of 16.

.. list-table::
   :header-rows: 1
   :widths: 14 44 16 26

   * - Build
     - Runs
     - Seeds
     - Options that differ
   * - default
     - ``regress_random_default``, ``regress_migration_default``,
       ``regress_random_default_conflict``
     - 11 to 13, 21, 14
     - ``+shared=128 +read_stalls=4000 +stall_parity=100``
   * - small
     - ``regress_random_small``, ``regress_migration_small``, ``regress_random_small_conflict``
     - 11 to 14, 21 and 22, 15 and 16
     - ``+read_stalls=1000 +stall_parity=200``
   * - three
     - ``regress_random_three``, ``regress_migration_three``
     - 11 to 13, 21
     - ``+shared=128 +read_stalls=4000 +stall_parity=100``
   * - quad
     - ``regress_random_quad``, ``regress_migration_quad``, ``regress_random_quad_conflict``,
       ``regress_parity_data_quad``
     - 11 to 14, 21 and 22, 15, 13
     - ``+read_stalls=1000 +stall_parity=100``

The ``_conflict`` runs use none of these options, and ``regress_parity_data_quad`` keeps the
options of the first quad runs (quad A below) for the seed that stopped on the memory check.

Long run results
~~~~~~~~~~~~~~~~

``make regress`` was run as a whole on this release with ``make -k -j4 regress`` on the shared
8-core machine, under a load average of about 20. It made 82 runs in 70 minutes of wall time and
9,112 s of CPU time, 3,917 s of it for the four builds. Every run passes with every required
cover point except ``bandwidth_static``, which misses its target under the static placement
policy (Known issues chapter). The first run of ``regress_migration_quad`` seed 21 stopped at cycle
28,006 on a check of the testbench, which was then corrected (Known issues chapter, section
Features not complete, row ``make regress``), and the row gives the run after the correction. The
long random runs are listed below, with the cycles that the testbench simulated and the CPU
seconds of the simulator. The directed and full-length runs of ``dv/regress.list`` (48 runs) all
pass, ``bandwidth_static`` excepted.

.. list-table::
   :header-rows: 1
   :widths: 42 10 10 14 12 12

   * - Run
     - Build
     - Seed
     - Placement
     - Cycles
     - CPU (s)
   * - ``regress_random_default``
     - default
     - 11
     - local
     - 128,987
     - 166.3
   * - ``regress_random_default``
     - default
     - 12
     - local
     - 129,899
     - 191.0
   * - ``regress_random_default``
     - default
     - 13
     - local
     - 128,570
     - 188.5
   * - ``regress_random_default_conflict``
     - default
     - 14
     - local
     - 61,756
     - 92.7
   * - ``regress_random_small``
     - small
     - 11
     - local
     - 112,392
     - 83.8
   * - ``regress_random_small``
     - small
     - 12
     - local
     - 112,824
     - 83.0
   * - ``regress_random_small``
     - small
     - 13
     - local
     - 112,281
     - 90.8
   * - ``regress_random_small``
     - small
     - 14
     - local
     - 112,534
     - 91.0
   * - ``regress_random_small_conflict``
     - small
     - 15
     - local
     - 101,312
     - 78.2
   * - ``regress_random_small_conflict``
     - small
     - 16
     - local
     - 101,595
     - 73.0
   * - ``regress_random_small_placement``
     - small
     - 17
     - static
     - 115,926
     - 94.2
   * - ``regress_random_small_placement_switch``
     - small
     - 18
     - switched
     - 112,914
     - 91.2
   * - ``regress_random_default_placement_static``
     - default
     - 15
     - static
     - 130,088
     - 262.1
   * - ``regress_random_three``
     - three
     - 11
     - local
     - 117,544
     - 119.7
   * - ``regress_random_three``
     - three
     - 12
     - local
     - 117,847
     - 116.4
   * - ``regress_random_three``
     - three
     - 13
     - local
     - 117,583
     - 101.9
   * - ``regress_random_quad``
     - quad
     - 11
     - local
     - 112,706
     - 79.9
   * - ``regress_random_quad``
     - quad
     - 12
     - local
     - 112,164
     - 79.3
   * - ``regress_random_quad``
     - quad
     - 13
     - local
     - 111,853
     - 79.4
   * - ``regress_random_quad``
     - quad
     - 14
     - local
     - 111,944
     - 81.5
   * - ``regress_random_quad_conflict``
     - quad
     - 15
     - local
     - 101,502
     - 71.8
   * - ``regress_parity_data_quad``
     - quad
     - 13
     - local
     - 112,185
     - 84.3
   * - ``regress_random_three_placement_static``
     - three
     - 15
     - static
     - 119,943
     - 119.2
   * - ``regress_random_quad_placement_static``
     - quad
     - 16
     - static
     - 114,123
     - 105.3
   * - ``regress_migration_default``
     - default
     - 21
     - local
     - 132,755
     - 205.3
   * - ``regress_migration_small``
     - small
     - 21
     - local
     - 114,285
     - 94.3
   * - ``regress_migration_small``
     - small
     - 22
     - local
     - 114,493
     - 87.5
   * - ``regress_migration_three``
     - three
     - 21
     - local
     - 120,089
     - 108.5
   * - ``regress_migration_quad``
     - quad
     - 21
     - local
     - 114,104
     - 80.4
   * - ``regress_migration_quad``
     - quad
     - 22
     - local
     - 114,381
     - 79.1
   * - ``regress_migration_default_placement_static``
     - default
     - 23
     - static
     - 131,339
     - 169.0
   * - ``regress_migration_small_placement_static``
     - small
     - 23
     - static
     - 116,687
     - 77.1
   * - ``regress_migration_three_placement_static``
     - three
     - 23
     - static
     - 121,614
     - 107.0
   * - ``regress_migration_quad_placement_static``
     - quad
     - 23
     - static
     - 116,760
     - 78.7

Earlier long runs
~~~~~~~~~~~~~~~~~

The table gives every long run made on the RTL before three later changes: the parity report that
waits for its bank's earlier locator messages (design review row P14), the refusal of a migration
start on a way that an ending slot waits on, and the reorder buffer's count of requests not yet
fetched. The runs were not repeated after them. A run ends with a drain and a read-back
of every line, and counts as passing only with every check and every required cover point. The
cycles are those the testbench simulated, reset, drain and read-back included, or those up to the
failing check. The rate is per CPU second of the simulator (section Simulation speed), taken from
the cycle of the last message where a run stopped on a check. Up to eight runs and two builds ran
at once on the shared 8-core machine, under a load average of 3 to 35. The first default runs
(default A) used 60,000 cycles, ``+shared=64``, ``+read_stalls=1000`` and ``+stall_parity=200``,
and the first quad runs (quad A) ``+stall_parity=200``. Both were then changed to the options of
the table above. "Most reads" and "most writes" are the largest number of AXI reads outstanding
for one bankset and of writes of one port waiting for B.

.. list-table::
   :header-rows: 1
   :widths: 9 27 6 9 17 24 8

   * - Build
     - Run
     - Seed
     - Cycles
     - Result
     - Missed (most reads, most writes)
     - Cycles/s
   * - default A
     - ``regress_random_default``
     - 11
     - 83,404
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (11, 15)
     - 776
   * - default A
     - ``regress_random_default``
     - 12
     - 84,521
     - cover point missed
     - ``state.Upgrade.S.S``, ``full.miss_registers``, ``full.axi_writes`` (14, 15)
     - 761
   * - default A
     - ``regress_random_default``
     - 13
     - 85,270
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (12, 15)
     - 761
   * - default A
     - ``regress_migration_default``
     - 21
     - 88,119
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (13, 14)
     - 741
   * - default
     - ``regress_random_default``
     - 11
     - 129,217
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (12, 15)
     - 860
   * - default
     - ``regress_random_default``
     - 12
     - 129,175
     - cover point missed
     - ``full.miss_registers`` (13, 16)
     - 854
   * - default
     - ``regress_random_default``
     - 13
     - 108,140
     - memory check at cycle 108,140
     - not judged (11, 15)
     - 803
   * - default
     - ``regress_migration_default``
     - 21
     - 131,467
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (13, 15)
     - 835
   * - default
     - ``regress_random_default_conflict``
     - 14
     - 61,957
     - passes
     - none required
     - 1,077
   * - small
     - ``regress_random_small``
     - 11
     - 115,533
     - passes
     - none (4, 16)
     - 2,251
   * - small
     - ``regress_random_small``
     - 12
     - 115,774
     - passes
     - none (4, 16)
     - 2,120
   * - small
     - ``regress_random_small``
     - 13
     - 115,114
     - passes
     - none (4, 16)
     - 2,250
   * - small
     - ``regress_random_small``
     - 14
     - 115,782
     - passes
     - none (4, 16)
     - 2,131
   * - small
     - ``regress_migration_small``
     - 21
     - 117,682
     - passes
     - none (4, 16)
     - 2,227
   * - small
     - ``regress_migration_small``
     - 22
     - 117,524
     - passes
     - none (4, 16)
     - 2,090
   * - small
     - ``regress_random_small_conflict``
     - 15
     - 101,703
     - passes
     - none required
     - 2,122
   * - small
     - ``regress_random_small_conflict``
     - 16
     - 101,489
     - passes
     - none required
     - 2,108
   * - three
     - ``regress_random_three``
     - 11
     - 119,597
     - cover point missed
     - ``full.miss_registers`` (13, 16)
     - 1,077
   * - three
     - ``regress_random_three``
     - 12
     - 119,753
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (10, 15)
     - 1,083
   * - three
     - ``regress_random_three``
     - 13
     - 118,812
     - cover point missed
     - ``full.miss_registers``, ``full.axi_writes`` (11, 15)
     - 1,074
   * - three
     - ``regress_migration_three``
     - 21
     - 121,666
     - cover point missed
     - ``full.miss_registers`` (13, 16)
     - 1,108
   * - quad A
     - ``regress_random_quad``
     - 11
     - 116,084
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,735
   * - quad A
     - ``regress_random_quad``
     - 12
     - 115,837
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,729
   * - quad A
     - ``regress_random_quad``
     - 13
     - 70,079
     - memory check at cycle 70,079
     - not judged (4, 14)
     - 1,752
   * - quad A
     - ``regress_random_quad``
     - 14
     - 114,682
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,712
   * - quad A
     - ``regress_migration_quad``
     - 21
     - 117,380
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,686
   * - quad A
     - ``regress_migration_quad``
     - 22
     - 117,112
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,722
   * - quad
     - ``regress_random_quad``
     - 11
     - 114,940
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,819
   * - quad
     - ``regress_random_quad``
     - 12
     - 115,272
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,844
   * - quad
     - ``regress_random_quad``
     - 13
     - 115,367
     - passes
     - none (4, 16)
     - 1,809
   * - quad
     - ``regress_random_quad``
     - 14
     - 115,006
     - cover point missed
     - ``full.axi_writes`` (4, 15)
     - 1,803
   * - quad
     - ``regress_migration_quad``
     - 21
     - 8,028
     - memory check at cycle 8,028
     - not judged (4, 14)
     - 1,784
   * - quad
     - ``regress_migration_quad``
     - 22
     - 104,387
     - memory check at cycle 104,387
     - not judged (4, 15)
     - 1,812
   * - quad
     - ``regress_random_quad_conflict``
     - 15
     - 101,609
     - passes
     - none required
     - 1,816
   * - quad
     - ``regress_parity_data_quad``
     - 13
     - 70,079
     - memory check at cycle 70,079
     - none required (4, 14)
     - 1,806

Every run that reached its end passed every data and protocol check. Four runs stopped on the
memory check of the reference model, which compares the line that an AXI read returns with the
line's current value. In each of them the line had taken a tag parity fault at its install, the
bank had reported a parity error in its set, and the later read returned data without poison
that differed from the current value in words other than the two that the message prints. Memory
thus held neither the newest data of the line nor a poisoned copy. In the three runs traced
(``regress_migration_quad`` seed 21, ``regress_random_quad`` seed 13 with the quad A options and
``regress_random_default`` seed 13), the Invalidates of the parity eviction found one L1 in M
with the newest data and another L1 in I whose WriteBack of the line was still in flight, and
which returned that older data as dirty (design review row P15). After the fix of that row the
four runs were made again on their own options. ``regress_parity_data_quad`` seed 13 (114,705
cycles) and ``regress_migration_quad`` seeds 21 and 22 (117,551 and 117,405 cycles) passed with
every cover point (4, 16). ``regress_random_default`` seed 13 ran to its end at cycle 127,164 and
passed every check, but missed ``full.miss_registers`` and ``full.axi_writes`` (15, 15).

No run of the builds with 16 miss registers reached ``full.miss_registers``. The most reads of one
bankset were 10 to 14 with read stalls (15 in the second run of ``regress_random_default`` seed
13), against 8 to 12 before them. A run of the three-bankset build with ``+l1_lines=64`` (seed 11,
40,000 cycles, otherwise as ``regress_random_three``) also reached 14. What limits the misses of a
locator below 16 in random runs was not found. The directed test ``miss_registers_full`` holds the
read data to reach it (section Directed tests).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 28 42 14 16

   * - Target
     - Requirement
     - Measured by
     - Measured
   * - yard hit latency
     - at most 10 cycles from request accepted to first data beat, for every core in its own yard
     - ``make test``, test ``latency``
     - 6 cycles for every core (seed 1)
   * - hub hit latency
     - at most 14 cycles from request accepted to first data beat, for every core
     - ``make test``, test ``latency``
     - 14 cycles for every core (seed 1)
   * - bounded wait
     - all eight cores send ReadUnique to one line, and every request completes within 600 cycles
     - ``make test``, tests ``bounded_wait`` (migration disabled) and ``bounded_wait_migration``
       (migration registers at their reset values)
     - 281 cycles, and 295 with migration enabled (seed 1)
   * - memory bandwidth
     - with a fixed 50-cycle memory and all cores streaming misses in aligned streams, read data
       occupies each AXI port in at least 85% of cycles
     - ``make run.bandwidth.1``, and ``make run.bandwidth_full.1`` with every fill evicting
     - 98.6% and 98.5%, and 75.2% and 75.5% with every fill evicting (missed)
   * - migration payoff
     - an eight-core workload shaped after the apache row of Table 1 of the reference document,
       with 58.25% of accesses to shared lines, 34.33% of lines shared and 47.91% of accesses to
       read-write shared lines, has an average L2 latency at least 20% lower than the same build
       with migration disabled
     - ``make test``, test ``payoff_apache``
     - 46.4 cycles disabled and 25.4 enabled, 45.2% lower (seed 1)
   * - ocean comparison
     - the same comparison with 6.99% of accesses to shared lines, reported without a threshold
     - ``make test``, test ``payoff_ocean``
     - 27.5 cycles disabled and 17.7 enabled, 35.4% lower (seed 1)

The bandwidth test also prints where a miss register spends its life, from the locators, the
memory interfaces and the AXI ports, and how full the locators are. It prints the flits per cycle
through each port of the hub switch in both directions and the flits received by each local port
of the memory corners, which give the port loads of design review row R16. The figures below are from
``make run.bandwidth.1`` in the default build, over the misses allocated in its 6,000-cycle window.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part of the miss register lifetime
     - Cycles
   * - allocation to the memory interface (miss read sideband)
     - 1.3
   * - read queue and AR issue
     - 2.1
   * - memory, AR to last R beat
     - 54.4
   * - last R beat to FillSent
     - 2.7
   * - FillSent to free (victim report still on its way)
     - 0.0
   * - free to reuse by the next miss
     - 4.7
   * - allocation to reuse
     - 65.1

The Allocate leaves 1.4 cycles after allocation on average and does not delay the read. A
locator holds 14.85 of its 16 registers on average, and 1.23 misses wait for one. The same
figures for ``bandwidth_full`` are in the Known issues chapter. The test
also follows every load from its acceptance at the adapter to its release from the reorder buffer,
through the near answers, the far request, the lookup, the AXI read, the fill, the install and the
response, and prints the mean and the 90th percentile of each step. It samples the queues on that
path as well: the far request credits, the locator table, command port and outputs, the fill
buffers and transaction tables, the edge nodes, the corner ports and the reorder buffer. The
figures and the steps that queue are given in the Known issues chapter, section Targets not met.

Fabric load
~~~~~~~~~~~

Both bandwidth tests count, over their window, the flits that pass every point of the fabric
that the Budgets section of the Architecture chapter limits to one flit per cycle, and print the
load of each point in flits per cycle. The print gives each load as measured and scaled to 0.85
lines per cycle, in proportion to the lines per cycle that both memory ports delivered in the
window, which assumes the same mix of messages at the higher rate. It ends with the ten busiest
points. The module ``tb_link_load`` reads every point by hierarchical reference in every cycle of
the window.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Point
     - Signals read
     - A flit is counted when
   * - mesh link, one for each direction between two neighbor routers (48)
     - ``out_valid`` of ``cm_mesh`` at the sending router and the direction's output
     - valid is high, because links are credited and every valid cycle carries a flit
   * - local port of an edge or corner router, into and out of the router
     - ``in_valid`` and ``out_valid`` of ``cm_mesh`` at the router and local port
     - valid is high
   * - hub switch center port, two per center router, into and out of the switch
     - ``center_valid_i`` and ``center_valid_o`` of ``cm_hub_switch``
     - valid is high
   * - hub sub-bank, locator and migration engine into the switch
     - ``hub_tx_valid_i`` and ``hub_tx_ready_o``, and the locator's and engine's ports of the
       same kind, of ``cm_hub_switch``
     - valid and ready of a class are both high, summed over the classes
   * - hub sub-bank and migration engine out of the switch
     - ``hub_rx_valid_o``, ``hub_rx_flit_o`` and ``hub_rx_ready_i``, and the engine's ports of the
       same kind, of ``cm_hub_switch``
     - valid and the ready of the flit's class are both high
   * - locator intake
     - ``locator_rx_valid_o``, ``locator_rx_flit_o`` and ``locator_rx_ready_i`` of
       ``cm_hub_switch``
     - valid and the ready of the flit's class are both high
   * - adapter mesh intake and local intake, one point each
     - ``core_rx_valid_o``, ``core_rx_flit_o`` and ``core_rx_ready_i`` of ``cm_edge_node``, one
       element for each intake
     - valid and the ready of the flit's class are both high

The local ports of a center router are the hub switch's center ports and are counted once, as
those. The edge node gives its adapter two intakes, one for the flits of the mesh and one for
those of the local path from the core's own yard banks, and each is a point of its own. The
fabric load is a report and no threshold is checked.

The figures below are from ``make run.bandwidth.1`` in the default build on the RTL before local
placement and the second adapter intake, where fills went to the line's static bank and the adapter
took the flits of the mesh and of the local path on one intake. Both memory ports delivered 0.557
lines per cycle in the window, and the local-path part of the busiest intake is told by the flit's
source. The model columns give the load that a count of flits per line predicts for static placement
at 0.85 lines per cycle (locator intake 1.18, busiest edge-to-center link 1.03, adapter intake
0.91), and the same scaled to the measured 0.557 lines per cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Point
     - Measured
     - Scaled to 0.85
     - Model at 0.557
     - Model at 0.85
   * - locator intake, busiest of four (locator 2)
     - 0.774
     - 1.18
     - 0.773
     - 1.18
   * - edge-to-center link, busiest (core 0 to center (1,1))
     - 0.722
     - 1.10
     - 0.675
     - 1.03
   * - adapter intake, busiest of eight (core 4)
     - 0.636
     - 0.97
     - 0.596
     - 0.91
   * - local-path part of that intake
     - 0.163
     - 0.25
     -
     -
   * - hub switch center port, busiest (from center (1,2) local 0)
     - 0.768
     - 1.17
     -
     -
   * - hub switch center port, least busy into the switch (from center (2,1) local 0)
     - 0.230
     - 0.35
     -
     -
   * - locator into the switch, busiest of four
     - 0.496
     - 0.76
     -
     -

Every locator intake, the two busiest switch center ports and the busiest edge-to-center links
are above the 0.65 flits per cycle of the budget once scaled to 0.85 lines per cycle. The
switch center ports into the switch range from 0.230 to 0.768, so two of the eight carry over
three times the load of two others. The switch's outputs toward the center routers carry 0.63 to
0.66 on local port 0 of every center router and 0.16 on local port 1.

Full bank sets
~~~~~~~~~~~~~~

The test ``bandwidth_full`` runs the same streams, but each core walks the first 16 sets of every
bankset (``+sets=N``) before it moves to the next tag, and the stream runs until every bank set
that takes fills is full of valid lines. Migration is disabled, so that no way is emptied. The
test follows every victim choice from the messages at the hub switch's locator ports. An
Allocate or LockVictim leaves the locator for a bank endpoint and set, and the OP_VICTIM that
reaches the locator from that endpoint and set answers it, because at most one victim choice is
pending per bank and set. A bank set is full once it has answered 16 Allocates with an invalid
victim (``valid_line`` = 0). The window of 6,000 cycles opens once every bank set that took a fill
is full and the last 512 fills in a row all evicted a valid line. The test then fails unless
every Allocate that left a locator in the window is answered by a victim report with
``valid_line`` = 1, every report pairs with a command and none is left pending. It prints the same
occupancy, step and load figures as ``bandwidth``, and checks the same 85% target.
``bandwidth_full_small`` runs it in the small build with ``+target=0``, which prints the
occupancy without checking the target, because four miss registers per locator cannot reach it.

Before the memory bandwidth changes of design review rows R15 to R19, in ``make
run.bandwidth_full.1`` (default build, seed 1) all 576 bank sets that the streams touch
(16 sets of nine banks in four banksets) were full after 25,568 cycles, 1,733 lines per core, and
all 2,657 fills allocated in the window evicted a valid line. Every report paired with its
command. The ports delivered 44.2% and 44.5% read data occupancy, below the 55.8% and 55.7% of
``bandwidth``, whose fills never evict. A locator held 12.7 of its 16 miss registers, 4.3 of them
not yet issued, 3.6 of those waiting for a write-back credit, and a load took 280.8 cycles from
acceptance to release. The run took 93 s of CPU time on a machine with a load average near 30.
In ``bandwidth_full_small`` (seed 1) the 160 bank sets were full after 24,864 cycles and all 797
fills in the window evicted. Before the early write-back credit of design review row R20, 512
bank sets filled and all 4,500 fills of the window evicted a valid line, the ports delivered
75.3% and 74.8%, and a load took 168.4 cycles. On the RTL after that credit and before the
center port registers of the hub switch, 512 bank sets were full after
9,056 cycles (1,200 lines per core), all 4,531 fills of the window evicted a valid line and
paired with their commands, the ports delivered 75.6% and 75.4%, and a load took 168.2 cycles
from presentation to completion at the L1 agent. On this release the same run evicts with all
4,513 fills of its window and the ports deliver 75.2% and 75.5%.

The reference document is "Nahalal: Memory Organization for Chip Multiprocessors", and Table 1 is
in its Section III. The migration report prints Equation 1 of its Section 5.2.2, evaluated from
the measured hop counts and access fractions, beside the measured average latency, for both
workloads with migration enabled and disabled.

Migration payoff workloads
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``payoff_apache`` and ``payoff_ocean`` (test ``payoff`` with ``+workload=apache`` or
``+workload=ocean``) run one workload twice in one simulation of the default build. The first run
clears MIGRATION.ENABLE and leaves every other migration field at its reset value. The block, the
L1 agents and the memory model are then reset together, and the second run keeps MIGRATION at
0x00000221 and RATE at 0x00800004, the reset values of the Registers chapter, which the test reads
back before each run. No migration register is changed for the second run. Each run has a warm-up
of 6,000 cycles, so that lines can reach their places under the default rate limiter, followed by
a measurement window of 4,000 cycles.

Every core has 16 private lines. The shared pool is sized so that shared lines are the row's
fraction of all lines, and read-write shared lines likewise. Each shared line is used by the row's
average number of sharers, rounded up or down at random, and every core then shares at least one
read-write and one read-only line, which raises the mean number of sharers to 3.82 (apache) and
6.67 (ocean) with seed 1. In every cycle a core with fewer than four requests in flight
starts a load or a store with a probability of 20%. It picks a read-write shared line, a read-only
shared line or a private line of its own with the row's access fractions, and stores to a private
or read-write line with a probability of 30%, which the reference document leaves open. A store to
a line held in S is sent as ReadUnique, so that every access that reaches the L2 returns data. The
L1 agents keep their default size of 16 lines, which is well below the lines each core uses, so
that most accesses reach the L2. The working set of under 200 lines never leaves the L2.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Row
     - Shared accesses
     - Read-write shared accesses
     - Shared lines
     - Read-write shared lines
     - Sharers per shared line
     - Shared lines in the test
   * - apache
     - 58.25%
     - 47.91%
     - 34.33%
     - 25.26%
     - 3.69
     - 67, of which 49 read-write
   * - ocean
     - 6.99%
     - 3.01%
     - 2.48%
     - 2.30%
     - 5.68
     - 3, of which 2 read-write

The measured latency is the mean, over every ReadShared and ReadUnique accepted in the window, of
the cycles from acceptance to the first data beat, timed by the testbench at the core ports. The
hop count of a read is taken from the ``served`` and ``node`` fields of its response: zero for the
own yard, one for the hub, and the XY distance between the two edge routers of the mesh node map
for another core's yard. A read served from memory has no hop count. Equation 1 is evaluated with
T_b = 6 cycles and δ = 4 cycles, the uncontended yard hit and half the extra cycles of a hub hit
one hop away in the latency budget of the Architecture chapter. P_p, P_s and P_ws are the fractions
of the window's hits that read private lines, read shared lines and are ReadUniques to shared
lines, and N_p and N_s their mean hop counts. Equation 1 counts neither queueing, nor the wait for
earlier responses of the same core, which are returned in order, nor the trip to the locator that
every far hit takes, so it lies below the measured mean. One simulation of either test runs about
22,000 cycles.

Both runs use local placement, the reset value of PLACEMENT, so a line starts in the yard of the
core that first missed on it, and every other core reaches it as a far hit until migration moves
it. With local placement and seed 1, 53.8% of the apache reads without migration were hits in the
own yard and 46.2% far hits, and with migration 34.5% own yard and 65.5% hub hits. Before local
placement, when a miss filled the line's static bank, the same tests measured 54.0 and 24.8
cycles (apache, 54.0% lower) and 59.7 and 19.3 cycles (ocean), so the payoff shrinks with local
placement because the run without migration already finds private lines in their user's yard.
The runs ``payoff_apache_static`` and ``payoff_ocean_static`` of ``dv/regress.list`` repeat the
comparison with the static policy on the current RTL: 53.4 and 25.2 cycles (apache, 52.9% lower)
and 58.6 and 17.8 cycles (ocean, 69.5% lower), seed 1 (``make LIST=regress
run.payoff_apache_static.1``).

The test fails when the access fractions drawn in a run differ from the row by more than four
standard deviations plus half a point, when MIGRATION or RATE does not read back its reset value
or PLACEMENT does not read back the run's policy before a run, when a window has no read, and, for the apache row only,
when the mean latency with migration is not at least 20% below the mean without it. The ocean row
is reported without a threshold. The migration commits and cancellations that the report prints
are counted by the testbench from the migration engines' outputs and are not part of any check.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Bins
   * - request and state
     - request type crossed with the requester's L1 state and the directory state
   * - served location
     - own yard, hub, far bank and memory, for every core
   * - snoops and responses
     - each row of the adapter's snoop and response table, and a grant lowered to S and to I
   * - retries
     - Retry of a forwarded request, Miss from a locked line, ReadUnique and Upgrade retried by the
       L1 after a completion below M
   * - victims
     - invalid, clean, dirty in the L2, dirty data returned by an L1
   * - migration
     - yard to hub, hub to yard, yard to yard, move into an empty way, hub spill, cancellation by a
       request and by a victim report, Nack, candidate dropped for each reason
   * - memory interface
     - read served from the write-back buffer, read waiting for a B response, write-back
       replacing buffered data
   * - credits
     - every credit pool empty
   * - errors
     - correctable, uncorrectable, tag parity on a near probe, a forward and a victim, locator
       parity, SLVERR and DECERR on reads and writes
   * - review cases
     - the failing case of each row R1 to R14 and P1 to P6 of the Design Review chapter
   * - reset
     - reset with requests, snoops, fills, write-backs and migrations in flight

The groups below are sampled at the ports by the coverage collector. Every run prints each point
with its hit count, also when it fails, and ``+cover_require`` turns the listed groups into a
check. The other groups of the table above are not sampled yet.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Hit when
   * - ``state.REQUEST.OWN.OTHERS``
     - a request is accepted with the requester's L1 in state OWN and the strongest state of the
       other L1s OTHERS, for each of the 17 legal combinations
   * - ``transient.miss``
     - a request is accepted for a line whose AXI read is outstanding
   * - ``transient.victim_writeback``
     - a request is accepted for a line whose AXI write waits for its B response
   * - ``transient.read_from_writeback_buffer``
     - a read completes as served from memory with no AXI read of the line since its acceptance
   * - ``transient.read_after_b``
     - an AXI read is issued for a line that a request asked for while its write waited for B
   * - ``transient.snoop_on_request``
     - a snoop reaches a core with a request to the same line outstanding
   * - ``transient.snoop_on_writeback``
     - a snoop is answered from the data of a WriteBack in flight
   * - ``transient.grant_lowered_to_s``, ``transient.grant_lowered_to_i``
     - a ReadUnique or Upgrade completes in S, or a read completes in I
   * - ``transient.sent_again_below_m``
     - a ReadUnique or Upgrade sent again after a completion below M completes
   * - ``full.reorder_buffer``
     - a request waits for ready while 32 requests of its core are outstanding
   * - ``full.writeback_line_buffers``
     - a WriteBack waits for ready while four WriteBacks of its core are outstanding
   * - ``full.miss_registers``
     - as many AXI reads are outstanding for one bankset as it has miss-status registers
   * - ``full.axi_writes``
     - 16 writes of one port wait for their B responses
   * - ``reset.traffic``
     - a reset is asserted with requests outstanding

The locator's transient states for parity eviction, maintenance and migration, and its conflict
queue and credit pools, cannot be told apart at the ports. They are reached by the directed tests
named above, but no cover point records them.

Reset tests
-----------

The block has one reset, so every reset test asserts ``rst_ni`` alone for the block, with the L1
agents and the AXI memory model reset at the same time as the Interface chapter requires.

* Reset after a quiet period, checking idle outputs during reset and the tag sweep.
* Reset in mid-traffic at random cycles, with requests, snoops, fills, write-backs and migrations
  outstanding. Requests outstanding at the reset must never be answered. The reference model then
  restarts from the contents of the memory model.
* Reset in the middle of a full flush under traffic (test ``maint_reset``). BUSY and DONE read as 0
  after the reset, and a later flush and read-back complete.
* An access in the first cycle after reset ends. A core request and an APB transfer are presented
  in the first cycle after ``rst_ni`` rises and held. The request must not be accepted and
  ``pready_o`` must stay low until ``init_done_o`` is high. Both then complete normally. The test
  ``maint_reset`` also writes MAINT_CMD with START in the first cycle after reset, and the flush
  then runs to completion.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, one per ``.sby`` file. Each proof
reads the unit and a formal harness through Yosys ``read_slang`` with ``FORMAL`` defined, so the
units' own ``CM_ASSERT`` macros are compiled out and only the harness properties are proved. The
harness drives every input of the unit from a free stimulus vector, plays a legal neighbour where
the unit has an obligation on its user, and keeps a scoreboard. Every item pushed carries its
number in its queue, so a pop that returns another number is a lost, duplicated or reordered
item. One item, chosen freely in reset by its queue and number, also keeps its payload, which must
come out unchanged. A proof starts in reset, and the reset is free afterwards, so every property
also holds across a reset under traffic. All proofs but the migration and locator proofs use
ABC's property-directed reachability and are unbounded. The migration properties are proved
unbounded by induction, and the bound on each slot to a depth (see Migration proof below). The
locator proof is bounded (see Locator proof below).

.. list-table::
   :header-rows: 1
   :widths: 22 50 10 9 9

   * - Proof (unit, size)
     - Properties
     - Engine
     - Result
     - Seconds
   * - ``cm_fifo`` (``cm_fifo``, DEPTH 4, 2-bit payload)
     - Items leave in push order, each exactly once (``fifo_order``), with their payload
       (``fifo_payload``). The count equals pushes minus pops and never exceeds DEPTH
       (``fifo_count``), and valid and ready follow it (``fifo_valid``, ``fifo_ready``).
     - abc pdr
     - pass
     - 10
   * - ``cm_credit_counter`` (CREDITS 5, MAX_RETURN 2)
     - With a sink that holds every credit taken and returns up to MAX_RETURN a cycle, the count
       plus the credits held by the sink always equals CREDITS (``credit_conserved``), the count
       never exceeds CREDITS (``credit_range``), and a credit is available exactly when the sink
       holds fewer than CREDITS (``credit_available``).
     - abc pdr
     - pass
     - 2
   * - ``cm_rr_arbiter`` (N 4)
     - The grant is one-hot or zero (``arbiter_onehot``), only to a requester
       (``arbiter_requested``), and present whenever a request is (``arbiter_any``). A request
       held without being granted sees at most N-1 advancing grants to others
       (``arbiter_bound``), so it is granted within N arbitrations that advance.
     - abc pdr
     - pass
     - 1
   * - ``cm_mesh_vc_buffer`` (registered form, three channels of VC_DEPTH 4)
     - A sender that sends only with a credit of the flit's channel, and a receiver that pops any
       valid head. Per channel, flits leave in arrival order, each exactly once, with their class
       (``vc_order``), and the watched flit keeps its class, number, ``core``, ``poison`` and low
       data bit (``vc_payload``). The sender's credits, the flits held and the credit on its way
       back always add up to VC_DEPTH (``vc_credits``). A head is valid exactly when the channel
       holds a flit (``vc_valid``).
     - abc pdr
     - pass
     - 96
   * - ``cm_mesh_vc_buffer_bypass`` (bypass form, otherwise as above)
     - The same properties, with a flit that arrives at an empty channel visible at the head in
       the same cycle (``vc_valid``) and a bypassing flit checked against its own payload.
     - abc pdr
     - pass
     - 298
   * - ``cm_core_port_rob`` (DEPTH 2, two lines, one answer per intake and cycle)
     - The harness sends an answer on each intake in a cycle where the protocol allows it: the
       mesh intake carries the hub and far banks and the local intake the yard and far banks, the
       two beats of a data answer and a Pull and its Ack use one intake, and at most one bank hits.
       Slots are given in turn (``rob_slot_turn``) and never while the request in them waits for
       its response or a near answer (``rob_slot_free``). Each request is probed near once
       (``rob_issue_near_once``), sent far only after two Miss answers without a hit or after a
       Retry (``rob_issue_far_due``), and probed only when every older request to its line has
       finished (``rob_issue_line_order``). Responses reach the core in request order, each once,
       only while a request waits for one (``rob_rsp_pending``) and after its answer has arrived
       (``rob_rsp_answered``), with or without data as answered (``rob_rsp_kind``), beats in order
       (``rob_rsp_beats``) and the mark of the request's own answer (``rob_rsp_marked``). The
       oldest request with its whole answer in leaves within DELIVER_BOUND (4) cycles in which the
       core is ready and no snoop waits (``rob_deliver_bound``), and allocation is refused for at
       most RETIRE_BOUND (2) cycles after the slot it would use has finished
       (``rob_retire_bound``).
     - abc pdr
     - pass
     - 125
   * - ``cm_locator_credits`` (NUM_CORES 2, 6 targets, bankset share of 8)
     - With a user that takes a fill buffer only when one is available, returns only ids it holds,
       takes a write-back credit for a miss only when ``wb_miss_available_o`` is set and returns up
       to WB_RETURN_MAX credits a cycle: no fill id is given while held
       (``credits_fill_id_free``), and a target's fill buffers are available exactly while one is
       free (``credits_fill_available``). The write-back share is available exactly while fewer
       credits than the share are held (``credits_wb_available``), to misses exactly while
       PARITY_WB_RESERVE more are free (``credits_wb_miss_available``), and always to a parity
       eviction when none holds a credit (``credits_wb_parity_reserved``). Owed request credits
       are offered exactly while some are owed (``credits_owed_valid``), only for a core that is
       owed one (``credits_owed_core``), and a core with credits owed waits for at most
       NUM_CORES-1 credits sent to others (``credits_owed_bound``). The command credit counters
       are proved as ``cm_credit_counter`` and not driven here.
     - abc pdr
     - pass
     - 11
   * - ``cm_locator_migration`` (the locator's migration slots, NUM_CORES 4, two slots in use,
       one set of two banks with two ways each, three lines)
     - Every line has exactly one copy, in an unlocked valid way or in a line buffer of the engine
       (``line_one_copy``), exactly one valid table entry names it (``line_one_entry``), and an
       unlocked way matches its table entry (``table_matches_bank``). Install, Release and Unlock
       go only to a way locked by their own slot (``command_owned_way``), and an Install carries
       its slot's buffered line in two flits in a row (``install_pairs``, ``install_data``). A slot
       cancelled by a demand request before its commit never commits (``cancel_honoured``). Every
       victim report and OP_CMD_DONE is claimed (``victim_claimed``, ``done_claimed``), and a slot
       ends with no lock and no buffered line and the right committed flag (``done_clean``,
       ``done_commit_flag``). The start buffer never overflows (``start_buffer_room``), hands the
       lookup the oldest start in order (``start_buffer_order``), holds only real lines
       (``start_buffer_lines``) and matches the harness's own queue of starts
       (``start_buffer_state``). The invariants of section Migration proof are proved with them.
     - smtbmc yices
     - pass, unbounded (induction over 4 steps)
     - 55
   * - ``cm_locator_migration_bmc`` (as above)
     - The same properties and invariants, and the bound on each slot (``slot_bound``).
     - smtbmc bitwuzla
     - pass, depth 15
     - 49
   * - ``cm_locator_migration_deep`` (as above, in ``make formal-long``)
     - The same properties as ``cm_locator_migration_bmc``.
     - abc bmc3
     - pass, depth 18
     - 32
   * - ``cm_locator`` (the whole locator with two sets and two miss registers, against core 0,
       two abstract banks with two ways each, the memory interface and the engine, three lines)
     - Exactly one valid table entry names a line at most (``line_one_entry``), a line that the
       table names has exactly one copy (``line_not_lost``), no line has two copies
       (``line_not_duplicated``) and no two miss registers hold one line (``line_one_miss``). An
       unlocked way and its table entry agree (``table_matches_bank``). Commands, reads and
       responses name modelled lines, banks, ways and transactions (``command_known``,
       ``allocate_for_yard``, ``read_for_yard``, ``responses_known``, ``served_known``), Install,
       Release and Unlock go only to a way locked by their own slot (``command_owned_way``) and
       an Install carries its slot's buffered line (``install_data``). See Locator proof below.
     - smtbmc yices
     - pass, depth 12
     - 151
   * - ``cm_locator_deep`` (as above, in ``make formal-long``)
     - The same properties as ``cm_locator``.
     - smtbmc yices
     - pass, depth 13
     - 899
   * - ``cm_locator_bound`` (as above, in ``make formal-long``)
     - Every request that the locator takes is answered by an OP_REQ_FWD, an OP_ALLOCATE or an
       OP_RSP_ACK within BOUND (128) cycles (``request_bound``), with the properties of
       ``cm_locator`` assumed.
     - abc pdr
     - time-out (600 s), no result
     - 601

The seconds are the wall time of one ``make -j2 formal`` on a shared machine at a load average of
20 to 30 on 8 processors. The seven proofs took 133 s of processor time together and 438 s of
wall time in that run. The five proofs before the reorder buffer and locator credit proofs took
96 s of processor time and 636 s of wall time in a run of the same kind. The bypass form takes
most of it. ``make formal`` runs in CI in the make of elaboration and lint. The reorder buffer
proof with an answer per intake was run alone (``make formal.cm_core_port_rob``) at a load
average of about 30, and its time in the table is from that run. The other proofs were not run
again after the second intake.

The reorder buffer keeps ROB_DEPTH (32) slots in the product. Its depth is the parameter DEPTH of
``cm_core_port_rob`` (a power of two, default ROB_DEPTH), so the proof runs at 2 slots and the
simulation test at 4. A proof at 4 slots did not finish within the 900 s time-out, in a run that
had about 120 s of processor time on the loaded machine. The harness plays the core, both near
banks and the far path. For every slot it tracks the answers still owed and sends only those that
the protocol allows, one a cycle, with answers of different slots and sources interleaved freely:

* a first answer from the yard bank and one from the hub for each near probe, of which at most one
  is a hit (Data, Ack, or Pull for a WriteBack) and the others are Miss,
* the second Data beat, or the Ack after a Pull, from the bank that answered first,
* one answer to each far request (Data, Ack, Pull for a WriteBack, or Retry).

The answers of one request, chosen freely in reset by its number, carry grant E, poison and a set
low data bit, and those of every other request carry grant S and clear bits. The second data bit
gives the beat. Two line addresses are used. The harness never lowers a grant
(``lower_valid_i`` is 0), because the grant carries the mark, and ``snoop_taken_i`` is 0. A
WriteBack is given to a snoop only when the snoop match names it.

The harness found that a delivered request which still waits for a near Miss stays valid, so in a
full buffer the fetch pointer came round to it and the core received its response a second time.
The buffer now counts the requests allocated and not yet fetched, and fetches only while that count
is not zero.

Every property of a harness is written once, as a concurrent assertion
(``assert property (@(posedge clk_i) disable iff (!rst_ni) ...)``) of one expression, which both
SymbiYosys and Verilator accept. ``make test`` runs each harness in Verilator under a random
stimulus top (``cm_formal_sim``, tests ``formal_fifo``, ``formal_credit_counter``,
``formal_rr_arbiter``, ``formal_vc_buffer``, ``formal_vc_buffer_bypass``, ``formal_rob``,
``formal_locator_credits``, ``formal_locator_migration``, ``formal_locator`` and
``formal_locator_one_way``) for 200,000 cycles with a rare reset under traffic, with the harness
properties and the units' own assertions on.

``make formal-faults`` applies each row of ``dv/formal/faults.tsv`` to a copy of ``rtl/`` and
runs the row's proof and simulation test on the copy. The rows are deliberate test bugs, at least
one per harness, and never part of the product. Rows 1 to 16 were each caught by both the proof
and the simulation test in one run of ``make formal-faults`` (185 s of wall time). Rows 17 to 23,
the migration slots, were run with ``scripts/formal.sh fault`` against
``cm_locator_migration_bmc`` after the invariants were added, and each was caught by both, at
about 90 s of wall time a row. Rows 24 and 25, the locator, were run with ``scripts/formal.sh
fault``. Row 24 was caught by both. Row 25 was caught by the simulation test alone, because
``cm_locator_bound`` does not finish (see Locator proof below). The table gives the first failures.

.. list-table::
   :header-rows: 1
   :widths: 6 30 34 30

   * - Row
     - Fault
     - Proof fails
     - Simulation fails
   * - 1
     - ``cm_fifo`` shifts no entry on a pop
     - ``fifo_order`` at step 5
     - ``fifo_order``
   * - 2
     - ``cm_credit_counter`` drops a return in a cycle without a take
     - ``credit_conserved`` at step 4
     - ``credit_conserved``
   * - 3
     - ``cm_rr_arbiter`` keeps the granted requester at the highest priority
     - ``arbiter_bound`` at step 9
     - ``arbiter_bound``
   * - 4
     - ``cm_mesh_vc_buffer`` writes an arrival at the read pointer
     - ``vc_order`` at step 4
     - ``vc_order``
   * - 5
     - the bypass form also stores a flit that bypasses
     - ``vc_order`` at step 4
     - the unit's ``vc_buffer_count_step`` first
   * - 6
     - ``cm_mesh_vc_buffer`` stores the data of a request or response inverted
     - ``vc_payload`` at step 3
     - ``vc_payload``
   * - 7
     - ``cm_mesh_vc_buffer`` returns no credit for the second of two pops in a row
     - ``vc_credits`` at step 5
     - ``vc_credits``
   * - 8
     - ``cm_core_port_rob`` fetches without counting the requests not yet fetched
     - ``rob_rsp_answered``, ``rob_rsp_kind`` and ``rob_rsp_marked`` at step 10
     - ``rob_rsp_pending``
   * - 9
     - ``cm_core_port_rob`` never holds a request behind an older one to its line
     - ``rob_issue_line_order`` at step 4
     - the unit's ``rob_snoop_match_onehot`` first
   * - 10
     - ``cm_core_port_rob`` goes far after a Miss even when the other near bank hit
     - ``rob_issue_far_due`` at step 5
     - ``rob_issue_far_due``
   * - 11
     - ``cm_core_port_rob`` takes the grant of a bypassed first beat from the slot store
     - ``rob_rsp_marked`` at step 4
     - ``rob_rsp_marked``
   * - 12
     - ``cm_core_port_rob`` never marks an Ack answer present
     - ``rob_retire_bound`` at step 9
     - ``rob_deliver_bound``
   * - 13
     - ``cm_core_port_rob`` writes both data beats to the beat store address of the first
     - ``rob_rsp_beats`` at step 7
     - ``rob_rsp_beats``
   * - 14
     - ``cm_locator_credits`` gives the lowest held fill id instead of the lowest free one
     - ``credits_fill_id_free`` at step 3
     - ``credits_fill_id_free``
   * - 15
     - ``cm_locator_credits`` lets a miss take the last write-back credit
     - ``credits_wb_miss_available`` at step 9
     - ``credits_wb_miss_available``
   * - 16
     - ``cm_locator_credits`` keeps an owed request credit after sending it
     - ``credits_owed_core`` and ``credits_owed_valid`` at step 6
     - ``credits_owed_valid``
   * - 17
     - the locator sends OP_RELEASE to X in a swap instead of installing the victim
     - ``table_matches_bank``, ``slot_ending_waits`` and ``slot_source_held`` at step 12
     - ``command_owned_way``
   * - 18
     - the locator ignores the cancellation of a migration by a demand request
     - ``slot_active`` at step 6
     - ``slot_active``
   * - 19
     - a move rewrites the table as if it were a swap
     - ``line_one_entry`` and ``way_locked_table`` at step 10
     - ``line_one_entry``
   * - 20
     - an Install flit that waits for the command port takes the next word of the line buffer
     - ``install_data`` at step 10
     - the unit's ``migration_cmd_stable`` first
   * - 21
     - an Unlock or Install to the victim bank names the source way
     - ``command_owned_way`` at step 9
     - ``command_owned_way``
   * - 22
     - a slot that starts its Lock and LockVictim never takes the victim choice
     - ``slot_lock_answers`` at step 6
     - ``slot_lock_answers``
   * - 23
     - the done port always reports a slot as not committed
     - ``done_commit_flag`` and ``slot_done_pending`` at step 14
     - ``done_commit_flag``
   * - 24
     - the lookup does not treat the line of a miss allocated in its act stage as transient
     - ``line_one_miss`` at step 8
     - ``line_one_miss``
   * - 25
     - the conflict queue never wakes an entry whose transient state has ended
     - none, ``cm_locator_bound`` timed out after 600 s
     - ``request_bound``

Migration proof
~~~~~~~~~~~~~~~

The harness of ``cm_locator_migration`` plays the engine, the lookup pipeline, the table and two
banks of one bankset, the yard bank 0 and the hub bank. It models one set with two ways in each
bank and three lines, so one way starts empty and both moves and swaps occur. The engine starts
any of the three lines from either bank and way on either of two slots, so stale candidates are
offered too. The starts wait in the unit's two-entry start buffer, and the harness keeps a queue
of its own that the lookup takes from in order. The engine may load a new start in the cycle in
which the lookup takes the previous one. The lookup takes a start when the table names the line in that bank and way, the
line is neither migrating nor named by a victim report in the same cycle, and the unit does not
hold the way (``decide_held_o``), as the locator's lookup does. The banks act on each
command when they take it, as the Protocol chapter describes. A Lock can be answered with OP_NACK
at any time (a tag parity fault), a LockVictim takes either free way or answers OP_NACK, and the
answers to the locator leave in order per bank after any delay. A demand request can cancel any
migrating slot in any cycle, and the table is rewritten from the commit port. A line counts as
one copy in an unlocked valid way, and in its slot's line buffer from its lock data until its
Install or Unlock is taken. A locked way holds no copy.

Without the held-way refusal the proof fails ``done_claimed`` at step 17, which only the depth-18
run reaches. Slot 0 starts a line, is cancelled and sends its Unlock, slot 1 takes the same line
and way, is cancelled and sends its Unlock, and the one OP_CMD_DONE for slot 0 also ends the wait
of slot 1. The random runs of ``formal_locator_migration`` (seeds 1 to 4) did not reach that case.

Once in every FAIR cycles (4) every neighbour serves: the command port is ready, every credit is
available, the table is free, one bank sends its oldest answer, the engine takes the lock answers
and reports one locked slot, and the lookup takes and decides a start. Under this assumption a
start taken by the lookup should end, with its done or its refusal, within BOUND cycles (48,
``slot_bound``).

``cm_locator_migration`` proves every property but ``slot_bound`` by induction over 4 steps. Its
script defines ``CM_FORMAL_SAFETY``, which leaves ``slot_bound`` out. The induction holds with the
invariants below, which read the unit's slot registers through hierarchical names and tie them
to the harness's engine, banks and answer queues. They are assertions like the properties, proved
in the same run and checked by ``formal_locator_migration`` in simulation.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariants
     - What they state
   * - ``slot_phase_known``, ``slot_free_clean``, ``slot_start_clean``, ``slot_start_busy``,
       ``slot_lookup_clean``, ``slot_taken_idle``, ``slot_done_pending``, ``slot_active``,
       ``slot_unused_idle``
     - A slot is free, in the engine's start register, in the lookup, taken, locking, ending, or
       idle with its done on the port. Only the registers of its phase are set, an active slot
       names a line of the set, its source bank and way and the other bank, and slots 2 and 3 stay
       idle.
   * - ``slot_taken_state``, ``slot_locking_state``, ``slot_ending_state``,
       ``slot_not_committed``
     - The flags of each phase: a taken slot has sent nothing, a locking slot has sent its Lock,
       its LockVictim or neither and holds the victim choice until its report, and an ending slot
       is locked and reported and sends the commit or unlock sequence of its flags.
   * - ``slot_lock_answers``, ``slot_victim_report``, ``slot_one_choice``,
       ``slot_destination_way_known``
     - Each lock answer is on its way to the engine, in the engine or reported, the lock report
       matches the answers, and a Nack leaves the slot cancelled. The victim report is queued
       exactly while the slot holds a victim way and has no report, and its fields match the way.
       At most one slot holds a victim choice, because two banks share every choice.
   * - ``slot_lock_copies``, ``slot_source_held``, ``slot_ending_copies``, ``slot_buffer_line``,
       ``way_line_known``
     - A slot holds a line buffer exactly while it holds the way the line came from and that way
       has not yet taken its Install or Unlock, and the buffer and the way hold the same line.
   * - ``slot_ending_waits``, ``answer_queues``
     - An ending slot waits on a way exactly while its command is unsent or its OP_CMD_DONE is
       queued, with at most one answer per slot in each bank and at most two in a queue.
   * - ``way_owner_claim``, ``way_locked_table``
     - A locked way is the source or victim way of its owner. Its table entry is the way's own
       content before the owner's commit and the content after the swap from the commit on.
   * - ``slot_claims_apart``, ``slot_start_clear``, ``slot_moving_apart``
     - The two slots never hold or wait on one way, except that a victim way may be locked while
       the other slot's OP_CMD_DONE for it is ahead of the victim report in the bank's queue. A
       start that has not sent its Lock meets another slot's way only while that slot holds it,
       and a taken slot that is not cancelled still finds its line in its source way. Active
       slots move different lines.
   * - ``sequence_slot``, ``sequence_install_open``, ``sequence_read``
     - The sequencer serves a slot in the matching phase, the first Install flit leaves the
       second due, and the engine read register, or the held word while the port waits, holds
       the beat that the next Install flit carries.

``slot_bound`` is not proved. ``cm_locator_migration_bmc`` checks the same harness to depth 15
and ``cm_locator_migration_deep`` to depth 18, both below BOUND, so neither can fail it. An ABC
PDR run of ``slot_bound`` alone, with every other property and invariant assumed (as the harness
does when ``CM_FORMAL_BOUND`` is defined, which no make target does), failed at step 109: slot 0 ended 49 cycles after the lookup
took it. Slot 1 held the victim choice of both banks while it locked, so slot 0 stayed taken
through the whole lock and commit of slot 1, with the command port and the answers served once
in four cycles, and only then ran its own. This wait is what the design intends, so BOUND (48) is
too small rather than the unit at fault. The same run with BOUND 64 reached frame 58 and did not
finish within its 1,200 s time-out, so no bound has been proved (see Known issues). The longest
slot in ``formal_locator_migration`` seeds 1 to 16 took 36 cycles.

Without the held-way refusal the bounded proof fails ``done_claimed`` at step 17, which only the
depth-18 run reaches. Slot 0 starts a line, is cancelled and sends its Unlock, slot 1 takes the
same line and way, is cancelled and sends its Unlock, and the one OP_CMD_DONE for slot 0 also ends
the wait of slot 1. The random runs of ``formal_locator_migration`` (seeds 1 to 4) did not reach
that case. The shortest migration that commits and ends takes 14 cycles after reset
(``commit_ended``, found by a SymbiYosys cover run of the same harness to depth 24, which has no
make target). The deliberate faults of the migration slots are run against
``cm_locator_migration_bmc``, because a fault that needs more than 4 steps leaves the induction
undecided rather than failed.

Alone (``make formal.NAME``), with the start buffer and on a machine with a load average near 29,
``cm_locator_migration`` took 223 s and 428 s of wall time in two runs and
``cm_locator_migration_bmc`` 212 s. Before the start buffer, on a less loaded machine, they took
55 s and 49 s. Both run in ``make
formal``. ``cm_locator_migration_deep`` runs in ``make formal-long``, outside CI, because it took
383 s of wall time and 317 s of CPU time before the invariants were added. With them it took 32 s
of wall time and 33 s of CPU time in one run, so it could join ``make formal``. ``formal_locator_migration`` runs in ``make test``.

The proof holds the migration slot unit alone. The lookup pipeline, the table RAM, the conflict
queue, the miss registers and the parity reports of the locator are not part of it. The harness
stands in for the first three and drives neither miss registers nor parity reports. The locator
proof below holds them all, to a depth.

Locator proof
~~~~~~~~~~~~~

The harness of ``cm_locator`` instantiates the whole locator (``cm_locator``) and meets it at its
ports. Inside the proof are ``cm_locator`` with its table (``cm_locator_table``), lookup
(``cm_locator_lookup``), miss-status registers (``cm_locator_mshr``), conflict queue
(``cm_locator_conflict``), migration slots (``cm_locator_migration``), credit unit
(``cm_locator_credits``), command port (``cm_locator_cmd``), parity and maintenance units
(``cm_locator_parity``, ``cm_locator_maint`` and their ``cm_locator_slots``), input queue and the
FIFOs and arbiters they use. The parameters are NUM_CORES 4, NUM_BANKSETS 2, BANK_KB 2 and
NUM_MSHRS 2. BANK_KB 2 gives a table of two sets, below the product's range, with a tag of 32 bits
that is wider than MAX_TAG_W. The three lines of the harness have tags 1 to 3, so no tag bit is
lost. The conflict queue keeps its 16 entries, the input queue its 17 and the migration unit its
four slots, because these sizes are package constants. ``formal_locator`` runs the same harness in
simulation with BANK_KB 32 and NUM_MSHRS 4, the smallest build that the units' own parameter
checks accept.

The proof script ties to zero the table entries of the yard banks of cores 1 to 3 and of ways 2 to
15 in the two modelled banks. The harness asserts that no table write reaches them
(``table_write_modelled``), so up to the first failure the cut design behaves exactly as the whole
one. With the cut the proof model has 6,921 cells.

Core 0 sends every request, with placement local, so every fill goes to its yard bank (bank 0).
Migrations move lines between that bank and the hub bank. The three lines share set 0 of
bankset 0, and each of the two banks has two ways in the model. The harness plays these neighbours.

* Core 0 sends ReadShared, ReadUnique, Upgrade, WriteBack or Evict for any line with transaction
  numbers 0 to 3, while it holds a request credit (four at reset) and the number is free. The
  number is free again when the locator answers it, or when the bank answers a forwarded request
  with Retry.
* The banks act on each command when they take it. A forwarded request is served when the way
  holds the line valid and unlocked or is allocated to the line's fill, and otherwise retried. An
  Allocate locks an unlocked way (an invalid one first, otherwise either) and reports it, or parks
  when both ways are locked, returns its command credit at once and reports a way, without a
  credit, once one is free. A valid fill victim ends its write-back after any delay with
  OP_VICTIM_DONE. A fill installs once its data is in and its victim has left, and returns its
  fill buffer. A Lock locks its way when the way holds the line valid and unlocked, unless the
  bank answers OP_NACK (any Lock may). A LockVictim locks an unlocked way (invalid first) or
  answers OP_NACK. Install, Release and Unlock act as the Protocol chapter describes and are
  answered with OP_CMD_DONE. Every command returns one command credit, in its OP_VICTIM or in an
  OP_CREDIT.
* Answers to the locator leave in order per bank, after any delay, one a cycle on the locator's
  one input, which requests share.
* The memory interface answers each read after any delay with FillSent and the fill data.
* The engine starts any line from either bank and way on slots 0 and 1, its lock answers arrive
  after any delay, and it reports a slot locked once both are in.

The model leaves out dirty victims (so the memory interface returns no write-back credit), tag
parity reports, maintenance operations, static placement, requests from other cores and the data
forwarded to the core. In ``cm_locator`` and ``cm_locator_deep`` every neighbour may wait for any
time, because the fairness counter (FAIR 16) never forces service within the depth. In
``cm_locator_bound`` every neighbour serves at least once in every FAIR (4) cycles.

A line counts as one copy in a valid way that no migration holds locked, in a way allocated to its
fill, and in a line buffer of the engine from its lock data until its Install or Unlock is taken.
A victim keeps its copy in its way until its write-back ends. The table lags the banks by the
answers still on their way, so ``line_not_lost`` and ``table_matches_bank`` exclude a way whose
victim report has not yet been written to the table (two cycles after the locator receives it).

``cm_locator`` passes to depth 12 in ``make formal`` and ``cm_locator_deep`` to depth 13 in
``make formal-long``. Alone (``make formal.NAME``, at a load average of about 17 on 8 processors),
``cm_locator`` took 151 s of wall time and 49 s of CPU time, and ``cm_locator_deep`` 899 s and
332 s. In CI the proof adds those 49 s of CPU time to ``make formal``, and ``formal_locator``
and ``formal_locator_one_way`` each add about 25 s of compile and 17 to 28 s of run CPU time to
``make test``.

At that depth the properties hold for the first misses only. A line is resident at the earliest
after its first miss has been reported (the counterexample of fault row 24 reaches a second miss at step 8),
and a migration needs at least its lookup, Lock, LockVictim, commit and Install after that (its
shortest commit takes 14 cycles from a filled bank in the migration proof). The migration part of
the properties is therefore checked only in simulation, where ``formal_locator`` (seed 1) reaches
about 400 fills, 600 swaps, 1,200 moves and 1,000 retried forwards in 200,000 cycles, and for the
migration slots alone by the unbounded migration proof. On a loaded machine the last step of the
depth-12 run took 70 to 90 s of wall time and the last step of the depth-13 run about 10 minutes,
so a deeper run does not fit ``make formal-long``.

The proof does not close unbounded. Induction over 4 steps (the script of ``cm_locator`` in prove
mode, which has no make target) passed its base case and failed its induction step on
``read_for_yard``, from a start state that no reset reaches, in which a miss read does not agree
with the reads in flight and fill buffers of the harness. An ABC PDR run of the safety properties
(the same script with the engine ``abc pdr``) reached frame 21 and had not finished when its
2,400 s time-out ended it. No strengthening invariants have been written for this harness. They would have to tie the answer queues, the
engine and the bank model to the lookup stages, the conflict queue entries and their waits, the
miss registers and their flags, the command FIFOs and the migration slots, as the roughly 30
invariants of the migration proof do for the slots alone.

BOUND (128) bounds the cycles from the locator taking a request to its OP_REQ_FWD, OP_ALLOCATE or
stale OP_RSP_ACK. It allows a request to wait behind the three other requests that core 0's
credits allow, for a miss of its line (read, Allocate, victim report, write-back and FillSent,
each served within FAIR cycles) and for a migration of its line, whose slot took 49 cycles in the
longest wait that the migration proof found, and still leaves margin. It is a target, not a
proved figure. ``cm_locator_bound`` (ABC PDR, with the safety properties assumed, although they are proved only
to depth 13) reached frame 12 and had not finished when its 600 s time-out ended it, so the bound is
neither proved nor refuted, and the bounded runs lie far below it and cannot fail it. In
``formal_locator`` (seeds 1 to 4) the oldest request waited 33 cycles. A request that never
replays (fault row 25) fails ``request_bound`` there after 226 cycles of simulation.

No run of ``formal_locator`` (seeds 1 to 4) parked an Allocate, because with two ways in the
yard bank one is nearly always unlocked. ``formal_locator_one_way`` runs the same harness with one
way in each bank (``CM_FORMAL_ONE_WAY``), where seed 1 reaches about 7,600 fills, 800 parked
Allocates, 970 swaps and 40 moves in 200,000 cycles, and the oldest request of seeds 1 to 4
waited 51 cycles. The proofs keep two ways, so that a victim choice has an alternative.

The proofs cover these six units, the locator's migration slots, and the whole locator to a depth.
There is no proof of the bank, the migration engine or the coherence protocol at the RTL
level. The protocol is model-checked by the
Murphi models of ``make model`` instead. The mesh VC buffer proof checks the header fields and
data bit that the sender sets, not every bit of the flit, and the arbiter bound counts
arbitrations that advance, so a user that never advances can still starve a requester. The
reorder buffer proof checks the grant, poison and two data bits of a response, not its node,
served field or event, and its bounds count only the cycles in which the core is ready and no
snoop waits. It drives no grant lowering and no taken snoop, and it has no bound on issue, which
waits for credits.

Coverage
--------

The small build of the tests (4 cores, 2 banksets, 32 KiB banks, 4 miss registers) is built with
Verilator line coverage. ``scripts/sim.sh`` instruments every build whose key is that of a test
named in ``dv/coverage.list``, and every run of such a build writes its data to
``build/coverage/NAME.SEED.dat``. The runs of ``make test`` in that build are therefore the runs
of ``make coverage``, which depends on the runs of the listed tests on their seeds of
``dv/tests.list`` and merges their data with ``verilator_coverage``. The mutants of that build are
instrumented too, so that they reuse its compiled objects. The list holds 70 of the 80 tests of
the small build. It leaves out ``snoop_answer_small`` and ``snoop_parity_small``, which fail as
known issues, because a failed run writes no data. It also leaves out ``axi_writes_full_small``,
``bandwidth_full_small``, ``parity_one_report_small``, ``parity_overtake_small``,
``probe_fence_small``, ``random_small_placement``, ``random_small_placement_switch`` and
``stale_writeback_small``, so their lines and cover points do not count in ``make coverage``.

The target prints the lines and branches hit for every file of ``rtl/`` and for ``rtl/`` as a
whole, and fails when the whole is below 90% of its lines or of its branches, when a listed run
left no data or no log, or when an exclusion gives no reason. It then adds up the cover points
that each run prints and fails when a point was hit by no run. The merged data, an lcov file and
an annotated copy of the sources are written to ``build/coverage-report``.

Lines and branches are counted as Verilator counts them. A line point is a statement in a
procedural block or function, and a branch point is each arm of an ``if``, ``case`` or ``?:``
in such a block. Continuous assignments carry no point. The packages, whose functions Verilator
does not instrument, and ``cm_bank_buffer``, ``cm_ram_shape_1p``, ``cm_ram_shape_1r1w``,
``cm_secded_beat_decode`` and ``cm_secded_beat_encode``, which hold only assignments and
instances, have no point. The macro wrappers ``cm_ram_macro_1p`` and ``cm_ram_macro_1r1w`` are
built for synthesis only and are not in the simulated design.

The run below passed all 73 listed runs (``make test coverage`` of the small build). It took
104 s of CPU time for the front end, 788 s for the C++ with an empty compiler cache and 635 s for
the 75 runs of the build, the two known failures included. A later ``make coverage`` with the
exclusions below gave the same figures.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines hit
     - Branches hit
   * - ``rtl/`` as a whole
     - 4,264/4,293 (99.3%)
     - 5,921/5,989 (98.9%)
   * - ``cm_bank_decide.sv``
     - 532/532 (100.0%)
     - 1,182/1,202 (98.3%)
   * - ``cm_bank_event.sv``
     - 21/22 (95.5%)
     - 60/64 (93.8%)
   * - ``cm_bank_txn_table.sv``
     - 91/93 (97.8%)
     - 232/242 (95.9%)
   * - ``cm_fifo.sv``
     - 25/25 (100.0%)
     - 640/646 (99.1%)
   * - ``cm_locator_conflict.sv``
     - 103/105 (98.1%)
     - 38/39 (97.4%)
   * - ``cm_locator_lookup.sv``
     - 319/322 (99.1%)
     - 118/121 (97.5%)
   * - ``cm_locator_mshr.sv``
     - 87/90 (96.7%)
     - 48/50 (96.0%)
   * - ``cm_locator_parity.sv``
     - 57/63 (90.5%)
     - 17/20 (85.0%)
   * - ``cm_maint.sv``
     - 137/143 (95.8%)
     - 47/54 (87.0%)
   * - ``cm_maint_counters.sv``
     - 36/39 (92.3%)
     - 25/30 (83.3%)
   * - ``cm_maint_errors.sv``
     - 76/77 (98.7%)
     - 56/57 (98.2%)
   * - ``cm_mem_if_wb.sv``
     - 207/209 (99.0%)
     - 496/502 (98.8%)

Every other file of ``rtl/`` with a point is at 100% of its lines and branches (45 files). The
misses include the locator's parity hold waits for a victim of a miss register and for a
migration slot, the maintenance unit's reads of the error records and the clear of the event
counters. All 56 cover points were hit. ``full.axi_writes`` is reached only by
``random_small_stall_parity``, which runs ``regress_random_small`` with the options it had before
``+read_stalls`` on seed 12 alone (seed 11 misses the point since design review row P14) and itself
requires every point of the groups ``state``, ``transient``, ``full`` and ``reset``.

Lines left out of the count are listed in ``dv/coverage_exclusions.txt``, each with its reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lines
     - Reason
   * - ``cm_mesh.sv`` 73 to 109
     - constant functions of the router grid, evaluated only when the mesh is elaborated
   * - ``cm_hub_switch.sv`` 69 to 139
     - constant functions of the switch tables and masks, evaluated only when the switch is elaborated
   * - ``cm_locator_parity.sv`` 86 to 90
     - the line rebuilt for three banksets, which the two-bankset build never runs

An exclusion that names a line without a point fails the target, so a change that moves these
lines must move the exclusions too.

Instrumenting the small build costs CI about 10 minutes of CPU time. Measured with
``taskset -c 2-7`` on the shared machine (load average about 25), the build took 892 s of CPU
time against 626 s without coverage, both with an empty compiler cache. The 73 runs that both
forms share took 554 s against 413 s, because every run writes its data at the end and the
counters slow the model by about a third. The two runs added here took 81 s, the report 13 s, and
a mutant of the small build 118 s against about 107 s. With the 143 CPU minutes of the last 8-core
run of ``.ci/run``, CI then takes about 153 CPU minutes, which is about 90 minutes on 2 cores at
the rate of the last 2-core run. Neither figure has been measured with ``.ci/run`` itself.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants.tsv`` names one line of ``rtl/``,
its text, a faulty form of it and the test that must fail with the fault in. A row is applied to a
copy of ``rtl/`` by ``scripts/mutants_run.sh``, never to the RTL of the product, after the script
has checked that the line still holds the old text. The row's test is then built against the copy
and run on its first seed. A row is killed when the test fails, its cycle watchdog included. A
build error, a wall-clock time-out or a line that no longer holds its text is not a kill, and a row
whose test fails unmutated on that seed is reported as skipped. ``make mutants`` runs every row, and
``UNITS`` selects rows by their unit column. At most two survivors may be waived, each with its
reason in ``dv/mutants_waived.txt``.

Every row was run by ``make mutants`` in ``.ci/run`` on this release. Of the 62 rows, 60 were
killed, and rows 28 and 63 survived and are waived (Known Issues chapter, section Mutants).

The lines are drawn by ``scripts/mutants_draw.sh``, which picks a line of the given files with
``shuf`` and tries the operators of its fixed list in random order until one fits the line. The class of a row,
control or datapath, is given with the draw. Rows 53 to 64 add the class that a unit or shared
module lacked. Each was drawn from the files of that unit alone, and a draw was repeated when the
line belonged to the other class or when its text occurs twice in the file, so that the row can
be found again after the file changes.

Every unit of ``make synth`` and every shared module with logic has at least one row of each class
that applies to it.

.. list-table::
   :header-rows: 1
   :widths: 24 28 17 17 14

   * - Unit
     - Modules
     - Control rows
     - Datapath rows
     - Test
   * - ``hub_subbank``
     - ``cm_bank_subbank``
     - 53
     - 20, 21
     - ``bank``
   * - ``bank_yard``
     - ``cm_bank`` and the other ``cm_bank_*`` modules
     - 17, 18, 19, 45, 49
     - 22, 48
     - ``bank``
   * - ``hub_switch``
     - ``cm_hub_switch``
     - 24
     - 47
     - ``mesh``
   * - ``locator``
     - ``cm_locator`` and ``cm_locator_*``
     - 11, 12, 13, 39, 40, 41, 50
     - 14, 15, 16, 42, 44, 46
     - ``locator``, ``slots`` (42), ``maint_ops_small`` and ``maint_flush_small`` (39 to 41)
   * - ``migration``
     - ``cm_migration_engine``
     - 35, 36
     - 37, 38
     - ``migration``
   * - ``mem_if``
     - ``cm_mem_if`` and ``cm_mem_if_*``
     - 5, 6
     - 7, 8
     - ``mem_if``
   * - ``core_port``
     - ``cm_core_port`` and ``cm_core_port_*``
     - 28 (waived), 29, 43, 52
     - 30, 32
     - ``core_port``, ``states_small`` (28 to 30)
   * - ``edge_node``
     - ``cm_edge_node``
     - 23
     - 51
     - ``mesh``
   * - ``maint``
     - ``cm_maint`` and ``cm_maint_*``
     - 9, 33, 34
     - 10
     - ``maint``
   * - ``mesh_endpoint``
     - ``cm_mesh_endpoint``
     - 54
     - 26
     - ``mesh``
   * - ``router_*``
     - ``cm_router``, ``cm_mesh_vc_buffer``
     - 55
     - 27
     - ``mesh``
   * - shared
     - ``cm_fifo``
     - 56
     - 57
     - ``infra``
   * - shared
     - ``cm_credit_counter``
     - 1
     - 58
     - ``infra``
   * - shared
     - ``cm_rr_arbiter``
     - 2
     - none, it carries no data
     - ``infra``
   * - shared
     - ``cm_secded_*``
     - 59
     - 3
     - ``infra``
   * - shared
     - ``cm_coherence_engine``
     - 60
     - 61
     - ``bank``
   * - shared
     - ``cm_flit_select``
     - none, it only ORs the selected flits
     - 62
     - ``mesh``
   * - shared
     - ``cm_ram_*`` wrappers
     - 63 (waived)
     - 4
     - ``infra``, ``infra_macro`` (4)
   * - shared
     - ``cm_reset_sync``
     - 64
     - none, it carries no data
     - ``infra``

``cm_mesh_tx_check`` holds assertions only and has no row. A row of ``cm_bank_subbank`` counts for
both bank units, since a yard bank is one sub-bank. Row 53 is killed in the yard bank of the bank
testbench, which also holds a hub bank.

Rows 53 to 64 were each run once against their test on seed 1 (``make mutant.ID``). Eleven are
killed and row 63 survives and is waived (Known Issues chapter, section Mutants). Their front
ends, C++ compiles and runs took 493 s of CPU time in all with the compiler cache of the unmutated
builds, on a machine under a load average of about 16, so they add about that much to ``make
mutants`` in CI. Rows 54 and 55 of the mesh cost the most, about 110 s each.

Row 16 keeps the command port's preference for lookups once it is set, so that after the first
Allocate every Allocate waits for as long as lookups keep coming. The turn rule of the command
port (Architecture chapter, section Units) lets at most one lookup command go ahead of an
Allocate that holds its credits. In the locator testbench, the case ``directed_issue_under_stream``
sends a miss and then 16 requests that hit resident lines, at most three per bank queue and none
in the miss's own queue, so that the lookup forwards one request in every cycle while the Allocate
waits. The testbench counts the forwards that leave between the MEM_READ of the miss and its
Allocate. The Allocate is ready from the cycle of its MEM_READ, so besides the one lookup command
only the two entries of the request queue may go ahead of it, and the case fails above three.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Forwards ahead of the Allocate (of 16)
     - small
     - default
     - three
   * - unmutated, seed 1
     - 0
     - 0
     - 1
   * - unmutated, seed 2
     - 1
     - 0
     - 0
   * - row 16, seed 1
     - 14 (the run stops)
     - not reached before the stop
     - not reached before the stop

The other rows of the locator testbench (11 to 15, 44, 46 and 50) were run again against the
changed case and are all killed.

A fault in a unit that has a unit testbench is run there, because that build is the cheapest. Rows
28, 29 and 30 (core port adapter) and 39 to 41 (the locator's maintenance walk) are run in the
small build with a test that reaches the faulty logic within its first few thousand cycles. Rows 28
to 30 and 39 to 41 were also run against the unit testbench of the core port or of the locator and
survived there (row 28 is waived as equivalent). Row 32 (the near-answer wait taken as the AND of
the yard and hub waits) survives ``states_small``, ``migration_probe_race_small`` and ten other
small-build tests, because a departure fence seldom meets a probe with one near answer in. Its first
form only added spaces, because the draw ran before the script kept ``&`` literal, and was waived as
equivalent. The row now holds the fault that its operator names. It was first killed by
``migration_delayed_probe_small``, where an assertion of the adapter stops the run, at the cost
of a build of the small tests. The unit testbench of the core port now has a case in which a
fence meets a request with exactly one near answer owed, from the yard or from the hub, before
and after the other answer, and it kills the row with seeds 1 and 2, so the row runs there.

The edge node's second local port rewrote the statement of row 23 for two ejection buffers
(``eject_pop[vc]`` became ``eject_pop[port][vc]``), so the row names the rewritten statement with
the same fault, and it is killed by the mesh testbench as before.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Target
     - What it runs
   * - ``lint``
     - Verilator with ``-Wall`` and slang on every build of ``cm_l2_top`` in the section
       Configurations, and a check that the register header and the tables of the Registers
       chapter match ``cm_reg_pkg``. Every waiver carries its reason.
   * - ``test``
     - every unit testbench and every top-level test on fixed seeds, with backpressure, errors,
       reset under traffic and random initial state. It prints the target measurements and a
       pass and fail count.
   * - ``elab``
     - Yosys reads the whole design for each shipped build and fails on an unintended latch, a
       combinational loop, or an undriven or multiply driven net.
   * - ``coverage``
     - the small-build tests of ``dv/coverage.list`` with Verilator line coverage (section
       Coverage). It requires 90% of the lines and branches of ``rtl/`` and every sampled cover
       point, and every exclusion carries its reason.
   * - ``formal``
     - the SymbiYosys proofs of ``dv/formal`` (section Formal proofs). It prints one line per
       proof with its engine, depth or "unbounded", result and seconds, and fails if any proof
       fails, is undecided or cannot run. ``make formal-faults`` runs the proofs against their
       deliberate faults, and ``make formal-long`` the proofs too slow for CI (the migration proof
       to depth 18, the whole locator to depth 13 and its request bound), both outside CI.
   * - ``mutants``
     - the deliberate test bugs of ``dv/mutants.tsv`` (section Mutants), 62 one-line faults, 35 in
       control and 27 in datapath logic, each applied to a copy of the RTL and run against the test
       named in its row. A surviving fault gets a new test or is proved equivalent, and at most
       two are waived, each with its reason.
   * - ``regress``
     - the long random runs of ``dv/regress.list``, in the format of ``dv/tests.list``, and the
       full forms of the runs that CI shortens. It runs outside CI.
   * - ``flush-time``
     - the flush time of the default build with 256 lines per core, the figure of the README. It
       runs outside CI.
   * - ``model``
     - the Murphi models of the protocol under rumur. It runs outside CI.
   * - ``pnr``
     - the OpenROAD flow on the ASAP7 PDK for one unit of the build with 4 cores, 2 banksets and
       32 KiB banks. It fails unless every net is routed, the router leaves no DRC violation and
       no path has negative setup or hold slack at the slow and fast corners at 333 MHz. It runs
       outside CI.
   * - ``gates``
     - the synthesized netlist of the ``make pnr`` unit in one top-level test (``gates-test``) and
       through reset in Icarus from unknown registers (``gates-reset``), as described in the
       Implementation chapter, section Gate-level simulation. It runs outside CI.
   * - ``synth``
     - synthesis and timing of the default build. It runs outside CI.

A failing test stays in the suite and is recorded with a missed target or a missing feature in
the Known Issues chapter. Its row in ``dv/known_issues.txt`` reads ``test | pattern | reason``,
where the pattern is an extended regular expression for the failure that the row expects. The
result of a failed run records its failures in order: each ``ERROR`` line without its cycle and the
word ``ERROR``, or when there is none the simulator's first ``%Error`` or ``%Fatal`` line (a failed
RTL assertion), or else the message of ``scripts/sim.sh`` (a time-out, an exit status, no
``TEST PASSED`` line or a failed build). The summary of ``make test`` counts a failed run as a
known issue only when each of its failures matches the pattern of a row of its test. Any other
failure of a listed test, and a row whose pattern is empty or does not parse, fails the summary. A
listed run that passes is printed as such and does not fail it.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` runs ``make test coverage mutants`` in one make with one job per core (``nproc``), and
``make elab lint formal`` beside it in a second make with two jobs, because elaboration and lint
hold their job while they wait for a front-end slot. Builds, runs and mutants share the job server
of the first make, and every run waits only for its own build, so runs of one build start while
the others are still compiled. The runs named in ``LONG_TESTS`` of the Makefile start first,
longest first, so that no long run is left for the end. ``make coverage`` shares its runs with
``make test`` and adds only the merge and the report (section Coverage).

Tests with the same file list, top and build options share one build. CI builds ``tb_top`` in the
default and the small build and each unit testbench once, and lints and elaborates every build of
the build table. The model of ``tb_top`` is compiled at ``-O2`` (``OPT_FAST``). A unit testbench
and its mutants are compiled at ``-O0`` (``UNIT_OPT_FAST``), because their runs take seconds while
each mutant compiles much of the model again. The C++ of every build is compiled through ccache
when it is installed. CI starts with an empty cache, so the cache saves nothing on the first build
of a configuration. A mutant's build takes from the cache every file whose source and headers its
fault leaves unchanged. Every file includes the precompiled header of the whole model, so a fault
that changes a class header compiles the whole build again. A build that inlines modules holds the
faulty module in the root class, whose header a fault can change, as mutant 11 did in the locator's
testbench.

The runs below are listed in ``dv/regress.list`` and run in CI in another build.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ``make regress``
     - CI
   * - ``alias_three``
     - ``alias_small``
   * - ``random_three``, ``random_three_wide``
     - ``random_small``, ``random_small_wide`` (the same options)
   * - ``migration_delayed_probe_three``
     - ``migration_delayed_probe``, ``migration_delayed_probe_small``
   * - ``migration_random_three``, ``migration_random_quad``
     - ``migration_random_default``, ``migration_random_small``
   * - ``maint_flush``, ``maint_errors``, ``maintenance`` (default build)
     - ``maint_flush_small``, ``maint_errors_small``, ``maintenance_small``

A test added to either of the three-bankset or four-bankset builds goes to ``dv/regress.list``
with a form in the small build in ``dv/tests.list``.

Memory sets how many front ends run at once. A Verilator front end or lint of the default build
holds about 4.4 GB and Yosys elaboration of the default build about 8.5 GB, so each waits for a
front-end slot, one per 8 GiB of memory (``FRONT_END_SLOTS`` sets another count, and
``LOCK_DIR`` shares the slots between builds on one machine). A build keeps its make job while it
waits for a slot.

In a run of ``.ci/run`` on 2 cores with an empty compiler cache, which took 8,430 CPU seconds in
all, the builds of ``tb_top`` took 2,152, the builds of the 42 mutants 1,920, the runs of
``tb_top`` 1,086, the unit testbench builds 628 and the Verilator lint 600. Elaboration was not
timed in that run. The README gives the wall times, and the Known Issues chapter the CI time
target.

CI keeps every test of ``dv/tests.list``. A test whose full length would dominate the run time
runs a shorter form in CI, set by a plusarg whose default is the full length, and its full form is
listed in ``dv/regress.list`` (``make regress``). The checks and cover points of the shorter form
are those of the full one.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - In CI
     - Full form in ``dv/regress.list``
   * - ``maint_flush``
     - ``maint_flush_small``, seeds 1 and 2
     - ``maint_flush`` in the default build, seed 1, and ``maint_flush_long``, seed 2
   * - ``maint_flush_time``
     - 64 lines per core (``+flush_lines``)
     - ``maint_flush_time_long``, 256 lines per core
   * - ``probe_race``
     - 12 rounds (``+rounds``)
     - ``probe_race_long``, 24 rounds
   * - ``set_conflict``
     - 2 rounds, the first yard bank and the hub bank
     - ``set_conflict_long``, 4 rounds
   * - ``refill_conflict``
     - 6 rounds
     - ``refill_conflict_long``, 12 rounds
   * - ``migration_cancel_cases`` and ``_small``
     - delays of 0 to 44 cycles in steps of 4 (``+delay_step``)
     - ``migration_cancel_cases_long`` and ``_small_long``, steps of 2

The flush time of the default build is measured with 256 lines per core by ``make flush-time``,
which runs ``maint_flush_time_long`` and prints its two figures. A full flush of the default build
walks 36,864 ways in each locator, so every default-build test that flushes spends at least
37,000 cycles per flush. CI therefore runs ``maint_flush``, ``maint_errors`` and ``maintenance`` in
the small build only, whose flush walks 2,560 ways per locator, and keeps ``maint_flush_time`` and
``maint_reset`` in the default build for the figures of the README. These two remain the longest
runs of CI.

A top-level test decides a hang by the testbench's cycle watchdog: a request without a response
after 20,000 cycles, a maintenance operation or settling step past its own bound, or 2,000,000
cycles in all. The wall-clock limit of a run (``TEST_TIMEOUT``, 7,200 seconds) is only a backstop
far above the run time of every test on a two-core machine, and no list sets a limit of its own.
A run that reaches it fails at its next cycle, and a mutant that reaches it counts as not killed. A mutant is run
only when its test passes unmutated with the same seed, and is reported as skipped otherwise.

Random runs in CI last 4,000 cycles in the default build and 4,000 to 15,000 cycles in the
small build. Their long versions, and any further long runs, are listed in
``dv/regress.list``.

Simulation speed
~~~~~~~~~~~~~~~~

Every run of ``tb_top`` prints the number of cycles it simulated, reset and drain included, and
``scripts/sim.sh run`` adds the line ``speed N cycles in C s CPU (W s wall), R cycles/s`` to the
run's log and prints it with the result. The rate divides the testbench's cycle count by the CPU
time of the simulator, because the wall time follows the load of the machine. On the shared 8-core
machine, under a load average of 23 to 35, the CPU time of one binary varied by up to a third
between runs, so each comparison below ran the builds before and after at the same time. Before
is the build with ``-fno-inline`` at ``-O1`` and five time steps per cycle, after is the inlined
build at ``-O1`` with three. The ``-O2`` now used by ``scripts/sim.sh`` runs the small build a
further 1.31 times as fast and was not measured on the other builds.

.. list-table::
   :header-rows: 1
   :widths: 22 26 12 20 20

   * - Build
     - Target
     - Cycles
     - Before (cycles/s)
     - After (cycles/s)
   * - default
     - ``run.random_default.1``
     - 6,450
     - 138
     - 297
   * - 4 cores, 2 banksets
     - ``run.random_small.1``
     - 17,001
     - 409
     - 697
   * - 8 cores, 3 banksets
     - ``run.random_three.1``
     - 17,196
     - 185
     - not measured

The gain comes from the build options and leaves the RTL and every check as they were. The builds
no longer pass ``-fno-inline`` to Verilator, so the modules are inlined into one model class and
evaluated without a call per instance. The front end takes the same time and memory (327 s and
4.4 GB for the default build) and the C++ compile about the same CPU time, and a mutant still
recompiles only the few C++ files that its line changes.

The testbench also samples the ports at the clock edge, before the flops update, and its test
threads act at the falling edge, so a cycle takes three time steps instead of five. Verilator
copies the sampled value of every signal that a concurrent assertion reads (about 13,500 signals
in the default build) at the start of each time step, but the saving was only about 2% of the run
time. The logs of a run are unchanged apart from the new lines.

The options were chosen by the CPU time they cost in CI, where every configuration of ``tb_top``
is built once and each mutant of a top-level test rebuilds the small build through ccache. The
table gives the CPU seconds of the small build, each C++ compile without a hit in the compiler
cache. The first two runs were taken together, and the run at ``-O2`` together with a run of the
inlined ``-O1`` binary that took 26.5 s, so ``-O2`` runs 1.31 times as fast for a compile that
costs 24% more. For the four configurations that is about 16 CPU minutes more when nothing is
cached, against a quarter less CPU time in every run of ``tb_top``. The mutant rebuild is the
front end and the C++ files that one mutant of the core port changes, with the cache filled by
the unmutated build.

.. list-table::
   :header-rows: 1
   :widths: 28 16 18 18 20

   * - Verilator and C++ options
     - Front end
     - C++ compile
     - Mutant rebuild
     - ``run.random_small.1``
   * - ``-fno-inline``, ``-O1`` (before)
     - 131
     - 765
     - not measured
     - 40.7
   * - inlined, ``-O1``
     - 131
     - 759
     - 185
     - 24.4
   * - inlined, ``-O2`` (after)
     - 131
     - 938
     - not measured
     - 20.2
