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
     - The engine, the locator's slots and the banks' migration commands are built and wired.
       Private lines move between yards and into their user's yard from the hub, shared lines
       move to the hub, and the hub spills its least recently used line. Three cancellation
       cases have no top-level test that reaches them: a Nack from the source bank, a Nack from
       the destination bank, and a victim report naming a migrating line. The bank answers a
       LockVictim that finds no way with OP_NACK, but making a bank run out of ways needs tag
       parity errors on at least four ways of one set, and no test does it.
   * - Migration undone by the mover's own Evict
     - An Evict or WriteBack that reaches the locator while its line migrates cancels the
       migration, as the Protocol chapter requires. A core that drops a line soon after the read
       that raised its candidate therefore undoes the move.
   * - Maintenance completion
     - MAINT_STATUS.DONE must be raised only after the AXI write response of every write-back the
       operation caused. Test ``model_maint_wait`` finds memory without a cleaned victim line's
       last value at DONE, so this is not yet the case for at least the clean of a line chosen
       as a victim in the same cycle. The cause is not diagnosed.
   * - Maintenance and migration
     - An OP_MAINT_WAY waits while any migration of a line with the same set index is in flight,
       which is wider than the rule (a LockVictim pending in that bank and set). The case has a
       cover point and a model run but no directed top-level test.
   * - ``make coverage``, ``make formal``
     - Not written. No coverage figure or SymbiYosys proof exists.
   * - ``make synth``
     - Three units are measured to the end (Implementation chapter). ``hub_switch`` did not
       finish in over 30 minutes of ABC. ``locator``, ``core_port``, ``mem_if``, ``migration``,
       ``maint``, ``bank_yard`` and the three router shapes were not run to the end at the
       current RTL.
   * - ``make pnr``
     - The run of ``mesh_endpoint`` passed synthesis, floorplan, global placement and resizing
       (+286 ps worst setup slack from estimated parasitics) and was stopped in detailed
       placement. No clock tree, routing, hold or DRC result exists.
   * - ``make model``
     - All 14 runs pass, but the target takes about 90 minutes on a loaded machine, so it runs
       outside CI. The ``counterexamples`` target has not been run as a whole. Nine of its runs
       were made with the present rules and fail as they must.
   * - ``make regress``
     - Not run as a whole since the snoop ordering fix. ``regress_random_small_conflict`` passes
       (seeds 15 and 16, 100,000 cycles each). ``regress_random_small`` seed 11 passes every
       check but misses two cover points, and the runs of the default, three-bankset and quad
       builds have not been run.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best measured
     - Measured by
   * - AXI read data occupancy, all cores streaming misses with full L1s, 50-cycle memory
       (default build)
     - at least 85%
     - 49.9% (port 0), 49.7% (port 1)
     - ``make run.bandwidth.1``
   * - Worst setup slack of the hub sub-bank at 333 MHz, ASAP7 slow corner
     - 0 ps or more
     - -320 ps, ``tx_ready_i`` to the read data register of a flop tag array, measured before
       the change to the room check
     - ``make synth``
   * - CI time
     - under 30 minutes on 8 cores, under 100 minutes on 2 cores
     - 50.9 minutes on 8 cores with a warm compiler cache, 297 minutes of user CPU time, so two
       cores would need well over 100 minutes (not measured)
     - ``.ci/run``

The miss registers no longer limit the bandwidth. In the bandwidth test each locator has 7.8 of
its 16 registers in use on average and no miss waits for one, and a register is held 62.6 cycles
from allocation to free. A load takes 247.9 cycles from acceptance to completion, and with 16 L1
lines each core keeps at most 16 misses in flight, so the supply of misses from the cores sets the
figure. About 185 of those cycles lie outside the miss register and are not yet split into the
near probe, the far trip, the fill delivery, the install and the in-order response. Reaching 85%
needs that latency near 150 cycles. Two attempts were made at this target.

The hub sub-bank's next paths start at the data-stage tag write, which is fed back into the tag
read data and runs through the tag compare and the decision logic (-288 ps at the coherence
engine). About 800 ps of that path is one small inverter that drives 32 loads of the way compare
and was left unbuffered by synthesis.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``
     - The target above is missed.
   * - ``model_maint_wait``
     - Memory does not hold the cleaned victim line's last value at DONE (see Maintenance
       completion above).
   * - ``regress_random_small``
     - Seed 11 passes every check but misses the cover points
       ``transient.read_from_writeback_buffer`` and ``full.axi_writes``.
   * - ``regress_random_default``, ``regress_random_default_conflict``,
       ``regress_random_three``, ``regress_random_quad``, ``regress_random_quad_conflict``,
       ``reset_traffic_quad``, ``set_conflict_quad``
     - Not run since the snoop ordering fix (see ``make regress`` above).

Weaknesses
----------

- The same-cycle race between a snoop decision and an arriving answer (design review row P8) has
  no directed test. Only the adapter assertion ``rob_snoop_between_beats`` guards it.
- The cover point ``full.axi_writes`` is not reached by the random stalls, because stalls that
  hold AW and W keep writes inside the block and stalls of B last at most 600 cycles.
- With migration enabled, a random tag parity flip allows poison on every line of its bankset in
  the reference model, because the model places a line only by its static bank.
- The testbench's copy check cannot see locked ways, so during a swap it enforces at most two
  bank copies of a line. Exactly one copy is enforced in the locator table every cycle, and in
  the banks only when no migration is in flight.
- The delayed-probe test and the hub-answer counter read adapter and locator ports by
  hierarchical reference.
- A correctable error is logged on every read of the flipped beat, because reads do not write
  the corrected data back. A line read and then moved logs the error twice.
- The locator table's same-cycle write bypass is checked against the locator testbench's copy of
  the table, but no directed case times a victim report into the compare cycle of a lookup.
- The payoff tests run one seed in CI, and Equation 1 leaves out queueing, the in-order response
  wait and the locator trip of far hits, so it lies at about half the measured mean.

Mutants
-------

Row 28 (reset value of the adapter's response lock) survives its test. The lock register feeds
only the mask of response sources, where all ones and all zeros both pass every valid source, and
its next value never depends on itself, so the fault is equivalent. This is argued from the source
and not proved by eqy, and it takes the second of the two waivers in ``dv/mutants_waived.txt``.
