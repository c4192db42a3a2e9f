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
       and wired into the top level. A maintenance operation does not cancel a migration, because
       the maintenance engine is not built, and a tag parity report for a migrating line is
       dropped like one for any other transient line. The migration payoff target (at least 20%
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
   * - Protocol model findings not yet in the RTL
     - The protocol models found that the locator must keep one write-back credit for parity
       evictions (otherwise misses holding every credit and a miss waiting for the parity-locked
       way hang together), and that a parity eviction must fence the adapters like any other
       departure. The locator takes a credit for each parity eviction but reserves none, and the
       bank sends no fence on a parity eviction. The bank arbiter's table-full check and the
       locator's table-write bypasses have not been compared with the model's rules.
