Known Issues
============

This list holds every test that fails, every target that is not met and every feature that is not
yet built in this release, with one line and its reason each. A test on this list stays in the
suite and keeps running. The tests named here are also listed in ``dv/known_issues.txt``, so that
``make test`` reports their failures as known.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Migration
     - The migration engine (candidate queue of four, token bucket, four slots with two line
       buffers each), the locator's side (starts looked up in order with requests, refusal,
       Lock and LockVictim, cancellation by a demand request or a victim report, commit with both
       table entries rewritten in one cycle, Unlock after cancellation or Nack) and the banks'
       side (candidates, Lock, LockVictim, lock data, Nack, Install, Release, Unlock) are built
       and wired into the top level. A tag parity report for a migrating line is dropped like one
       for any other transient line. The migration payoff target (at least 20%
       lower average latency for the apache-shaped workload, and the ocean-shaped comparison with
       Equation 1) cannot be measured yet.
   * - Migration tests
     - The engine's unit testbench (``migration``) passes. The locator's unit testbench drives a
       move, a swap, a cancellation by a request, a Nack and two refused starts, and the top-level
       tests ``migration_swap``, ``migration_hub``, ``migration_move`` and ``migration_cancel``
       (default and small builds) and ``random_small_migration`` and
       ``random_default_migration`` are in the suite but have not been run yet, because their
       builds did not finish in time. The locator's migration cases fail (see Failing tests).
   * - Maintenance operations
     - Clean and invalidate by address, by bankset, bank, set and way, and full flush are specified
       in the Registers chapter, but their engine is not built. A write of MAINT_CMD with START set
       answers ``pslverr``, and the maintenance endpoint sends nothing. The bank does not yet fence
       the adapters on a maintenance invalidation.
   * - ``make coverage``, ``make formal``
     - Not yet written. No coverage figure or SymbiYosys proof exists.
   * - ``make synth`` results
     - Only four units are measured (Implementation chapter). Hub switch, hub sub-bank, yard bank,
       locator, migration engine, memory interface, maintenance unit and the center and corner
       routers were not synthesized to the end.
   * - ``make pnr``
     - The flow for one unit of the small build is written. Its first run reached the start of
       synthesis only, so no layout result exists.
   * - Edge node timing
     - ``make synth`` gives -202 ps worst setup slack for ``cm_edge_node``, from ``core_tx_flit_i``
       through the router injection arbiter to ``router_flit_o``. Not fixed yet.
     - The engine has a unit testbench (``migration``) and the banks' side is tested in the bank
       unit testbench. The locator's unit testbench does not drive migration starts, and no
       top-level migration test exists yet, so the locator's migration logic has been linted and
       elaborated but not simulated.
   * - Maintenance operations and migration
     - A maintenance operation that finds its line migrating cancels the migration and waits,
       through the same lookup check as a request. No test has made the two meet, because no
       top-level test moves lines yet. A LockVictim pending in a bank and set does not yet hold
       back an OP_MAINT_WAY to that set, and migration commands may enter the command port while
       a maintenance command waits there.
   * - Flush time of the default build
     - The flush time of the default build (8 cores, 4 banksets, 256 KiB) has not been measured.
       The walk alone takes at least 36,864 lookups per locator (9 banks, 16 ways, 256 sets).
   * - ``make coverage``, ``make formal``, ``make synth``, ``make pnr``
     - Not yet written. No coverage figure, SymbiYosys proof, synthesis or layout result exists.
   * - Mutant table
     - The 30 rows are drawn, 15 of them in control logic. Rows 25 and 31 left the table because
       their faults do not build, and row 32 replaced row 31. The four rows of the core port
       adapter (28, 29, 30 and 32) run against ``states_small``, because the adapter has no unit
       testbench, and have not been run yet. Row 32 was drawn while the draw script turned the
       operator ``&`` into the matched text, so its new line differs from the old one only in
       spaces. It cannot be killed and is an equivalent mutant, so it takes one of the two
       waivers, listed with its reason in ``dv/mutants_waived.txt``.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best measured
     - Measured by
   * - AXI read data occupancy, all cores streaming misses, 50-cycle memory (default build)
     - at least 85%
     - 69.6% (port 0), 69.2% (port 1)
     - ``make test``, test ``bandwidth``
   * - Back-to-back hits to one hub sub-bank
     - one request per cycle
     - 0.81 per cycle (Evict hits), 0.50 per cycle (ReadShared hits)
     - ``make test``, test ``hub_throughput``

The memory interface alone reaches 93% read data occupancy with a fixed 50-cycle memory
(``make test``, unit test ``mem_if``), so the shortfall lies upstream of it: the adapters, the
locators and the fill path. With 16 miss-status registers per locator and two locators per memory
port, 85% needs a register lifetime of at most about 75 cycles from allocation to reuse. The test
``bandwidth`` now keeps the L1s full, so that every miss also carries an Evict or a WriteBack, and
prints the lifetime split into allocation to Allocate issue, the trip to the memory interface, AR
issue, the memory, the last R beat to FillSent, FillSent to the release (with the part spent
waiting for VictimDone) and the reuse by a waiting miss. This version of the test has not been run
yet, so the figures above are those of the earlier test with L1s that never evict.

A sub-bank used to issue a pass only when its output queues had room for the pass and for the
three passes behind the tag read, without counting a message leaving in the same cycle. A stream
of one-flit hits then issued at most four passes in five cycles, which matches the 0.81 measured.
The issue rule now counts a message that leaves in the issue cycle as gone (Architecture chapter,
Bank controller). The test ``hub_throughput`` also checks that data hits keep the response link
busy, at two beats per hit. Neither the new rule nor the new check has been run at the top level
yet, so the figures above are from before the change.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``, ``hub_throughput``
     - The targets above are missed.
   * - ``maint_flush_small``
     - Seed 1: an Upgrade of core 1 accepted at cycle 759, under random traffic before the first
       flush starts, is never answered. Whether this is the hang of the random runs is not
       shown yet.
   * - ``maintenance_small``
     - The full-flush part runs random traffic, and a request stays unanswered until the watchdog
       fires (seed 1, small build, request accepted at cycle 1134), as in the random tests below.
   * - ``model_victim_fence``, ``model_parity_fence``, ``model_migration_fence``,
       ``model_release``, ``model_park``
     - Migration is not built yet. Each test first waits for a line to move into a yard by the
       migration policy and fails when it never does.
   * - ``set_conflict``, ``set_conflict_small``, ``set_conflict_three``, ``set_conflict_quad``
     - In the small build (seed 1) a ReadUnique of core 2 stays unanswered after core 3's
       WriteBack of the same line meets an Invalidate in a set with more lines than ways. The
       cause is not found yet and may be the hang of the random runs below.
   * - ``random_*``, ``regress_random_*``, ``reset_traffic``, ``reset_traffic_small``,
       ``reset_traffic_quad``, ``counters``
   * - ``maintenance``
     - The maintenance engine is not built.
   * - ``locator``
     - In the migration cases of the three-bankset build (seed 1, cycle 1379), the answer read for
       a refused start names the slot of the previous refused start, so one start was answered
       twice or an answer was late. The cause is not found yet.
   * - ``random_*``, ``reset_traffic``, ``reset_traffic_small``, ``counters``
     - Under long random traffic with backpressure a request can stay unanswered until the
       watchdog fires (seen for a ReadShared and a ReadUnique in the small build). The cause is
       not found yet.
   * - ``random_*``, ``reset_traffic``, ``reset_traffic_small``, ``counters``
     - Under long random traffic a request could stay unanswered until the watchdog fired. One
       cause is found and fixed (see below). These runs stay listed until each of them has passed
       again in its own build after the fix.
   * - ``parity_fill``, ``parity_fill_small``
     - New tests. They have not yet been run to completion, and they are not known to reach a
       report that arrives before the miss register of its line is freed.

Weaknesses found by reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - First upstream beat in the acceptance cycle
     - The Interface chapter allows the first WriteBack or snoop data beat in the cycle in which
       its request or snoop answer is accepted. The L1 agents drive every output from their state
       at the last clock edge, so they send it one cycle later at the earliest, and the
       same-cycle case is not exercised.
   * - Ordered Invalidate against a dataless Upgrade
     - A tag parity error can only be injected when a line is installed, and the first lookup of
       the line finds it, so at the top level no core can hold the line in S and send an Upgrade
       when the parity eviction's Invalidate is sent. ``model_inv_ordered`` covers the other
       requests that can meet that Invalidate.
   * - Cover points not observable at the ports
     - The locator's parity-eviction, maintenance and migrating states, its conflict queue and
       its credit pools have no cover point, because the ports cannot tell them apart.
   * - Random runs with migration enabled
     - Migration is enabled at reset and in every random run without ``+migration=0``, but the
       migration engine is not built, so these runs exercise nothing of migration yet.
   * - Uncorrectable errors in random runs
     - Random runs inject correctable data errors and tag parity errors only. An L1 may keep a
       clean S copy of a line whose L2 copy a Downgrade's data write has just poisoned, which the
       reference model cannot tell from a stale copy.
   * - Clean line with an injected uncorrectable error
     - The specification does not say whether a clean line whose L2 copy was poisoned by an
       uncorrectable error is written back when it is evicted. The reference model accepts a
       clean refill with the memory value or a poisoned refill after a write-back.
   * - Tag parity report for a transient line
     - The locator drops an OP_PARITY_ERR whose line is transient or whose table entry is invalid,
       expecting the bank to report again, but the bank remembers a reported way and does not
       report it again until its eviction finishes. A forwarded request to that way would then be
       answered Retry without end. The protocol model keeps such a report until the miss-status
       register of the way is freed and then evicts the line just written; the locator does not
       do this yet. No test covers the case.
   * - Unanswered request under random traffic
     - In the small build (seed 2 of ``random``), an Allocate reaches the yard bank of core 2 and
       both fill beats arrive, but the bank never reports a victim and never installs the line, so
       the miss and every later request to the line wait for good.
   * - Flush racing a migration
     - A full flush walks each set bank by bank. A migration that swaps a line from a way that the
       walk has not reached into a way of the same set that it has passed leaves that line
       unflushed. Migration starts are not refused during a flush. No test covers the case.
   * - Maintenance operation behind a victim choice
     - The rule that an OP_MAINT_WAY waits while a victim choice is pending in its bank and set is
       built, but no directed test makes the two meet. Only random traffic during flushes covers
       it.
   * - Protocol model findings not yet in the RTL
     - The protocol models found that the locator must keep one write-back credit for parity
       evictions (otherwise misses holding every credit and a miss waiting for the parity-locked
       way hang together), and that a parity eviction must fence the adapters like any other
       departure. The locator takes a credit for each parity eviction but reserves none, and the
       bank sends no fence on a parity eviction. The bank arbiter's table-full check and the
       locator's table-write bypasses have not been compared with the model's rules.
   * - FillSent three cycles after the last R beat
     - The memory interface hands the line to its fill sender in the cycle of the second R beat,
       the mesh accepts the two flits in the next two cycles, and FillSent leaves in the cycle
       after the second flit. The bandwidth budget of the Architecture chapter (Memory bandwidth)
       allows two cycles. Sending the first flit from the first beat would save a cycle but holds
       a virtual channel across a gap in R, and FillSent at the first flit changes the protocol,
       so neither is done.
   * - CI time not measured end to end
     - ``.ci/run`` was restructured to share one job server, group the C++ of each build and
       compile through ccache, but neither an 8-core run nor a two-core run (``taskset -c 0,1``)
       finished on the 8-core machine used, which other work kept at a load average near 20. The
       two-core run was ended by a signal from outside the flow after the front ends of the
       default and ``alias_three`` builds (459 s and 310 s). The targets of under 30 minutes on 8 cores and under 100 minutes on two
       cores are therefore not shown.
   * - Build options not compared
     - The cost of ``-fno-inline`` and ``--output-split-cfuncs 500`` in the build of ``tb_top``
       and the run-time effect of ``-O1`` against ``-Os`` were not measured in full, because the
       comparison builds were stopped to keep the machine within its memory. A compile of
       single files shows ``-O1`` about 15% cheaper than ``-Os`` beyond the fixed cost of the
       precompiled header.
   * - Sharer Invalidate held behind a ReadUnique (fixed)
     - A core in S may ask for M with a ReadUnique. The adapter held a sharer Invalidate until
       that ReadUnique was answered, but the bank served the ReadUnique only after the Invalidate
       was answered. The held snoop also blocked every later snoop and fence of that core, the
       bank's transaction table filled with snoop transactions, and an Allocate that needed two
       free entries was refused for good (``random`` with ``+conflict=17`` and with ``+shared=8``,
       seed 1, small build). The adapter now delivers a sharer Invalidate at once for an
       unanswered ReadUnique as for an Upgrade (test ``sharer_read_unique``).
   * - Parity report overtaking VictimDone
     - The bank's response arbiter takes OP_PARITY_ERR, OP_CREDIT and the locator queue in turn,
       so a parity report can overtake an OP_VICTIM_DONE sent before it. The locator now holds a
       report whose line is transient until the transient state ends, so the report is not lost,
       but the order that the Protocol models chapter assumes for these messages is not kept.
   * - Parity report dropped on a full queue
     - The locator's report queue holds one report per bank and hub sub-bank. A bank that reports
       two ways in turn can still overflow it, and a dropped report of the way the bank last
       reported is never sent again. Not seen in simulation (cover ``parity_report_dropped``).
   * - Parked Allocate
     - An Allocate that finds no way to choose is set aside in the transaction table and tries
       again after each release. No test reaches this state today, because it needs every way of
       a set locked, busy or in parity error.
   * - Protocol model of ReadUnique from S
     - The message model now lets a core in S send a ReadUnique (``FIX_SHARER_UNIQUE``), but the
       model runs with this change have not been completed.
