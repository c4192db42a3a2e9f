Protocol models
===============

The coherence protocol and the two pipelines that read and later write its state are checked
with two Murphi models. The message model follows every message between the cores, the core port
adapters, the banks, the locator, the migration engine, the maintenance unit and memory, and
treats any message that a state does not expect as an error. The pipeline model follows the bank
tag path and the locator lookup cycle by cycle, as the RTL builds them. Both run under
``make -C model model``. Rumur generates a C verifier for each run, which is compiled with
``-O2 -mcx16`` in the folder given by ``BUILD_DIR``, outside the source tree.

Every run is a make target of its own, which generates, compiles and checks its verifier in one
job. The Makefile runs two jobs unless ``-j`` is given, and two locks in ``BUILD_DIR`` let only one
compilation and one check run at a time, so one run compiles while the one before it checks. A
check that reaches ``TIME_LIMIT`` (300 s) or ``MEMORY_LIMIT_MB`` (4096 MB of address space) is
undecided and fails its run, as does a cover that is never hit. Both limits are set with
``ulimit`` in the shell of the check. The time limit is a soft limit on processor time, so a check
that reaches it ends on SIGXCPU (exit status 152), and a wall-clock limit of ``WALL_FACTOR``
(3) times ``TIME_LIMIT`` stops a check that hangs. On a machine loaded past three checks per
processor, ``WALL_FACTOR`` must be raised, or a check that stays within its processor time fails
on the wall clock. The coherence run made with ``MEMORY_LIMIT_MB=64`` stops
with rumur's out of memory message after about 390,000 states and fails. Runs are not repeated
while their generated source is unchanged. A passing run prints its states, its rules fired, the
wall-clock time of its check and the processor time of its check, which GNU time measures
(``CHECK_TIME``).

Message model
-------------

The message model (``model/cm_message.m``) has three cores and one bankset with two banks, the
yard bank of core 0 and the hub bank. Cores 1 and 2 have yard banks in the design, but no line of
the model is ever placed there. Their near probes therefore go to the hub only, and their yard
answer is taken as a Miss. Lines map to one set, with one way per bank, one MSHR, one fill buffer
per bank, two command credits per bank and a write-back buffer share of two entries.

A miss fills the line's bank in the model's static table (the yard of core 0 for line 1 when
``LINE1_IN_YARD`` is set, the hub otherwise). With ``FILL_ANY_BANK`` the locator may choose either
bank at each miss, which covers both placement policies. Local placement fills core 0's misses
into the model's yard. A line that local placement puts into the yard of core 1 is near for core 1
and far for the other cores. The model gives core 1 each of the two positions in turn: a fill into
the hub is near for it, and a fill into the yard of core 0 is far. Every migration destination is
the yard of core 0 or the hub.

.. list-table:: Units in the message model
   :header-rows: 1

   * - unit
     - modeled behavior
   * - L1 (per core and line)
     - MESI, loads and stores, ReadShared and ReadUnique from I, Upgrade and Evict from S, Evict
       from E, silent E to M, WriteBack from M. A snoop is answered from the state held when the
       L1 takes it. WriteBack data is kept until the WriteBack retires and is given out at most
       once, to the Pull or to one snoop answer. A ReadUnique or Upgrade that completes below M
       leaves the store undone, and the core may ask again. With ``CORE_WAITS`` a WriteBack waits
       on the request channel until the adapter accepts it, and a snoop that the adapter delivers
       waits at the core until the L1 takes it.
   * - core port adapter
     - near probe to the yard (core 0) and the hub in one step, OP_REQ_FAR after two Miss answers
       and after each Retry, Pull, the reorder buffer in request order, the snoop and response
       table including OP_INV_ORDERED, probe fence answers
   * - bank
     - tag and directory per way (MESI state, sharer vector, dirty bit), near probes and forwarded
       requests, transaction per line with waiters, coherence engine (Downgrade, Invalidate,
       answers with keep), Pull and WriteBack data, fill buffers matched by fill id, fill data
       sent to the requester as soon as the Allocate and the data are both in, install once the
       victim has left, victim choice and eviction with probe fences, Lock, LockVictim and its Nack, Install, Release, Unlock, tag
       parity error and parity eviction (write-back of a dirty line only), OP_MAINT_WAY
       (Downgrade of an owner for a clean, lock, fence and Invalidate for an invalidation,
       write-back)
   * - locator
     - copy of both banks' tags, MSHRs, the fill bank and the granted state of a miss, per-line
       FIFO conflict queue holding requests and the maintenance operation, transient states (miss, victim eviction, parity eviction,
       maintenance, migration), one pending victim choice per bank and set, fill, command and
       write-back credits, stale WriteBack and Evict answers, migration start lookup
   * - migration engine
     - one slot, or two in the slots run, with two line buffers each. Candidates are hints: the
       engine may take one at any time, for any line, bank and way, or never. The locator
       refuses a start when the line is not resident in the named way, is transient or has
       queued requests. Lock, LockVictim, both Nacks, probe fence, commit with Install and
       Install or Release (a hub spill when the destination is the hub and its way holds a line),
       cancellation by a demand request, a reported victim, a parity error and a maintenance
       operation, Unlock
   * - maintenance unit
     - one operation at a time, a clean or an invalidation of any line (clean and invalidate is
       the invalidation), OP_MAINT_REQ, OP_MAINT_DONE
   * - memory interface
     - memory, write-back buffer with read-after-write service, credit return when data leaves
       the buffer and at once when a write-back replaces buffered data, FillSent at the send of
       the fill data

A data value is abstracted to one bit that tells whether the copy equals the last value written
to its line. A store clears the bit in every other copy, wherever it is stored or travelling.
This is the same as a value counter of unbounded range, without wrap-around aliasing. A core that
is granted M makes its store in the same step.

Messages are delayed arbitrarily and are delivered in any order, except where the fabric keeps
order for one source, destination and class. The model keeps that order for the command queue
from the locator to each bank, for the response class from a bank to an adapter for one line (so
that OP_INV_ORDERED stays behind the bank's earlier answers), and for a bank's OP_VICTIM,
OP_VICTIM_DONE and OP_PARITY_ERR to the locator. A fill is sent as one response, without its two
beats. The following are taken in the step that sends them, because their delay only postpones the end of a transaction that blocks its
line: Miss answers, snoop answers, WriteBack data, probe fences and their answers, the locator's
stale answers, the answers to Lock and LockVictim, memory writes with their acknowledgment, the
end of a parity eviction or maintenance operation (OP_CMD_DONE and OP_MAINT_DONE) and credit
returns. The locator sends Lock and LockVictim in separate steps, so another slot's commands can
come between them.

Properties
~~~~~~~~~~

.. list-table:: Properties of the message model
   :header-rows: 1

   * - property
     - check
   * - ownership
     - invariant: at most one L1 in E or M per line, and no other valid copy beside it
   * - data
     - every RSP_DATA carries the last written value when the bank sends it, and every valid L1
       copy holds it (invariant)
   * - one L2 copy
     - invariant: at most one valid L2 copy per line, counting unlocked and victim ways, fill
       allocations and the engine's line buffers (a way locked by a migration is not a copy); a
       line that the locator shows resident, not transient and with no victim choice pending in
       its bank has exactly one. Both hold in the middle of a swap.
   * - inclusion
     - invariant: every valid L1 copy has its sharer bit set in the one L2 copy. From the Allocate
       until the install the fill buffer entry is that copy, and its requester counts as its only
       sharer.
   * - maintenance
     - assertion: when a clean or an invalidation ends at the bank, memory or the write-back
       buffer holds the last written value, and an OP_MAINT_WAY that does not find its line
       unlocked is answered only on a way in tag parity error. When the maintenance unit raises
       DONE, memory itself holds the last value of the operation's line unless the line was
       written after the locator finished the operation. The unit marks the write-back buffer
       entries that are valid when the locator answers and raises DONE once each marked entry
       has reached memory.
   * - parity eviction
     - assertion: when a parity eviction ends, memory or the write-back buffer holds the last
       written value of its line
   * - expected messages
     - an assertion in every handler (for example two near hits, a Pull after the WriteBack data
       went to a snoop, an Allocate for a busy fill buffer, a write-back buffer overflow, a credit
       returned twice)
   * - progress
     - rumur's deadlock check (no rule enabled outside an idle system) and two liveness properties:
       from every state every request can complete, and the locator, the engine, the maintenance
       unit and every way can return to idle
   * - coverage
     - a cover statement for each race the run is meant to reach, which fails the run if never hit

Runs
~~~~

The full state space of three cores with two lines does not finish within five minutes, so the
message model runs in fourteen configurations. Each bounds the total number of core requests
(retries of a Retry or a below-M grant are not counted), the migrations and the maintenance
operations, or restricts the last core, and each keeps the covers that it must reach.

.. list-table:: Message model runs
   :header-rows: 1

   * - run
     - lines and placement
     - limits
     - covers kept
     - states
     - rules fired
     - check time
   * - coherence
     - one line, a miss fills either bank
     - no migration, no parity error, unbounded requests, core waits
     - miss, forward, channel
     - 2,266,125
     - 7,859,165
     - 551 s
   * - lines
     - two lines, one static in each bank
     - three requests, cores 0 and 1 with two open requests
     - miss, lines
     - 876,561
     - 3,134,934
     - 156 s
   * - evictions
     - two lines, a miss fills either bank
     - three requests, cores 1 and 2 with one open request
     - miss, departure, buffer, forward, overlap
     - 2,753,649
     - 9,421,043
     - 771 s
   * - displaced
     - two lines, line 0 starts in the yard outside its static bank, line 1 absent
     - one parity error, three requests, core 2 reads only
     - miss, departure
     - 2,255,135
     - 8,459,518
     - 441 s
   * - parity
     - one line, static in the hub
     - one parity error, four requests, core 2 reads only, core waits
     - miss, departure, parity, channel
     - 1,422,183
     - 5,727,454
     - 212 s
   * - migration
     - one line
     - one migration, three requests, core 2 reads only
     - miss, migration, nack, move, unlock
     - 337,318
     - 1,099,778
     - 37 s
   * - swap
     - two lines resident at start, one in each bank
     - one migration, two requests, core 2 reads only
     - migration, spill, busy
     - 143,596
     - 407,000
     - 20 s
   * - victim
     - two lines static in the hub, line 0 resident at start
     - one migration, two requests, core 2 reads only
     - miss, victim
     - 515,124
     - 1,752,814
     - 169 s
   * - slots
     - two lines resident at start, one in each bank
     - two migration slots, two migrations, one request, core 2 reads only
     - migration, slots
     - 138,273
     - 394,387
     - 20 s
   * - maint
     - one line, starts in the yard outside its static bank
     - one maintenance operation, three requests, no migration
     - maint, departure
     - 161,939
     - 518,317
     - 17 s
   * - cancel
     - one line
     - one migration, one maintenance operation, two requests, core 2 reads only
     - migration, cancel
     - 348,997
     - 1,216,809
     - 39 s
   * - maint_victim
     - two lines static in the hub, line 0 resident at start
     - one maintenance operation, two requests, no migration
     - miss, maint, drain
     - 446,109
     - 1,501,231
     - 129 s
   * - repair
     - one line
     - one tag fault on a valid line or an empty way, three requests, no migration, core 2 reads
       only
     - miss, repair
     - 204,354
     - 685,439
     - 33 s
   * - repair_move
     - one line
     - one tag fault on an empty way only, one migration, two requests, core 2 reads only
     - migration, repair
     - 197,622
     - 703,818
     - 60 s

The rows of coherence, displaced, parity, repair and repair_move were measured with the present
parity eviction rule (section Parity eviction write-back), each through its own target
(``make -C model BUILD_DIR=DIR DIR/message_RUN.pass``), in two invocations of make that ran at
once with the compile lock left empty, at a load average of 15 to 24 on 8 processors. Their
checks took 247 s (coherence), 340 s (displaced), 159 s (parity), 19 s (repair) and 24 s
(repair_move) of processor time. The displaced run was made with
``TIME_LIMIT=900 WALL_FACTOR=4``. Its 340 s are past the limit of 300 s, so it needs more than the
five minutes of a run and must be cut down, as must the evictions run. The rows of evictions, victim and
maint_victim were measured after the early write-back credit of design review row R20, all but
the victim run with ``TIME_LIMIT=900 WALL_FACTOR=4`` (section Findings). Every other row was
measured before that change, compiled with ``-O2 -mcx16``, in one
``make -k -j2 -C model WALL_FACTOR=8 COMPILE_LOCK= model`` that also made eleven counterexample
runs (section Findings). It ran on a machine shared with other builds at a load
average of 15 to 19 on 8 processors and took 56 minutes. With the compile lock left empty, two
verifiers could compile at once, while the checks still ran one at a time. The check times in the
table are wall-clock times under load. The Makefile did not yet report processor time in that
invocation, so the processor times of those checks were not recorded. A check that reaches the limit
of 300 s of processor time fails its run, and none of them did. The evictions run after the change
of row R20 reaches it and needs ``TIME_LIMIT=900``. The maint run allows one maintenance
operation. The migration run was cut from four to three requests, because with four it had not
finished its liveness check after 900 s in an earlier run compiled with ``-O0``.

A tag fault on an empty way (``EMPTY_FAULTS``) strikes any empty way that is neither locked nor
busy, at any step, and the bank then reports it. The repair_move run allows no
fault on a valid line (``VALID_FAULTS`` = false), because with one the run breaks the invariant
that every cached copy has its sharer bit set. In that trace the hub's E grant to core 1 is still
queued when the line moves to the yard and is evicted there for a tag fault, and the
OP_INV_ORDERED from the yard reaches core 1 first. This was found while the run was set up and
was not followed further (see the Known Issues chapter).

Every migration step is reached at three cores and two banks (the yard of core 0 and the hub) in
the run and by the cover listed below. A cover that a run keeps fails the run if it is never hit.

.. list-table:: Migration steps in the message model runs
   :header-rows: 1

   * - step
     - run
     - cover
   * - start refused by the locator
     - migration
     - ``migration: locator refuses a start``
   * - Lock answered with Nack
     - migration
     - ``nack: Lock answers Nack``
   * - probe fence after both locks
     - migration
     - ``migration: fence waits for a near probe``
   * - commit with Install and Release (move into an empty way)
     - migration
     - ``move: move into an empty way``
   * - commit with two Installs, the hub line spilling to the source way
     - swap
     - ``spill: a hub line spills to the yard slot``
   * - LockVictim answered with Nack (FIX_VICTIM_NACK)
     - swap (way busy), slots (way locked by the other slot)
     - ``busy: LockVictim finds the only way busy``, ``slots: LockVictim answers Nack``
   * - cancellation by a demand request
     - migration
     - ``migration: demand request cancels a migration``
   * - Unlock of both lines after a cancellation
     - migration
     - ``unlock: a cancelled migration unlocks both lines``
   * - cancellation by a fill victim report
     - victim
     - ``victim: fill victim cancels a migration``
   * - cancellation by a maintenance operation
     - cancel
     - ``cancel: maintenance cancels a migration``
   * - operation by way sent to a way whose Install, Release or Unlock is not yet answered
     - cancel
     - ``cancel: maintenance follows an unanswered migration command``

The bank's answers reach the locator at once in the message model. The model therefore checks the
matching rule of OP_CMD_DONE by assertion at the bank: a maintenance operation or a parity
eviction never answers from a way for which a migration slot still waits for its own answer. The
cancel run was made again with this check and cover through its own Makefile target (285,222
states, 59 s). No run allows both a migration and a parity error on a valid line, so the check at
the end of a parity eviction is not reached. The same check at the end of a parity repair runs in
every repair of the repair_move run, which allows a migration.

Pipeline model
--------------

The pipeline model (``model/cm_pipeline.m``) advances one rule per clock cycle. Arrivals, the end
of a transaction, victim reports, VictimDone, MSHR releases, a held command port and the
arbiter's choice are inputs of that rule, so every input sequence is explored. It holds two
independent units, selected by a constant and run separately.

The bank tag path has a near-probe queue and a command queue of two entries, a transaction table
of two entries, an issue stage that reads the tag and directory macros, a decision stage and a
data stage that writes the directory two cycles after the read. The arbiter issues a ready table
entry first and otherwise the head of a queue that is not blocked, taking turns, and a request
pushed in the same cycle can issue at once. A queue entry stays until the decision stage accepts
it. The decision stage reads the table as written by the decisions before it. A request whose
line has a table entry waits behind the youngest one, and a request that opens a transaction takes
an entry. When the table has no room (no free entry for a near probe, fewer than two for a
command, because the last entry is kept for near probes), the decision rejects the request, its
queue rewinds to it and stays blocked until an entry is released, and a request that issued from
the same queue in the same cycle is dropped. A younger request in the decision stage takes the
directory value of the two older requests still to write it, by the same-set bypass. The
directory is a per-line version number, and a reference copy updated in decision order checks
every read.

The locator lookup reads the table RAM in the issue stage, compares in the next stage and acts
(allocates the MSHR, parks the request or sends it on) in the third. It never reads in a cycle
with a table write. A table write in the compare cycle is bypassed into the compare. A compare
stage held behind a busy command port reads its set again in every cycle without a write. The
table is written only at a victim report, which writes the new line into its way (hidden behind
its MSHR until the MSHR is freed) and makes the victim transient until VictimDone. Three lines
share two banks, so a fill evicts a line. The compare stage treats a line as transient when an
MSHR names it, when it is the victim of an MSHR, when a victim report of this cycle names it,
and when the act stage is allocating an MSHR for it. Each decision is checked against a reference
lookup on the architectural state after this cycle's write: a forward must name a bank that holds
the line, with no MSHR for it and not as a victim, and a miss must find neither an MSHR, nor a
miss ahead, nor the line in the table, nor a victim eviction of the line.

Migration starts enter the lookup like requests, in any cycle and in any number. A LockVictim
report names a resident line
that is not migrating, and that line, like the line of a taken start, stays migrating until a
migration end, which is an input. At a migration end every bank whose line was migrating waits
for the answer to its Install, Release or Unlock, whether the migration committed or was
cancelled, and that answer is a further input. A request for a migrating line waits in the conflict queue. The
compare stage refuses the start when the line is not in the table, is transient or migrating, is
named by a victim report of this cycle, or is the line of a miss or a taken start one stage ahead.
The act stage refuses it when requests for the line are queued, when a victim report of this
cycle, of a fill or of a LockVictim, names the line, or when the line's bank still waits for such
an answer. A taken start is checked against the
architectural state after this cycle: the line must be resident, without an MSHR, not a victim,
not migrating, not named by a report of this cycle and not in a bank that waits for an answer.

.. list-table:: Pipeline model runs
   :header-rows: 1

   * - run
     - sizes
     - checks
     - states
     - rules fired
     - check time
     - processor time
   * - bank
     - two lines in one set, three request ids, two queues of two entries, table of two entries
     - directory read equals the reference, no request lost or duplicated, every request completes
     - 131,697
     - 959,202
     - 28 s
     - 17 s
   * - locator
     - three lines, two banks, two MSHRs, migration starts in any number, at most three lookups
       in flight or queued
     - decision and start safe against the reference, at most one MSHR per line, every lookup
       completes
     - 262,702
     - 3,862,858
     - 132 s
     - 62 s

Both rows were made through their own Makefile targets (``make -C model pipeline`` in a build
folder of its own) at a load average of about 19 on 8 processors, and every cover of each unit was
hit. The locator run uses about a fifth of its limit of 300 s of processor time. The invocation
that measured the message model runs made both runs again with the same counts of states and rules
fired (locator 111 s and bank 39 s of wall-clock time).

Size of the locator run
~~~~~~~~~~~~~~~~~~~~~~~

The locator run first allowed one migration start and had 1,411,435 states. It passed once at a
load average of about 10 and reached its time limit at higher loads. Made again through its own
target before the changes below, at a load average of 8 to 14, it stopped on the limit of 300 s
of processor time after 1,340,000 states and 20,931,484 rules fired. Most of the processor time
went into the guard of the clock rule, which is evaluated for each of its 224 input combinations
in every state, and into rumur's final liveness pass, which expands again every state from which
the search tree does not already show every lookup completed. In the present run that pass takes
about half of the check. Four changes cut the run down, and none of them removes a behavior.

* Fields that a stage does not read are left undefined. The act stage keeps its decision, the
  line of a miss, a queued lookup or a start, and the bank of a start. A compare stage held in a
  cycle with a table write drops its table data, which it reads again in the next cycle.
* An arrival is offered only in a cycle whose read stage takes it, because one that is not taken
  leads to the same state as no arrival. The guard tests the inputs before it reads the state.
* The MSHR file is kept sorted, valid entries first and then by line. No other state names an
  MSHR by its index, so states that differ only in the order of their MSHRs behave alike.
* Migration starts are not counted. Any number may enter, each as one of the three lookups in
  flight or queued, so the run now also holds two or more starts. Every state is no longer held
  twice, once before and once after the one start.

The first two changes were also checked apart from the others, with verifiers generated and
compiled by hand with the flags of the Makefile. With the idle fields undefined the run had 865,003
states, and the guard on arrivals left that count unchanged while it cut the rules fired from
11,754,154 to 10,589,086. The counts with all four changes are those of the table.

The properties are the same before and after: the assertions that check every forward, miss and
taken start against the reference lookup, the invariant that a line has at most one MSHR, the
liveness property that every lookup can complete, rumur's deadlock check, and the eight covers of
the locator (a start taken, a start meeting a LockVictim report in the compare stage and in the
act stage, a start meeting a fill victim report and a way that waits for an answer, a lookup
meeting the victim report of its line and a miss one stage ahead, and a held compare stage that
misses a read in a write cycle). Every cover was hit in the earlier passing run and in the
present one.

Pipeline model and RTL
~~~~~~~~~~~~~~~~~~~~~~

The pipeline model was compared rule by rule with the bank (``cm_bank_issue``, ``cm_bank_queue``,
``cm_bank_decide``, ``cm_bank_txn_table``, ``cm_bank_tag_path``, ``cm_bank_subbank``) and the
locator (``cm_locator_lookup``, ``cm_locator_table``, ``cm_locator_mshr``, ``cm_locator_conflict``,
``cm_locator``) as read from the RTL. The model first had the bank check a full table at the
arbiter and the locator write its table at VictimDone and MSHR release. It now follows the RTL
where the RTL is right.

.. list-table:: Bank and locator pipeline, model against RTL
   :header-rows: 1

   * - rule
     - first model
     - RTL
     - decision
   * - table-full check in the bank
     - at the arbiter, counting a transaction opening and a waiter parking in the tag stage
     - in the decision stage, the only place that allocates or releases entries, so the count is
       exact; reject, rewind to the committed head, block the queue until a release
     - RTL is right, model changed to the RTL's rule
   * - request behind a rejected one
     - no rejection
     - the pass that issued from the same queue behind it is dropped
     - RTL is right, new rule FIX_DROP_BEHIND
   * - last entry kept for near probes
     - not modeled
     - a near probe needs one free entry, a command two
     - model changed; the fence that needs it is in the message model only
   * - waiter order
     - one table entry for waiters, open transactions outside the table
     - every open transaction holds an entry, and a waiter waits on the youngest entry of its line
     - model changed to the RTL's rule
   * - same-set directory bypass
     - from the data and write stages
     - from the write in progress and from the write a cycle ago, the younger first
     - same rule
   * - tag bypass
     - not modeled
     - from the data stage only, because a tag write stops issue for a cycle
     - same effect as the directory bypass, not modeled separately
   * - an Allocate that finds no victim way
     - (message model) set aside in its fill buffer entry
     - set aside in the transaction table (ENTRY_PARK), chosen again when an entry is released or
       a lock in the set ends
     - model is right, and the RTL was changed to its rule
   * - locator table writes
     - VictimDone clears the victim, the MSHR release writes the new line
     - the victim report writes the new line behind its MSHR; the victim stays transient until
       VictimDone; a parity eviction clears its way
     - RTL is right, pipeline model and the Protocol chapter (section Fill and eviction) changed;
       the message model still writes at the MSHR release
   * - table write in the read cycle
     - read before the write, bypassed into the compare stage
     - no read in a write cycle
     - same effect, model changed
   * - table write in the compare cycle
     - bypassed into the compare
     - bypassed per entry in ``cm_locator_table``
     - same rule
   * - held compare stage
     - not modeled
     - reads its set again in every cycle without a table write
     - model changed to the RTL's rule
   * - victim report of this cycle
     - not modeled
     - the compare stage treats its victim line as transient
     - RTL is right, new rule FIX_VICTIM_EVENT
   * - miss one stage ahead
     - any miss decision in the act stage
     - an allocation in the act stage; a miss that does not allocate goes to the conflict queue,
       and a lookup behind it joins that queue
     - both hold; the model keeps the wider check
   * - parity report of a transient line
     - (message model) held until no MSHR names the way
     - held in ``cm_locator_parity`` until no MSHR names the way
     - model is right, and the RTL was changed to its rule
   * - LockVictim that finds no way to choose
     - (message model) answered with OP_NACK
     - answered with OP_NACK in ``cm_bank_decide`` when no way is a candidate
     - same rule
   * - conflict queue wake-up
     - level: the line's MSHR and victim state
     - end of the wait by level or by the event of this cycle
     - same effect

Without the read-cycle stall and the compare-cycle bypass, the locator run still holds (43,657
and 28,209 states), because every table write comes with a transient state that already covers
the old and the new line from the write cycle on. They stay in the RTL and in the model, and have
no counterexample run.

What the models leave out
-------------------------

* Only yard 0 and the hub hold lines, with one way each and lines in one set. Victims are not
  chosen by pseudo-LRU, and a victim choice with more than one free way is not explored. A hub
  spill therefore always takes the hub's only way, and the sticky shared bit and the migration
  counter are not modeled.
* The message model's locator writes a new line into its table when the MSHR is freed, where the
  RTL and the pipeline model write it at the victim report, hidden behind the MSHR. Both keep the
  line transient until the MSHR is freed.
* One MSHR and one fill buffer per bank. A second MSHR would allow a fill victim that is itself a
  line whose MSHR has not yet been freed. The message model does not check this case; the
  pipeline model does, for the locator lookup only.
* Two migration slots only in the slots run, with two migrations and one core request. Two slots
  in the same direction and four slots are not explored. With one way per bank, two slots can lock
  every way of a set, which is how run victim_nack deadlocks. In the design at most four migration
  locks and eight open transactions share a set of sixteen ways, so a set runs out of ways for a
  LockVictim only when tag parity errors hold at least four of its other ways.
* Request counts are bounded per run as listed above, and core 2 only reads in the runs with
  parity errors or migration. Longer sequences are covered only by the unbounded one-line run.
* Poison and ECC are not modeled. A write-back carries the value held in the way or returned by
  an L1, whatever its check bits say, so the data check treats a later read of the line as correct,
  as a poisoned read is for the protocol. A fill poisoned by an AXI read error is not modeled. Only
  the replaced rule of the parity eviction writes poison (section Parity eviction write-back).
* Maintenance by way and the full flush, and a maintenance operation on a way in parity error
  beyond its no-effect answer, are not modeled. The bank takes an OP_MAINT_WAY at the head of its
  command queue once the way has no open transaction and no allocation for the line, where the RTL
  parks it in the transaction table, so commands behind it wait in the model.
* The request channel is modeled for WriteBack only, and only in the runs with ``CORE_WAITS``. A
  waiting WriteBack does not hold back the core's later requests for other lines, so the channel
  is not first in, first out in the model. Every other request enters the adapter in the step
  that the L1 sends it.
* ``FILL_ANY_BANK`` and ``CORE_WAITS`` are set only in the runs listed above. With both, the
  evictions run took 3,086,445 states and 264 s in a trial run, too near the limit, so it runs
  without the core waits. The other runs fill the static bank and have no core waits.
* Correctable errors, reset, the mesh credits of request flows and the AXI write tracking until
  the B response (a write and its B response are one step) are not modeled.
* The mesh is represented only by the order that it keeps for one source, destination and class.
  Routers, links, local ports, the edge node's injection of the request class through one local
  port and of the snoop and response classes through the other, and the router's choice of
  ejection port by source parity are not modeled, and no run covers them. Each class of a node
  keeps one path through the fabric, so the split gives exactly the order that the model
  assumes. The model assumes no order between classes or between sources, so no run had to
  change when the edge routers gained their second local port.
* In the pipeline model, the output queue room and the tag-write stall of the bank's issue stage,
  migration commits and parity clears in the locator table, and the conflict queue's credit rule
  are not modeled. The near-probe reservation is modeled but nothing in the pipeline model needs
  it; the fence that does is in the message model.

Findings
--------

Each fix below is switched by a constant in the model. ``make -C model counterexamples`` runs every
replaced rule in the configuration named and fails unless the checker reports the violation shown.

.. list-table:: Replaced rules and their counterexamples
   :header-rows: 1

   * - rule replaced
     - run
     - violation found
   * - a fill id returns with its MSHR
     - fill_id
     - a new Allocate meets the fill buffer whose earlier allocation still waits for its data (assertion)
   * - no probe fence on a victim eviction
     - victim_fence
     - a delayed near probe hits the refilled line and answers a request a second time (assertion)
   * - no probe fence on a parity eviction
     - parity_fence
     - a delayed near probe hits the line refilled in the hub and answers a request a second time (assertion)
   * - parity Invalidate sent in the snoop class
     - inv_ordered
     - the Invalidate overtakes the M grant of a ReadUnique and is answered without data, and the
       parity eviction ends while memory lacks the store made with that grant (assertion)
   * - write-back credit returned with the report of a clean victim that an L1 holds in E or M
     - wb_credit
     - the owner returns dirty data, and the VictimDone reports a write-back whose credit has
       already returned (assertion)
   * - no probe fence on a migration
     - migration_fence
     - the delayed yard probe hits the moved line and answers the request a second time (assertion)
   * - no Release on a move into an empty way
     - release
     - the source way stays locked and a later fill into it never finds a victim (deadlock)
   * - a victim choice waits at the head of the command queue
     - park
     - the Allocate waits for the way that the Release behind it would free (deadlock)
   * - WriteBack data still returned after a Pull
     - pulled_data
     - the parity eviction takes the pulled data as dirty, writes it over a newer store, and memory
       lacks the last write (assertion)
   * - parity error taken before the locator copy is settled
     - parity_wait
     - the locator copy shows the way empty when the error arrives (assertion)
   * - no write-back credit kept for parity evictions
     - wb_reserve
     - with a write-back share of one credit, a parity eviction waits for the credit held by a
       fill that waits for the way the parity error locked (deadlock)
   * - a LockVictim with no way to choose waits (FIX_VICTIM_NACK)
     - victim_nack
     - two slots lock each other's line, and each LockVictim waits for the way the other holds
       (deadlock)
   * - a maintenance invalidation leaves its way unlocked (FIX_MAINT_LOCK)
     - maint_lock
     - a near probe waits behind the invalidation while its fence waits for the probe (deadlock)
   * - no probe fence on a maintenance invalidation (FIX_MAINT_FENCE)
     - maint_fence
     - a delayed hub probe hits the line refilled after the invalidation and answers an Evict a
       second time (assertion)
   * - a clean does not downgrade an E or M owner (FIX_MAINT_OWNER)
     - maint_owner
     - the clean ends while memory lacks the owner's store (assertion)
   * - OP_MAINT_WAY sent while a victim choice is pending (FIX_MAINT_WAIT)
     - maint_wait
     - the Allocate locks the line's way as its victim, and the OP_MAINT_WAY behind it finds the
       line gone from the way and would end before the victim is written back (assertion)
   * - DONE raised when the locator answers, without waiting for the write-back buffer to drain
       (FIX_MAINT_DRAIN)
     - maint_drain
     - the clean ends while its write-back, or the victim write-back of its line, is still in
       the buffer and memory lacks the value (assertion)
   * - no same-set directory bypass
     - dir_bypass
     - the decision stage reads a stale directory state (assertion)
   * - the request behind a rejected one is not dropped (FIX_DROP_BEHIND)
     - drop_behind
     - it is accepted, and its commit pops the rejected request from the queue (assertion)
   * - no check of a miss one stage ahead
     - mshr_ahead
     - a lookup misses the miss ahead of it and allocates a second MSHR (assertion)
   * - no check of the victim report of this cycle (FIX_VICTIM_EVENT)
     - victim_event
     - a lookup of the victim line misses while its eviction is still running (assertion)
   * - a migration start checks only the state before this cycle's victim report
       (FIX_START_VICTIM)
     - start_victim
     - the act stage takes the start of a line that a LockVictim report of the same cycle names
       (assertion)
   * - a migration start is taken on a way that still waits for the answer of an ending
       migration (FIX_START_ANSWER)
     - start_answer
     - a LockVictim report marks a line migrating, the migration ends, and the act stage takes a
       start of that line before its bank has answered (assertion)
   * - a parity report for a way that the locator holds empty is dropped (FIX_PARITY_REPAIR)
     - parity_repair
     - the way stays in error, and a fill of its set waits for a victim way forever (deadlock)
   * - a sharer Invalidate waits behind the core's own unanswered ReadUnique (FIX_SHARER_UNIQUE)
     - sharer_unique
     - the adapter of a core in S holds the Invalidate of another core's request until its own
       ReadUnique is answered, and the bank serves that ReadUnique only after the Invalidate is
       answered (deadlock)
   * - the L1 answers every snoop from its WriteBack data, and only the adapter strips a second
       answer (FIX_GIVE_ONCE)
     - give_once
     - a WriteBack still on the request channel gives its data to two snoops, the second time
       after another core's store, and the parity eviction writes the stale data (assertion)
   * - a parity eviction writes the line back in every case, poisoned unless an L1 returns data
       (FIX_PARITY_WRITEBACK)
     - parity_writeback
     - the eviction of a clean line writes poison over the value that memory holds (assertion)

The counterexamples target was run as a whole with the present rules, after the edge routers
gained their second local port, by ``make -C model -j2 COMPILE_LOCK= counterexamples``, which lets
two verifiers compile at once. It passed in 58 minutes of wall time (2,252 s of processor time) at
a load average of 20 to 30 on 8 processors. Every replaced rule failed its run as listed, with the
steps below, and the unchecked run passed with 492,183 states in 50 s. The inv_ordered run stopped
on the invariant that every cached copy has its sharer bit set, and its trace was not read. The
run start_answer, added to the pipeline model after that run, failed as listed after 9 steps when
made alone.

.. list-table:: Counterexample lengths
   :header-rows: 1

   * - run
     - steps
     - run
     - steps
   * - fill_id
     - 11
     - maint_lock
     - 11
   * - victim_fence
     - 25
     - maint_fence
     - 20
   * - parity_fence
     - 26
     - maint_owner
     - 8
   * - inv_ordered
     - 20
     - maint_wait
     - 8
   * - wb_credit
     - 18
     - maint_drain
     - 8
   * - migration_fence
     - 24
     - sharer_unique
     - 20 (deadlock)
   * - release
     - 25
     - parity_repair
     - 15
   * - park
     - 13
     - dir_bypass
     - 3
   * - pulled_data
     - 35
     - drop_behind
     - 4
   * - parity_wait
     - 11
     - mshr_ahead
     - 3
   * - wb_reserve
     - 14
     - victim_event
     - 6
   * - victim_nack
     - 15
     - start_victim
     - 7

That run predates fill forwarding and the core waits. The give_once run was added later, and
the runs whose settings come from a changed run (fill_id and wb_credit from evictions,
inv_ordered from parity, sharer_unique from coherence) were made again. The last time, these five
runs and every pipeline model counterexample were made in the invocation that measured the
message model runs above, after the locator run was cut down (section Size of the locator run).
Each failed as listed: give_once after 34 steps on a stale read, fill_id after 11, wb_credit
after 18, inv_ordered after 23 on the invariant that every cached copy has its sharer bit set,
sharer_unique after 21 steps in a deadlock, and dir_bypass, drop_behind, mshr_ahead,
victim_event, start_victim and start_answer after 3, 4, 3, 6, 7 and 9 steps, the lengths that
they had before the locator run was cut down. The other message model counterexample runs and
the unchecked run were not made again.

After the change of the parity eviction rule (section Parity eviction write-back), the new run
parity_writeback and every counterexample run whose settings allow tag parity errors were made
again, each through its own target (``make -C model BUILD_DIR=DIR DIR/message_RUN.fail``), at a
load average of 15 to 29 on 8 processors. Each failed as listed in the table of replaced rules:
parity_writeback after 22 steps, parity_fence after 25, parity_wait after 11, parity_repair after
15 in a deadlock, wb_reserve after 15 in a deadlock, inv_ordered after 23, pulled_data after 33
and give_once after 29. The last three stop on the assertion at the end of a parity eviction, which
sees the fault before the stale read or the missing sharer bit that ended these runs before. The
other counterexample runs and the unchecked run were not made after that change.

The early return of the write-back credit of a clean victim with no E or M owner (design review
row R20) changed the locator's victim report rule and added the victim's owner to the report. The
evictions, displaced, victim and maint_victim runs were made again after it with
``TIME_LIMIT=900 WALL_FACTOR=4`` (the victim run with the default limits) and passed with the
figures in the table above, at a load average of 16 to 18 on 8 processors. The evictions run keeps
two covers of the rule, a clean victim that returns its credit with the report and a clean victim
owned by an L1 that keeps it, and reached both. Its first attempt with the default limits
finished the state search without an error and stopped on the 300 s processor time limit in its
liveness check, so that run now needs more than the five minutes of a run and must be cut down.
The counterexample run wb_credit, with the replaced rule returning the credit of every
clean victim, failed after 18 steps on the assertion that a VictimDone with a write-back never
follows a credit returned with its report. The coherence, lines, parity, migration, swap, slots,
maint, cancel, repair and repair_move runs, the other counterexample runs and the pipeline model
were not made again after that change, because by their settings no miss in them can evict a
valid line, which was read from the settings and not checked by a cover, and the pipeline model
is unchanged.

The arbiter-side table check of the first pipeline model (``FIX_BUSY_AHEAD``) and the locator's
read-cycle table bypass (``FIX_TABLE_BYPASS``) are gone with the rules they belonged to.

Each rule is replayed by a directed top-level test of the small build, which drives the sequence
of its counterexample as far as the ports allow and sweeps the timing of the racing step.

.. list-table:: Directed tests for the newer rules
   :header-rows: 1

   * - rule
     - directed test
     - sequence
   * - FIX_VICTIM_NACK
     - ``model_victim_nack``
     - a line static in the yard of core 0 used by core 1 and a line static in the yard of core 1
       used by core 0, at one set index, raise candidates in opposite directions while held
       snoops keep four ways of each set busy. At least two migrations must start, and both
       lines stay readable. A 16-way set cannot be locked whole without tag parity errors, so
       the deadlock itself is out of reach.
   * - FIX_MAINT_LOCK, FIX_MAINT_FENCE, FIX_MAINT_OWNER
     - ``model_maint_race``
     - a line held by core 0 in a yard or in the hub, with the hub sub-bank crowded by two other
       cores, an Evict of core 0, an invalidation by address and a miss of core 1 in swept order,
       and in every third round a clean of a line that core 0 holds in M, after which memory
       must hold the stored value at the done interrupt
   * - FIX_MAINT_WAIT, FIX_MAINT_DRAIN
     - ``model_maint_wait``
     - a miss that evicts the pseudo-LRU line of a full hub set, which is dirty in the L2, and a
       clean of that line started 0 to 11 cycles later; memory must hold the line's data at the
       done interrupt
   * - FIX_DROP_BEHIND
     - ``model_drop_behind``
     - stores of core 1 to lines that core 0 holds in M, with the snoops of core 0 held, fill the
       transaction table of one hub sub-bank, and cores 2 and 3 read one of the busy lines in the
       same cycle; every request must complete with the data that the reference model expects
   * - FIX_VICTIM_EVENT
     - ``model_victim_event``
     - a miss to a full set and reads and a store of its pseudo-LRU victim from other cores 0 to
       8 cycles later; the new line must be read from memory once
   * - FIX_START_VICTIM
     - ``migration_victim_race``
     - a set whose only choosable way holds a line of core 0's yard, a read of that line by
       core 1 and a read by core 0 that starts a LockVictim in the set, at offsets swept from
       -18 to 15 cycles

The keep flag in snoop answers has no counterexample run. Without it, a Downgrade on a buffered
grant leaves a stale sharer bit, which hangs the line only when the same core asks again and a third
request snoops it, two requests beyond the bound of the lines run. The fixed rule is exercised there
(cover "lines: held snoop lowers a buffered grant").

The model found the following faults in the protocol as first written. Their fixes are part of the
protocol.

* A WriteBack that has been pulled but cannot retire yet (one near answer is still missing) keeps
  its data in the core. A parity eviction's OP_INV_ORDERED then collected that old data as dirty and
  merged it over a newer value written by another core. WriteBack data is now given out once: after
  the adapter has sent WB_DATA for a Pull, or after one snoop answer has carried the data, every
  later snoop answer for the line carries no data until the WriteBack retires.
* A tag parity error can be reported on a way that a fill has just written, before the MSHR has
  written the new tag into the locator copy (FillSent travels on its own sideband and may arrive
  late). The copy then shows the way empty. The locator holds the OP_PARITY_ERR until no MSHR names
  the way, and then evicts the line that its copy shows.
* A parity eviction may write back, so the locator gives it a write-back credit when it sends the
  OP_PARITY_EVICT. If the misses hold all credits and one of them waits for a way that the parity
  error locked, neither can proceed. The locator keeps one write-back credit that only parity
  evictions use.
* A parity eviction is a departure like a victim eviction, so it sends probe fences to the adapters
  that near-probe its bank and waits for their answers before the way is freed. The ordered
  Invalidate alone holds the eviction while the request that hit is waiting for its other near
  answer, but not when an older response of the same core is missing, because the adapter then
  delivers the Invalidate at once and lowers the grant. The delayed near probe then hits the line
  again after it is refilled in the other near bank.
* An Allocate that finds every way of its set locked is set aside in its fill buffer entry, and
  later commands go on. A migration lock on that set is released only by an Install, Release or
  Unlock queued behind it.
* A LockVictim that finds no way to choose answers OP_NACK. Two migrations whose lines sit in each
  other's destination set otherwise wait for each other for ever.
* A maintenance invalidation locks its way and fences the near-probers before it invalidates the
  sharers, a clean downgrades an E or M owner, and OP_MAINT_WAY waits at the locator while a
  victim choice is pending in its bank and set.
* In the locator, a lookup must treat as transient the victim named by a victim report of the
  same cycle, and a line for which the act stage is allocating an MSHR.

With the locator's checks of a reported victim against the migration slots removed
(``FIX_VICTIM_CHECK``, which also removes the Lock's wait for a pending victim choice), the model
still holds (run unchecked of the counterexamples target, 492,183 states), because the
bank answers Nack to a Lock on a locked or absent line and never chooses a locked way. The checks
are kept because they end a doomed migration early.

Fill forwarding
~~~~~~~~~~~~~~~

A bank sends a fill to its requester as soon as the Allocate and the fill data are both in the
fill buffer, in the step that brings the later of the two, and installs the line only after the
victim has left. The coherence and evictions runs let a miss fill either bank and reach these
cases, each by a cover that fails the run if it is never hit:

* the next request of the filling core (an Evict or a WriteBack, for example) is forwarded before
  the install and waits behind the allocation (``forward: next request of the filling core
  waits``),
* a request of another core does the same after the fill was sent (``forward: request of another
  core waits``),
* the line is installed after the request that missed has retired (``forward: install after the
  request retired``),
* the fill is sent while its victim is still in the way (``overlap: fill sent before its victim
  left``), and the victim's eviction, with its snoops, ends after that (``overlap: victim evicted
  after the fill was sent``),
* a victim report cancels a migration of the victim after the fill was sent (``victim: sent
  fill's victim cancels a migration``, victim run).

Fill forwarding needed no new rule. A request that the locator forwards before the install
already waited behind the allocation in the bank. The writer of the model had to decide the
following points.

* The locator chooses the granted state at allocation and sends it with the Allocate: E for a
  ReadShared, M for a ReadUnique and for an Upgrade that missed. E is safe because no L1 holds a
  line that the L2 does not. An Upgrade misses only after a back-invalidation has taken the
  core's copy, so its M comes with data.
* The bank installs the line with that state, the requester as its only sharer and the dirty bit
  clear. A store that the requester makes before the install leaves the fill buffer stale, and
  the requester's M copy is then the only current one, as after any M grant.
* From the Allocate until the install the fill buffer entry is the line's one L2 copy, and its
  requester counts as the only sharer. The forwarded copy is held by the miss.
* The fill buffer is returned at the install, not when the fill has been sent.
* The request that missed retires with the fill, so its core may send the next request for the
  line before the install. Its near probe misses in the fill bank, whose way is still locked as a
  victim, and the request goes to the locator. It waits there while the MSHR is held and in the
  bank behind the allocation once the MSHR is freed. A Lock that arrives in that time is answered
  with Nack and an OP_MAINT_WAY waits behind the allocation, so no snoop, migration or
  maintenance operation reaches the line before the install.

WriteBack data given once
~~~~~~~~~~~~~~~~~~~~~~~~~

In the coherence and parity runs (``CORE_WAITS``) a WriteBack waits on the core's request channel
until the adapter accepts it, and a snoop that the adapter delivers waits at the core until the L1
takes it. The L1 gives out the data of a WriteBack at most once, to the Pull or to one snoop
answer, from the step in which it sends the WriteBack. Every later answer for the line carries no
data until the WriteBack's response. Both runs hold with this rule, and the cover ``channel: snoop
takes data of a WriteBack not accepted`` shows a snoop answered from a WriteBack that the adapter
had not yet accepted.

The replaced rule (``FIX_GIVE_ONCE`` = false) is the rule in which the adapter alone keeps the data
from going out twice. The L1 answers every snoop from its WriteBack data until the response, and
the adapter strips the data of an answer to a snoop that it delivers after an earlier snoop of the
line was delivered while the WriteBack held its reorder-buffer slot. Run give_once (the parity run
with the replaced rule) fails in 29 steps on the assertion that memory holds the last write of
the line when a parity eviction ends. The trace is as follows.

#. Core 0 sends a ReadUnique to the line, which misses. The fill goes to the hub, and the hub sends
   it to core 0 with M. Core 0 stores.
#. Core 0 sends a WriteBack, which stays on its request channel.
#. Core 1's ReadUnique hits in the hub, and the hub sends core 0 an Invalidate as owner. Core 0's
   adapter has no slot for the line, so it delivers the snoop at once and records nothing. Core 0
   answers from its WriteBack data with ``dirty`` = 1. Core 1 is granted M and stores.
#. Core 2's ReadShared finds a tag parity error on the line, and the parity eviction sends
   OP_INV_ORDERED to every core.
#. Core 1 answers from M with the new data. Core 0, whose WriteBack is still on the request
   channel, answers afterwards from its WriteBack data again with ``dirty`` = 1. The bank keeps
   the last dirty answer and writes the old data to memory, where the run stops. Core 2's
   ReadShared would miss again and the fill would return the old data.

With ``CORE_WAITS`` = false, where the adapter takes a WriteBack in the step that the L1 sends it
and the L1 answers a snoop in the step that the adapter delivers it, the replaced rule holds in the
parity configuration (715,497 states, 2,536,741 rules fired, 95 s, made through its own Makefile
target with the settings on the command line, before the assertion at the end of a parity
eviction was added). The model without the two waits therefore could not show the fault.

A top-level test replays the trace in the small build with the L1 agent of core 0 following the
replaced rule, to show the fault, and then with the agent following the rule, where it must pass.

#. Core 0 sends a ReadUnique to a line that is not resident, receives it in M and stores.
#. Core 0's L1 sends a WriteBack of the line, which the agent keeps off the request channel (or
   behind a full reorder buffer) until the last step.
#. Core 1 sends a ReadUnique to the line. Core 0 answers the Invalidate from the WriteBack data.
   Core 1 receives M and stores.
#. A tag parity flip is armed on the line's way, and a ReadShared of core 2 finds it.
#. Core 0 holds its snoop ready low until core 1 has answered the OP_INV_ORDERED, then answers.
#. Core 2's ReadShared completes after the refill, and the WriteBack of core 0 is let onto the
   channel and completes as stale.

With the replaced rule core 0's second answer carries ``dirty`` = 1 and the old data, memory
loses core 1's store, and core 2 reads the old data, which the reference model reports. With the
rule the second answer carries ``dirty`` = 0, and core 2 reads core 1's store. The top-level test
``stale_writeback_small`` reaches the same fault with a clean and invalidate in place of core 1's
ReadUnique (see the Known Issues chapter).

Parity eviction write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~

A parity eviction ends as a victim eviction does. An L1 answer that carries data sets the dirty
bit of the way, so the bank writes the line back exactly when that bit is set, with the L1's data
or with the data that the L2 holds. A clean line is not written. The write-back credit of the
eviction returns, for a dirty line, when its write-back leaves the buffer or at once when the
write-back replaces buffered data of the line, and for a clean line with the OP_CMD_DONE, which
carries ``dirty`` = 0, as for a maintenance operation that writes nothing. When the eviction
ends, memory or the write-back buffer must hold the last written value of the line (assertion).
The parity run reaches an eviction that writes nothing
(cover ``parity: eviction writes nothing``), one that writes dirty data (``parity: eviction writes
dirty data``) and the eviction of a line that is dirty in the L2 while no L1 holds it
(``parity: eviction of a line dirty in the L2 alone``).

The replaced rule (``FIX_PARITY_WRITEBACK`` = false) writes the line back in every case, with the
data of an L1 answer if one carries data and poisoned otherwise. The model has no poison and
writes a poisoned beat as a value that the line never held, which is how the data abstraction
represents a stale value. Run parity_writeback (the parity run with the replaced rule) fails after
22 steps on the assertion above.

#. Cores 1 and 2 send ReadShared for the line. Core 1's near probe misses, the fill goes to the
   hub, and core 1 is granted E with clean data.
#. Core 2's near probe takes a tag fault in the hub, and the locator sends the parity eviction.
#. Every core answers the OP_INV_ORDERED without data, and the bank writes the line back poisoned
   over the value that memory already holds.

The replaced rule fails only because the poisoned beat is written as a value that the line never
held. A model that writes the value held in the way at every parity eviction instead, as for a
dirty line, writes memory's own value for a clean line and the current value for a dirty one, so
it cannot show the fault. The parity run of such a copy of the model, with the assertion above and
the credit returned through the write-back buffer, passes (target ``message_parity.pass``,
1,425,029 states, 5,735,904 rules fired, 179 s of processor time).

Decisions
---------

The contract between the units leaves these points open, and the models use the rules below.

* The adapter delivers a response to its core when the request retires, that is when the response
  and both near answers are present and every older request has retired.
* An OP_INV_ORDERED that finds an answered request is handled by the last two rows of the snoop and
  response table, like a snoop-class Invalidate.
* A snoop waiting for a response is resolved once, when the response arrives: delivered after the
  response if every older response is present, otherwise delivered at once with the grant lowered.
* A victim is chosen only among ways without an open transaction. A way with one is chosen when
  the transaction ends.
* Cancelling a migration waits for the answers to its Lock and LockVictim and for any probe fence
  answers, then unlocks the banks that locked. The slot is free when every Install, Release or
  Unlock has been executed.
* The commit waits until the locator has the LockVictim report. A migration victim with an open MSHR
  cancels the migration.
* A parity error on a migrating line cancels the migration, and the PARITY_EVICT waits until the
  slot has closed.
* The bank locks a way as soon as a lookup finds its parity error, so the way is never chosen as a
  victim and every lookup misses it until the PARITY_EVICT arrives.
* Migration candidates are hints. The engine may take a candidate for any line, bank and way at
  any time, or drop it, and the locator's start lookup refuses a stale one.
* A clean leaves an owner downgraded to S. Clean and invalidate is the same operation as an
  invalidation, because an invalidation never discards dirty data.
* An OP_MAINT_WAY that finds its way in tag parity error completes with no effect, and the parity
  eviction writes the line back if it is dirty.
