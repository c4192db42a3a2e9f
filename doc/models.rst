Protocol models
===============

The coherence protocol and the two pipelines that read and later write its state are checked
with two Murphi models before their RTL exists. The message model follows every message between
the cores, the core port adapters, the banks, the locator, the migration engine and memory, and
treats any message that a state does not expect as an error. The pipeline model follows the bank
tag path and the locator lookup cycle by cycle. Both run under ``make -C model model``. Rumur generates a C verifier
for each run, which is compiled with ``-O2 -mcx16`` in the folder given by ``BUILD_DIR``, outside
the source tree.

Message model
-------------

The message model (``model/cm_message.m``) has three cores and one bankset with two banks, the
yard bank of core 0 and the hub bank. Cores 1 and 2 have yard banks in the design, but no line of
the model is ever placed there, because the static banks and every migration destination are the
yard of core 0 or the hub. Their near probes therefore go to the hub only, and their yard answer
is taken as a Miss. Lines map to one set, with one way per bank, one MSHR, one fill buffer per
bank, two command credits per bank and a write-back buffer share of two entries.

.. list-table:: Units in the message model
   :header-rows: 1

   * - unit
     - modeled behavior
   * - L1 (per core and line)
     - MESI, loads and stores, ReadShared and ReadUnique from I, Upgrade and Evict from S, Evict
       from E, silent E to M, WriteBack from M. A snoop is answered at once from the state held.
       WriteBack data is kept until the WriteBack retires. A ReadUnique or Upgrade that completes
       below M leaves the store undone, and the core may ask again.
   * - core port adapter
     - near probe to the yard (core 0) and the hub in one step, OP_REQ_FAR after two Miss answers
       and after each Retry, Pull, the reorder buffer in request order, the snoop and response
       table including OP_INV_ORDERED, probe fence answers
   * - bank
     - tag and directory per way (MESI state, sharer vector, dirty bit), near probes and forwarded
       requests, transaction per line with waiters, coherence engine (Downgrade, Invalidate,
       answers with keep), Pull and WriteBack data, fill buffers matched by fill id, victim choice
       and eviction with probe fences, Lock, LockVictim, Install, Release, Unlock, tag parity error
       and parity eviction
   * - locator
     - copy of both banks' tags, MSHRs, per-line FIFO conflict queue, transient states (miss,
       victim eviction, parity eviction, migration), one pending victim choice per bank and set,
       fill, command and write-back credits, stale WriteBack and Evict answers
   * - migration engine
     - one slot and two line buffers, Lock, LockVictim, Nack, probe fence, commit with Install and
       Install or Release, cancellation by a demand request, by a reported victim and by a parity
       error, Unlock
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
OP_VICTIM_DONE and OP_PARITY_ERR to the locator. The following are taken in the
step that sends them, because their delay only postpones the end of a transaction that blocks its
line: Miss answers, snoop answers, WriteBack data, probe fences and their answers, the locator's
stale answers, the answers to Lock and LockVictim, memory writes with their acknowledgment, the
end of a parity eviction and credit returns.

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
       its bank has exactly one
   * - inclusion
     - invariant: every valid L1 copy has its sharer bit set in the one L2 copy
   * - expected messages
     - an assertion in every handler (for example two near hits, a Pull after the WriteBack data
       went to a snoop, an Allocate for a busy fill buffer, a write-back buffer overflow, a credit
       returned twice)
   * - progress
     - rumur's deadlock check (no rule enabled outside an idle system) and two liveness properties:
       from every state every request can complete, and the locator, the engine and every way can
       return to idle
   * - coverage
     - a cover statement for each race the run is meant to reach, which fails the run if never hit

Runs
~~~~

The full state space of three cores with two lines does not finish within five minutes, so the
message model runs in eight configurations. Each bounds the total number of core requests
(retries of a Retry or a below-M grant are not counted) or restricts the last core, and each
keeps the covers that it must reach. Results from ``make -j2 -C model model``, with one thread per run and
two runs at a time on a shared machine:

.. list-table:: Message model runs
   :header-rows: 1

   * - run
     - lines and placement
     - limits
     - states
     - check time
   * - coherence
     - one line, static in the hub
     - no migration, no parity error, unbounded requests
     - 500,665
     - 43 s
   * - lines
     - two lines, one static in each bank
     - three requests, cores 0 and 1 with two open requests
     - 558,632
     - 64 s
   * - evictions
     - two lines, both static in the hub
     - three requests, cores 1 and 2 with one open request
     - 576,949
     - 67 s
   * - displaced
     - two lines, line 0 starts in the yard outside its static bank, line 1 absent
     - one parity error, three requests, core 2 reads only
     - 1,633,429
     - 194 s
   * - parity
     - one line
     - one parity error, four requests, core 2 reads only
     - 532,248
     - 45 s
   * - migration
     - one line
     - one migration, four requests, core 2 reads only
     - 750,292
     - 63 s
   * - swap
     - two lines resident at start, one in each bank
     - one migration, two requests, core 2 reads only
     - 102,847
     - 11 s
   * - victim
     - two lines static in the hub, line 0 resident at start
     - one migration, two requests, core 2 reads only
     - 244,048
     - 28 s

Compiling each generated verifier takes two to four minutes on a shared machine, which dominates
the wall time of the target (``make -j2`` builds two at a time).

Pipeline model
--------------

The pipeline model (``model/cm_pipeline.m``) advances one rule per clock cycle. Arrivals, the end
of a transaction, fills, victims and the arbiter's choice are inputs of that rule, so every input
sequence is explored. It holds two independent units, selected by a constant and run separately.

The bank tag path has two input queues of two entries, an arbiter that passes a new request
straight to the tag macro when both queues are empty, a tag stage that reads and compares the set
and reads the directory in one cycle, a data stage, and a write stage that writes the directory
two cycles after the tag read. A younger request in the tag stage takes the directory value of an
older request in the data or write stage by the same-set bypass. A request to a line with an open
transaction goes into the transaction table, one entry in the model, and replays when the
transaction ends. The arbiter leaves a queue head in place when its line is busy and the table is
full, and serves the other queue. The directory is a per-line version number, and a reference
copy updated in tag-stage order checks every read.

The locator lookup reads the table RAM in one cycle (the read returns the contents from before
that cycle's write), compares in the next cycle while it checks the MSHRs, the conflict queue and
the lookup one stage ahead, and allocates the MSHR or parks the request in the third. Table writes
from MSHR releases and victim clears go through one write port and are bypassed into the compare
stage both from the cycle of the read and from the cycle of the compare. An MSHR release frees the
MSHR and writes the table in the same cycle. Each decision is checked against a reference lookup on
the architectural state: a forward must name the bank that holds the line after this cycle's write,
and a miss must find neither an MSHR, nor a miss ahead, nor the line in the table.

.. list-table:: Pipeline model runs
   :header-rows: 1

   * - run
     - sizes
     - checks
     - states
     - check time
   * - bank
     - two lines in one set, two request ids, transaction table of one entry
     - directory read equals the reference, no request lost or duplicated, every request completes
     - 47,259
     - 6 s
   * - locator
     - two lines, two banks, two MSHRs, at most three lookups in flight or queued
     - decision safe against the reference, at most one MSHR per line, every lookup completes
     - 1,282
     - 0 s

What the models leave out
-------------------------

* Only yard 0 and the hub hold lines, with one way each and lines in one set. Victims are not
  chosen by pseudo-LRU, and a victim choice with more than one free way is not explored.
* One MSHR and one fill buffer per bank. A second MSHR would allow a fill victim that is itself a
  line whose MSHR has not yet written the table. The locator must then not write that tag when the
  MSHR is freed, and this case is not checked.
* One migration slot. Two slots locking each other's lines (the second form of the victim claimed
  twice) are not explored.
* Request counts are bounded per run as listed above, and core 2 only reads in the runs with
  parity errors or migration. Longer sequences are covered only by the unbounded one-line run.
* Poison is not modeled. A parity eviction writes back the value held in the way, so the data check
  treats the later read of that line as correct, as a poisoned read is for the protocol.
* Maintenance operations, correctable errors, reset, the mesh credits of request flows and the AXI
  write tracking until the B response (a write and its B response are one step) are not modeled.
* The pipeline model has one set and one way per line. Migration commits, which also write the
  locator table, are represented by the same write port as fills and victims.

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
     - the Invalidate overtakes the dataless M grant of an Upgrade, and the core is granted M without the line (assertion)
   * - write-back credit returned with the report of a clean victim
     - wb_credit
     - the credit is returned with the victim report and again when the data leaves the buffer (assertion)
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
     - a later read returns a stale value (assertion)
   * - parity error taken before the locator copy is settled
     - parity_wait
     - the locator copy shows the way empty when the error arrives (assertion)
   * - no write-back credit kept for parity evictions
     - wb_reserve
     - with a write-back share of one credit, a parity eviction waits for the credit held by a
       fill that waits for the way the parity error locked (deadlock)
   * - no same-set directory bypass
     - dir_bypass
     - the tag stage reads a stale directory state (assertion)
   * - arbiter ignores the tag stage in its table-full check
     - busy_ahead
     - a busy request reaches the tag stage with the transaction table full (assertion)
   * - no table write bypass into the compare stage
     - table_bypass
     - a lookup misses a table write and allocates a second MSHR or forwards to a stale way
       (assertion)
   * - no check of a miss one stage ahead
     - mshr_ahead
     - a lookup misses the miss ahead of it and allocates a second MSHR (assertion)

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
* A parity eviction writes back in every case and needs a write-back credit. If the misses hold all
  credits and one of them waits for a way that the parity error locked, neither can proceed. The
  locator keeps one write-back credit that only parity evictions use.
* A parity eviction is a departure like a victim eviction, so it sends probe fences to the adapters
  that near-probe its bank and waits for their answers before the way is freed. The ordered
  Invalidate alone holds the eviction while the request that hit is waiting for its other near
  answer, but not when an older response of the same core is missing, because the adapter then
  delivers the Invalidate at once and lowers the grant. The delayed near probe then hits the line
  again after it is refilled in the other near bank.
* A victim choice (Allocate or LockVictim) that finds every way of its set locked is set aside
  (an Allocate in its fill buffer entry, a LockVictim in a register per migration slot), and later
  commands go on. A migration lock on that set is released only by an Install, Release or Unlock
  queued behind it.
* In the bank, the arbiter's check of a busy line against a full transaction table must count a
  transaction that opens in the tag stage in the same cycle, and a waiter in the tag stage that will
  take the last table entry.
* In the locator, table writes of the read cycle and of the compare cycle must both be bypassed,
  and a miss decided one stage ahead must be checked. Each removal fails on its own.

With the locator's checks of a reported victim against the migration slots removed
(``FIX_VICTIM_CHECK``), the model still holds (run unchecked of the counterexamples target, 257,419
states), because the bank answers Nack to a Lock on a locked or absent line and never chooses a locked way.
The checks are kept because they end a doomed migration early.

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
* Migration candidates are hints, so the engine may start a migration of any resident line that is
  not transient, at any time.
