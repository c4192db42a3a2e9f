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
     - 44.2% (port 0), 44.4% (port 1), with full L1s; a miss register lives 143 cycles from
       allocation to reuse
     - ``make test``, test ``bandwidth``
   * - Worst setup slack of the edge node at 333 MHz, ASAP7 slow corner
     - 0 ps or more
     - -202 ps, from ``core_tx_flit_i`` through the injection arbiter to ``router_flit_o``
     - ``make synth``
   * - CI time
     - under 30 minutes on 8 cores, under 100 minutes on 2 cores
     - 14.2 minutes on 8 cores with the compiler cache warm from an earlier run, not measured on 2
       cores or with a cold cache
     - ``.ci/run``

The memory interface alone reaches 93% read data occupancy with a 50-cycle memory (unit test
``mem_if``), so the shortfall lies upstream of it. With 16 miss-status registers per locator and
two locators per port, 85% needs a register lifetime of at most about 75 cycles. The test
``bandwidth`` now keeps the L1s full, so that every miss also carries an Evict or a WriteBack, and
prints the lifetime split into its parts. FillSent leaves the memory interface three cycles after
the last R beat, against the two cycles of the budget in the Architecture chapter (Memory
bandwidth), because sending the first fill flit from the first R beat would hold a virtual channel
across a gap in R.

The lifetime splits into 12.7 cycles from the locator to the memory interface, 2.0 for AR issue,
51.2 for the memory, 3.1 from the last R beat to FillSent, and 45.8 cycles that a freed register
waits before a waiting miss reuses it. The last part, not the memory side, is what keeps the
registers from being reused within the budget.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``
     - The target above is missed.
   * - ``random_default``, ``random_default_static``, ``random_default_errors``,
       ``random_three``, ``reset_traffic``, ``reset_traffic_small``, ``maint_flush``,
       ``maint_flush_small``, ``maint_reset_small``
     - A snoop for a line reaches the core between the two data beats of that core's ReadShared or
       ReadUnique response to the same line. The L1 agents now hold their response ready low at
       random, which widens the window. The cause in the adapter's snoop ordering is not found
       yet. The unanswered requests that these runs used to end with are no longer seen.
   * - ``random_default`` (seed 2)
     - The locator's migration assertion ``migration_one_done_event`` fails (bankset 2, cycle
       8025). The cause is not found yet.
   * - ``maint_flush``, ``maint_reset``
     - The locator's assertion ``lookup_parity_not_queued`` fails during a full flush. A tag
       parity report whose line is transient is now held and looked up again, and the assertion
       still expects a report never to wait. Which side is right is not decided yet.
   * - ``model_victim_fence``, ``model_parity_fence``, ``model_migration_fence``,
       ``model_release``, ``model_park``
     - Each test first moves a line into the yard of core 0 by private reads. The line stays in
       the hub, so the test fails at its first step (see Migration above).
   * - ``migration_swap``
     - In the default build no migration commits within the test's 3,000 cycles. The same test
       passes in the small build.
   * - ``migration_hub_small``
     - The shared line is already served from the hub before the migration the test expects, so
       the test's first check fails. Whether the test or the placement is wrong is not decided.
   * - ``migration_cancel_small``
     - In twelve trials every migration committed before the demand request reached the
       locator, so no cancellation was seen.
   * - ``locator``
     - In the migration cases (three-bankset build, seed 1, cycle 1379) the answer read for a
       refused start names the slot of the previous refused start. The cause is not found yet.
   * - ``regress_random_*``, ``reset_traffic_quad``, ``set_conflict_three``,
       ``set_conflict_quad``
     - The runs of ``make regress`` have not been run since the fill-path fixes.

Mutants
-------

Row 28 (reset value of the adapter's response lock) survives its test. The lock register feeds
only the mask of response sources, where all ones and all zeros both pass every valid source, and
its next value never depends on itself, so the fault is equivalent. This is argued from the source
and not proved by eqy, and it takes the second of the two waivers in ``dv/mutants_waived.txt``.
The six rows of the locator are skipped, because the locator's unit test fails unmutated.
