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
       move to the hub, and the hub spills its least recently used line. Every cancellation of
       the Protocol chapter is reached at the top level (``migration_cancel_cases``,
       ``migration_source_nack``, ``migration_victim_race``) except a victim report naming the
       swap victim of another slot, which cannot arise because that way is locked from its
       LockVictim on. The locator's check for it is kept as a guard and has no test.
   * - Migration undone by the mover's own Evict
     - An Evict or WriteBack that reaches the locator while its line migrates cancels the
       migration, as the Protocol chapter requires. A core that drops a line soon after the read
       that raised its candidate therefore undoes the move.
   * - Maintenance and migration
     - An OP_MAINT_WAY waits while any migration of a line with the same set index is in flight,
       which is wider than the rule (a LockVictim pending in that bank and set). Test
       ``maint_migration`` runs operations by way and flushes beside a migration of the same set.
   * - ``make coverage``, ``make formal``
     - Not written. No coverage figure or SymbiYosys proof exists.
   * - ``make synth``
     - Eleven of the thirteen units are measured (Implementation chapter), and six of them miss
       333 MHz (see Targets not met). ``router_center`` and ``router_corner`` were not run to the
       end on the current RTL. Not every measured row is from the current RTL, as the
       Implementation chapter states per unit. Timing has no wire load and no repair step other
       than buffers at the inputs of macros, and the shorter ABC script used for ``hub_switch``
       and ``locator`` leaves long chains unbalanced.
   * - ``make pnr``
     - The run of ``mesh_endpoint`` passed synthesis, floorplan, global placement and resizing
       (+286 ps worst setup slack from estimated parasitics) and was stopped in detailed
       placement. No clock tree, routing, hold or DRC result exists.
   * - ``make model``
     - All runs passed when last run as a whole, which takes about 90 minutes on a loaded
       machine, so the target runs outside CI. The maintenance runs (``maint``,
       ``maint_victim``, ``cancel``) and the counterexample runs ``maint_drain`` and
       ``maint_wait`` were run again after the drain rule was added; the whole target was not.
   * - ``make regress``
     - Not run as a whole. Runs made and their results are in the Verification chapter (section
       Long random runs) and under Failing tests below. No build has a long random run that
       passes with every required cover point, because ``full.axi_writes`` is not reached (see
       Weaknesses), and the long runs of the default and three-bankset builds were not made.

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
   * - Worst setup slack at 333 MHz, ASAP7 slow corner, per unit
     - 0 ps or more
     - ``hub_subbank`` -74, ``locator`` -3,536, ``hub_switch`` -816, ``mem_if`` -420,
       ``migration`` -752, ``maint`` -638
     - ``make synth``
   * - CI time
     - under 30 minutes on 8 cores, under 100 minutes on 2 cores
     - 108.7 minutes on 2 cores (``taskset -c 0,1``) with an empty compiler cache, on the shared
       machine under a load average of 3 to 33, with 140 minutes of CPU time. The 8-core time
       was not measured and is estimated at about 25 minutes.
     - ``.ci/run``

The miss registers no longer limit the bandwidth. In the bandwidth test each locator has 7.8 of
its 16 registers in use on average and no miss waits for one, and a register is held 62.6 cycles
from allocation to free. A load takes 247.9 cycles from acceptance to completion, and with 16 L1
lines each core keeps at most 16 misses in flight, so the supply of misses from the cores sets the
figure. About 185 of those cycles lie outside the miss register and are not yet split into the
near probe, the far trip, the fill delivery, the install and the in-order response. Reaching 85%
needs that latency near 150 cycles. Two attempts were made at this target.

Of the units that miss 333 MHz, ``hub_subbank`` and ``locator`` had one RTL change each measured
and a second change in the RTL that was not synthesized again (registered read address of the
flop RAMs, and a per-bit OR reduction of the parity select). No RTL change was tried for
``hub_switch`` (a hub port input to another hub port output in the same cycle), ``mem_if``
(``ep_tx_ready_i`` to the read address of the write-back register file), ``migration``
(``ep_rx_flit_i`` to ``drop_o``, a combinational path whose two port budgets already exceed the
cycle) and ``maint`` (an uncorrectable-error input to the error log register).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``bandwidth``
     - The target above is missed.
   * - ``migration_victim_race``, ``migration_victim_race_small``
     - Design bug. A LockVictim report that names a line and a migration start of the same line
       pass each other in the locator when the report arrives in the cycle in which the start is
       decided. The start was checked one cycle earlier, before the report, and the report sees
       no slot moving that line yet, so neither slot is cancelled. The other slot then commits
       and installs the line elsewhere while this slot is still live, and the source bank answers
       this slot's Lock with OP_NACK although its tag is sound. The copy check reports the line
       valid outside its source way. The stage-2 decision of the lookup does not check the
       migrating state again, the same-cycle victim bypass is off for LockVictim reports, and
       the cancel logic reads only slots that were moving in the previous cycle.
   * - ``random_small_conflict`` (seed 3)
     - The copy check is too strict. A fill's victim way stays locked with the old tag after the
       line's VictimDone until the fill installs, and a new miss on that line may fill it into
       another way of the same bank in that time, as the Protocol chapter (section Fill and
       eviction) allows. The check counts the locked way as a second copy.
   * - ``maint_migration``, ``maint_migration_small``
     - The copy check is too strict. A maintenance invalidation by way that follows a swap's
       Install empties the way before the locator clears its table entry at OP_CMD_DONE, and a
       slot ending in that window fails the check that both of its ways match the table.
   * - ``regress_random_small``, ``regress_migration_small``
     - Pass every check and reach every other cover point, but miss ``full.axi_writes``.
   * - ``regress_random_quad``
     - Seed 11 with the earlier options passed every check and missed
       ``transient.read_from_writeback_buffer`` and ``full.axi_writes``. Not run with the
       conflict sets and write stalls.
   * - ``regress_random_default``, ``regress_migration_default``
     - The 60,000-cycle runs were not made. Trials cut to 8,000 cycles pass every data check and
       reach 22 to 24 of 31 cover points, and the migration trial cancelled no migration after
       its last reset, which that test requires.
   * - ``regress_random_default_conflict``, ``regress_random_three``, ``regress_migration_three``,
       ``regress_migration_quad``
     - Not run.

Weaknesses
----------

- The cover point ``full.axi_writes`` (16 writes of one port waiting for B) is not reached by
  victims and WriteBacks, because each locator keeps one of its write-back credits for parity
  evictions. At most 15 writes of a port wait for B in the small build, 14 where two locators
  share a port. The 16th needs a tag parity eviction while B is held, and the random stimulus
  does not arrange it.
- The race of design review row P8 is reproduced only by the core port unit test ``core_port``.
  No top-level sequence is known to reach it. A top-level sweep of two sharers' stores over 25
  delays and the small random runs never did, and the one route found by reading, an answer from
  a bank that the line has since left by migration, is not tested. That unit test reads the
  adapter's cover signal and reorder-buffer valid bits by hierarchical reference.
- The copy check does not see locks. It allows a second bank copy of a line only in the two ways
  of a committed migration, until two cycles after the slot ends, and then requires both ways to
  match the locator table. Outside migrations, a bank copy that the locator table does not name
  (a victim being evicted, a fill) is compared with the table only at the idle points of the
  migration tests. The sharer check skips the lines of migrations in flight and for two cycles
  after their end.
- After each tag parity fault is armed, the copy checker allows poison on the next four valid
  lines written in that bank, which relaxes the poison check on a few lines in the tests that
  arm faults.
- The migration event counters and the hub-answer counter read locator and adapter ports by
  hierarchical reference, because the block reports neither migration events nor near-probe
  answers on a port or register.
- A tag parity error on an invalid way is never repaired. The locator drops a parity report for
  a way that its table shows empty, and no victim choice takes a way in parity error, so the way
  is lost until reset, and a set whose every way ended so would park every miss to it. Error
  injection flips only valid tags, so no test reaches this; it was found by reading the RTL.
- The write-back buffer pairs the two beats of a write-back by source and line, because the four
  sub-banks of a hub bank share one endpoint and their write-backs can interleave. Only
  ``maint_flush_small`` seed 2 has hit the interleave; no directed test drives it.
- A correctable error is logged on every read of the flipped beat, because reads do not write
  the corrected data back. A line read and then moved logs the error twice.
- The payoff tests run one seed in CI, and Equation 1 leaves out queueing, the in-order response
  wait and the locator trip of far hits, so it lies at about half the measured mean.
- The Protocol chapter says in its migration fields section that a migration way receives no
  other command while its slot waits for OP_CMD_DONE, but its maintenance section lets an
  operation by way follow the Install, and the RTL sends that operation before the bank answers
  the Install. The answers match anyway, because the first OP_CMD_DONE of that bank, set and way
  goes to the slot. One of the two sentences needs rewording.
- A mutant of the locator can recompile most of the locator testbench, because that testbench
  inlines the locator into the model's root class, whose header the fault changes. At ``-O0`` the
  six locator mutants took 378 CPU seconds to build in all. Building unit testbenches without
  inlining made the locator testbench fail its reset check at time 0, so it was not adopted.
- The lint of the three-bankset build waives slang's useless-cast warning, because that build has
  the widest tag and there the casts of a tag to ``MAX_TAG_W`` and to ``TAG_W`` keep its width.
  The lint of every other build keeps the warning.
- The three-bankset and four-bankset builds are simulated only by ``make regress``, which was not
  run as a whole. CI lints and elaborates them and runs their tests in the small build.
- Yosys elaboration of the default build (``make elab``) needs about 8.5 GB, so a CI machine
  with less memory cannot run it.
- The overall cycle watchdog of 2,000,000 cycles takes longer than the 7,200-second wall-clock
  backstop at the default build's speed on a slow machine, so a hang that escapes every
  per-request and per-operation bound would be ended by the backstop first.
- With random initial values, a flop whose asynchronous reset is already asserted at time zero
  sees no reset edge in simulation and keeps its random value until the first clock edge. The
  port monitors therefore start checking at the second clock edge.

Mutants
-------

Row 28 (reset value of the adapter's response lock) survives its test. The lock register feeds
only the mask of response sources, where all ones and all zeros both pass every valid source, and
its next value never depends on itself, so the fault is equivalent. This is argued from the source
and not proved by eqy, and it takes the second of the two waivers in ``dv/mutants_waived.txt``.
