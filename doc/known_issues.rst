Known Issues
============

This list holds every test that fails, every target that is not met and every feature that is not
complete in this release, with its reason. A test on this list stays in the suite and keeps
running. The failing tests named here are also listed in ``dv/known_issues.txt``, so that
``make test`` reports their failures as known.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Migration
     - The migration engine, the locator's migration slots and the banks' migration commands are
       built and wired into the top level. Swaps and moves between yard banks commit at the top
       level (tests ``migration_swap_small`` and ``migration_move_small``), and random traffic with
       migration enabled passes in the small build (``random_small_migration``). A private line
       held in the hub does not move to its user's yard (tests ``model_victim_fence``,
       ``model_parity_fence``, ``model_migration_fence``, ``model_release`` and ``model_park``
       wait for such a move and fail). The cause is not found yet.
   * - Migration payoff
     - The apache-shaped and ocean-shaped workloads and the report of Equation 1 are not written,
       so the target of at least 20% lower average latency with migration enabled is not
       measured.
   * - Migration rules not yet in the RTL
     - A LockVictim that finds no way it may choose is set aside in the bank's transaction table
       and chosen again later, while the protocol model requires an OP_NACK (rule
       ``FIX_VICTIM_NACK``, Protocol models chapter). With four migration locks and eight open
       transactions per 16-way set, the deadlock of that rule needs tag parity errors on at least
       four other ways of the set. A tag parity report for a migrating line is dropped.
   * - Maintenance and migration
     - A maintenance operation that finds its line migrating cancels the migration through the
       same lookup check as a request, but no test makes the two meet. A LockVictim pending in a
       bank and set does not hold back an OP_MAINT_WAY to that set. A full flush does not refuse
       migration starts, so a swap within a set that the walk is passing can leave a line
       unflushed.
   * - Flush time
     - The flush time of the default build is not measured. The walk alone takes at least 36,864
       lookups per locator (9 banks, 16 ways, 256 sets).
   * - ``make coverage``, ``make formal``
     - Not written. No coverage figure or SymbiYosys proof exists.
   * - ``make synth``
     - Four units are measured (Implementation chapter). The hub switch, hub sub-bank, yard bank,
       locator, migration engine, memory interface, maintenance unit and the center and corner
       routers were not synthesized to the end.
   * - ``make pnr``
     - The flow for one unit of the small build is written, but no run has finished.
   * - ``make model``
     - The whole target has not been run to the end since the maintenance operations, the second
       migration slot and the rewritten pipeline model were added, so its time is not known. The
       runs that were made are listed in the Protocol models chapter.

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
     - 69.6% (port 0), 69.2% (port 1), with L1s that never evict
     - ``make test``, test ``bandwidth``
   * - Back-to-back Evict hits to one hub sub-bank
     - one request per cycle
     - 0.81 per cycle, before the change of the sub-bank issue rule
     - ``make test``, test ``hub_throughput``
   * - Worst setup slack of the edge node at 333 MHz, ASAP7 slow corner
     - 0 ps or more
     - -202 ps, from ``core_tx_flit_i`` through the injection arbiter to ``router_flit_o``
     - ``make synth``
   * - CI time
     - under 30 minutes on 8 cores, under 100 minutes on 2 cores
     - not measured end to end on an idle machine
     - ``.ci/run``

The memory interface alone reaches 93% read data occupancy with a 50-cycle memory (unit test
``mem_if``), so the shortfall lies upstream of it. With 16 miss-status registers per locator and
two locators per port, 85% needs a register lifetime of at most about 75 cycles. The test
``bandwidth`` now keeps the L1s full, so that every miss also carries an Evict or a WriteBack, and
prints the lifetime split into its parts. FillSent leaves the memory interface three cycles after
the last R beat, against the two cycles of the budget in the Architecture chapter (Memory
bandwidth), because sending the first fill flit from the first R beat would hold a virtual channel
across a gap in R.

A sub-bank used to issue a pass only when its output queues had room for it and for the passes
behind the tag read, without counting a message that leaves in the same cycle. A stream of
one-flit hits then issued four passes in five cycles, which matches the 0.81 measured. The issue
rule now counts such a message as gone (Architecture chapter, Bank controller), and
``hub_throughput`` also checks that data hits keep the response link busy.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``, ``hub_throughput``
     - The targets above are missed.
   * - ``model_victim_fence``, ``model_parity_fence``, ``model_migration_fence``,
       ``model_release``, ``model_park``
     - Each test first moves a line into the yard of core 0 by private reads. The line stays in
       the hub, so the test fails at its first step (see Migration above).
   * - ``migration_hub``, ``migration_hub_small``
     - The shared line is already served from the hub before the migration the test expects, so
       the test's first check fails. Whether the test or the placement is wrong is not decided.
   * - ``migration_cancel``, ``migration_cancel_small``
     - In twelve trials every migration committed before the demand request reached the
       locator, so no cancellation was seen and the test fails.
   * - ``maint_flush_small``, ``maint_reset_small``
     - A snoop for a line reaches the core between the two data beats of that core's ReadUnique
       or ReadShared response to the same line. The adapter delivers a sharer Invalidate at once
       to a core whose ReadUnique for the line is not yet answered, and the check that the
       answer has arrived does not cover a response whose beats are already leaving.
   * - ``locator``
     - In the migration cases (three-bankset build, seed 1, cycle 1379) the answer read for a
       refused start names the slot of the previous refused start. The cause is not found yet.
