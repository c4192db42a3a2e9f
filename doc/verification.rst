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
A test is chosen at run time with ``+TEST`` and a seed with ``+seed``. It ends by printing
``TEST PASSED``, or fails with ``$fatal`` at the first error. A cycle watchdog fails any test that
stops making progress.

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
       sequence number. The agent can apply random backpressure within those obligations.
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
       updates it. Every read is checked against the last write ordered before it.
   * - scoreboard
     - Follows every request to its response and checks that each is answered exactly once, in
       request order per core, within a bound.
   * - coverage collector
     - Samples the cover points listed below.

The reference model and the scoreboard check the following on every run.

* A data response delivered with grant S, E or M carries the current value of the line.
* The data of a ReadShared that completes with grant I equals a value that the line held between
  the acceptance of the request and the delivery of the response.
* A beat poisoned by an injected uncorrectable error, an AXI read error or a tag parity eviction is
  delivered poisoned on every later read, and no other beat is ever delivered poisoned.
* In every cycle a line is held in E or M by at most one agent, and then by no other agent in S.
* Every touched line holds its current value at the end of the test, checked by reading it back or
  in memory after a full flush.
* No snoop, response or AXI transaction appears before ``init_done_o`` and no request is accepted
  before it.

Unit testbenches cover the infrastructure modules, the mesh, the bank controller, the locator, the
memory interface and the maintenance unit. Each has its own reference model and follows the same
conventions.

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
     - 2
     - 32
     - 16
     - the ``make pnr`` build, one top-level test on the routed netlist

Together they cover 4 and 8 cores, 2 to 4 banksets, banks of 32 and 256 KiB and 4 to 16 miss
registers.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Case
     - Stimulus and expected outcome
     - Covers
   * - request types in every state
     - ReadShared, ReadUnique, Upgrade, WriteBack and Evict against a line in I, S, E and M at the
       requester and at other cores, in the own yard, the hub, a far bank and memory. Grants,
       data and served location match the Protocol chapter, section Directory.
     - directory table
   * - near-probe hit racing departure
     - A core probes a line while the line is chosen as a victim by a fill to its set. The
       request is served once, by Retry and a refill if needed.
     - requirement
   * - swap victim being written back
     - A migration chooses its victim in a set where an L1 is writing back that line. The
       WriteBack data reaches the line wherever it lives and nothing is lost.
     - requirement
   * - two Upgrades in one cycle
     - Two sharers send an Upgrade to one line in the same cycle. One gets M without data, the
       other receives an Invalidate and then M with the winner's data.
     - requirement
   * - hub full of shared lines
     - Every way of one hub set holds a shared line, and further shared lines of that set become
       candidates. The least recently used hub line spills to a yard and no line is lost.
     - requirement
   * - correctable error on a migrating line
     - A single-bit data error is injected in a line that then migrates. The line arrives
       corrected and the error is logged once.
     - requirement
   * - uncorrectable error never returned clean
     - An AXI read error and an injected double-bit error each poison a line. The poison is seen
       by a reader, survives an M grant, a Downgrade, a WriteBack, a write-back to memory with
       WUSER set and a refill with RUSER set, and raises the interrupt.
     - requirement, R7
   * - two migrations and a fill on one hub set
     - A fill and two migrations choose victims in one hub set at once. Every line keeps exactly
       one copy.
     - R1
   * - yard queue stalled across a migration
     - A core's yard probe is held while the line moves from the hub into that yard. The line is
       granted once.
     - R2
   * - silently written E victim under a full write-back buffer
     - A line granted E is written by its L1 and then chosen as a victim while every write-back
       credit is in use. The dirty data reaches memory and all credits return.
     - R3, P5
   * - fill before Allocate
     - With zero memory latency and a blocked bank command queue, a read is served from the
       write-back buffer before its Allocate. The line is installed once.
     - R4
   * - sixteen moves out of one hub set
     - Sixteen lines move out of one hub set into empty yard ways, then fills target that set.
       Every fill completes.
     - R5
   * - three-bankset aliasing
     - Addresses that differ only in bits [7:6] and above are written with distinct values and
       read back.
     - R6
   * - tag parity on a forwarded hit and on a victim
     - A tag parity error is injected in each case. The line is evicted as poisoned, every core
       answers the Invalidate, and the error is logged.
     - R8, P4
   * - hub throughput
     - Back-to-back hits to one hub sub-bank are accepted every cycle.
     - R14
   * - buffered grant lowered by a snoop
     - A Downgrade and an Invalidate each reach a core whose granted response waits behind an
       older one. The grant is lowered and a later request of that core completes.
     - P1
   * - delayed fill data
     - Fill data is held in the mesh while its miss-status register is freed and reused. The new
       allocation installs its own line.
     - P2
   * - delayed near probe across eviction and refill
     - A near probe is held while its line is evicted and refilled into the core's other near
       bank. The line is served once.
     - P3
   * - read of a line being written back
     - A miss to a line whose write-back is buffered is served from the buffer. A miss to a line
       whose write waits for B is issued after it.
     - R11
   * - AXI errors
     - SLVERR and DECERR on reads and on writes are logged and raise the interrupt as the
       Registers chapter specifies.
     - errors
   * - maintenance by address and by way
     - Clean, invalidate and clean and invalidate of a line held in M by one core, of a line shared
       after a write, and of a line that is not resident, each by address and by every way of the
       line's set in its static bank. Memory holds the last written value afterwards, an
       invalidated line has no L1 copy and is refilled from memory, a cleaned line is still
       served from the L2.
     - Registers chapter, M1, M2
   * - full flush
     - Flushes under random traffic with backpressure, then a clean flush and an invalidating
       flush of a quiet cache. The reference model checks every read before, during and after,
       and after each quiet flush every touched line is current in memory (and in no L1 after an
       invalidating flush). The flush time is printed.
     - Registers chapter, M4, M5
   * - maintenance errors and interrupt
     - A start with a reserved OP or TARGET, a bank, bankset or set outside the build, and a start
       while a flush runs answer ``pslverr`` and change nothing. The done interrupt is seen with
       its enable clear and set, and both status bits clear.
     - Registers chapter
   * - protocol-model counterexamples
     - Every counterexample reported by the protocol models (see the Protocol chapter) is
       replayed as a directed case.
     - models

The bandwidth test for R10 and R12 and the latency test for R13 are listed under Targets, and the
reset tests for R9 under Reset tests.

Random tests
------------

Random tests run on fixed seeds in each configuration. They mix small address pools, which force
conflicts on one line and one set, with large pools, which force misses and victims. Backpressure
is random on every core channel and every AXI channel, and errors are injected at low rates.
Migration runs with random thresholds and rate limits, and with migration disabled.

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
     - ``make test``
     - not yet measured
   * - hub hit latency
     - at most 14 cycles from request accepted to first data beat, for every core
     - ``make test``
     - not yet measured
   * - bounded wait
     - all eight cores send ReadUnique to one line, and every request completes within 600 cycles
     - ``make test``
     - not yet measured
   * - memory bandwidth
     - with a fixed 50-cycle memory and all cores streaming misses in aligned streams, read data
       occupies each AXI port in at least 85% of cycles
     - ``make test``
     - not yet measured
   * - migration payoff
     - an eight-core workload shaped after the apache row of Table 1 of the reference document,
       with 58.25% of accesses to shared lines, 34.33% of lines shared and 47.91% of accesses to
       read-write shared lines, has an average L2 latency at least 20% lower than the same build
       with migration disabled
     - ``make test``
     - not yet measured
   * - ocean comparison
     - the same comparison with 6.99% of accesses to shared lines, reported without a threshold
     - ``make test``
     - not yet measured

The reference document is "Nahalal: Memory Organization for Chip Multiprocessors", and Table 1 is
in its Section III. The migration report prints Equation 1 of its Section 5.2.2, evaluated from
the measured hop counts and access fractions, beside the measured average latency, for both
workloads with migration enabled and disabled.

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

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Target
     - What it runs
   * - ``lint``
     - Verilator with ``-Wall`` and slang on the default and the ``make pnr`` builds of
       ``cm_l2_top``. Every waiver carries its reason.
   * - ``test``
     - every unit testbench and every top-level test on fixed seeds, with backpressure, errors,
       reset under traffic and random initial state. It prints the target measurements and a
       pass and fail count.
   * - ``elab``
     - Yosys reads the whole design for each shipped build and fails on an unintended latch, a
       combinational loop, or an undriven or multiply driven net.
   * - ``coverage``
     - the tests with coverage enabled. It requires 90% of RTL lines and branches and every cover
       point above, and every exclusion carries its reason.
   * - ``formal``
     - SymbiYosys on one locator with two banks. It proves that a migrating line is never lost or
       duplicated, that ownership stays exclusive and that each request makes progress within a
       bound. A bounded proof states its depth, and each property also runs as a concurrent
       assertion in simulation.
   * - ``mutants``
     - 30 one-line faults drawn across the units, half in control logic, each applied to a copy of
       the RTL and run against the test named in the mutant table. A surviving fault gets a new
       test or is proved equivalent, and at most two are waived, each with its reason.
   * - ``model``
     - the Murphi models of the protocol under rumur. It runs outside CI.
   * - ``pnr``
     - the OpenROAD flow on the ASAP7 PDK for the build with 4 cores, 2 banksets and 32 KiB banks.
       It requires every net routed, no router DRC violation and no negative setup or hold slack
       at the slow and fast corners at 333 MHz. The netlist must pass one top-level test and,
       started from X in Icarus, leave reset with every control output known. It runs outside CI.
   * - ``synth``
     - synthesis and timing of the default build. It runs outside CI.

CI runs ``lint``, ``test`` and ``elab``, and then ``coverage``, ``formal`` and ``mutants`` once
every unit runs at the top level. A failing test stays in the suite and is recorded with a missed
target or a missing feature in the Known Issues chapter.
