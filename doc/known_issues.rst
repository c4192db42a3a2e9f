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
