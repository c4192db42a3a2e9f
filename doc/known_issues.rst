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
     - The migration engine, the banks' Lock, LockVictim, Install, Release and Unlock handling,
       migration candidates and the rate limiter are not built. Lines stay in their static bank.
       The banks assert that no migration command arrives. The migration payoff target (at least
       20% lower average latency for the apache-shaped workload, and the ocean-shaped comparison
       with Equation 1) cannot be measured yet.
   * - Maintenance operations and migration
     - A maintenance operation that finds its line migrating must cancel the migration before its
       commit and wait. The lookup treats a maintenance operation like a request, but the
       migrating check and the cancellation come with the migration engine and are not connected
       in this release.
   * - Flush time of the default build
     - The flush time of the default build (8 cores, 4 banksets, 256 KiB) has not been measured.
       The walk alone takes at least 36,864 lookups per locator (9 banks, 16 ways, 256 sets).
   * - ``make coverage``, ``make formal``, ``make synth``, ``make pnr``
     - Not yet written. No coverage figure, SymbiYosys proof, synthesis or layout result exists.
   * - Mutant table
     - 26 of the 30 rows are drawn (infrastructure, memory interface, maintenance, locator, bank
       and mesh). The rows of the core port adapter are not drawn yet.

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
locators and the fill path. A hub sub-bank answers a data hit with two flits on one response port,
so after its four-entry response queue fills it sustains one data hit every two cycles.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``, ``hub_throughput``
     - The targets above are missed.
   * - ``maintenance_small``
     - The full-flush part runs random traffic, and a request stays unanswered until the watchdog
       fires (seed 1, small build, request accepted at cycle 1134), as in the random tests below.
   * - ``random_*``, ``reset_traffic``, ``reset_traffic_small``, ``counters``
     - Under long random traffic with backpressure a request can stay unanswered until the
       watchdog fires (seen for a ReadShared and a ReadUnique in the small build). The cause is
       not found yet.

Weaknesses found by reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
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
