Known Issues
============

This list holds every test that fails, every target that is not met and every feature that is not
complete in this release, with its reason. A test on this list stays in the suite and keeps
running. Each failing test named here has a row in ``dv/known_issues.txt`` that gives the failure
it expects, and the summary counts a run of the test as known only when it fails with that failure
alone (Verification chapter, section Make targets). The target and cover checks of these tests
fail the run after its read-back and end-of-test checks, so a data error in the same run is
reported as an unexpected failure.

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
   * - ``make coverage``
     - Runs in CI from the small-build runs of ``make test`` and covers the small build alone.
       ``.ci/run`` with coverage was measured on this release on 2 cores (README, section
       Measured results).
   * - ``make formal``
     - Proves the FIFO, the credit counter, the round-robin arbiter, both forms of the mesh VC
       buffer, the core port's reorder buffer, the locator's credit unit and the safety properties
       of the locator's migration slots (Verification chapter, section Formal proofs).
       The reorder buffer is proved at 2 slots and simulated at 4, and the proof at 4 slots did
       not finish within its 900 s time-out. Its harness never lowers a grant or takes a snoop,
       and its progress bounds count only cycles in which the core is ready and no snoop waits.
       The whole locator is proved to a depth only (see Locator proof with its lookup). There is
       no proof of the bank, the migration engine or the coherence protocol at the RTL level.
       The VC buffer proof checks the fields that its sender sets rather than every bit of a
       flit, and the arbiter's bound holds only for a user that advances it.
   * - Migration proof
     - The safety properties of the migration slots are proved unbounded by induction, with one
       set of two banks, three lines and two of the four slots. The bound on each slot is not
       proved. The proofs at depth 15 (``make formal``) and 18 (``make formal-long``) lie below
       it, and a PDR run found a slot that ends after 49 cycles, one more than BOUND (48), through
       a wait that the design intends. A PDR run with BOUND 64 did not finish within 1,200 s, so
       no larger bound has been proved or refuted, and ``formal_locator_migration`` still checks
       48. The lookup, the table, the banks and the engine are models in the harness.
   * - Locator proof with its lookup
     - The whole locator (lookup, table, miss registers, conflict queue, migration slots and the
       units around them) is proved against two abstract banks to depth 12 in ``make formal`` and
       to depth 13 in ``make formal-long``, the deepest bound reached, and not unbounded. That
       depth reaches the first misses but no migration, so the migrating-line part of the
       properties is checked only by ``formal_locator`` and ``formal_locator_one_way`` in
       simulation and, for the slots alone, by the migration proof. Two attempts to close the
       proof failed. Induction over 4 steps fails its induction step on ``read_for_yard`` from a
       start state that no reset reaches, and an ABC PDR run of the safety properties reached
       frame 21 and did not finish within its 2,400 s time-out. The proof would need
       strengthening invariants that tie the harness's answer queues and bank model to the
       lookup, the conflict queue, the miss registers, the command FIFOs and the migration slots,
       and none have been written. A deeper bounded run does not fit ``make formal-long``,
       because its last step alone took about 10 minutes at depth 13. The request bound (BOUND
       128) is neither proved nor refuted, because ``cm_locator_bound`` (ABC PDR) did not finish
       within its 600 s time-out, so deliberate fault row 25 (a request that never replays) is
       caught by the simulation test alone and ``make formal-faults`` reports it missed. The
       harness leaves out dirty victims, tag parity reports, maintenance, static placement and
       requests from other cores, and the proof runs with two table sets, below the product's
       range (Verification chapter, section Locator proof).
   * - ``make synth``
     - All thirteen units are measured on the RTL of this release (Implementation chapter,
       section Results). Twelve meet 333 MHz, and ``hub_switch`` misses it (see Targets not met).
       Timing has no wire load and no repair step other than buffers at the inputs of macros, and
       the shorter ABC script used for ``hub_switch`` and ``locator`` leaves long chains
       unbalanced.
   * - ``make pnr``
     - ``mesh_endpoint``, ``maint``, ``migration`` and ``bank_data`` pass (Implementation
       chapter, section Layout). The ``mesh_endpoint`` figures predate the hold repair margin and
       were not measured again. ``edge_node`` (48,329 cells) fails after two attempts (see
       Targets not met). ``core_port`` (57,818) and ``mem_if`` (60,630) fit the machine and have
       not been laid out yet. ``core_port`` and
       ``mem_if`` hold macros, and ``bank_data`` needed 13.8 GB in detailed routing for 16,274
       cells, so their memory is not known in advance. The yard bank at 32 KiB takes 211,590
       cells with 17 macros after the flow's synthesis, mostly the tag arrays held in flops, and
       does not fit. The routers, the locator, the hub sub-bank and the hub switch take more than
       80,000 cells each in ``make synth``, were not synthesized by the flow and are counted as
       not fitting. ``bank_data`` (the data array of a yard bank with 12 macros, 13,282 cells)
       exists for ``make pnr`` only, and its power grid left two warnings that were not examined
       (no via from one M4 power pin of a macro, vias from one M5 stripe removed). The gate-level
       checks (``make gates``) exist for ``mesh_endpoint`` alone. Its routed netlist passed the
       reset check, and only the synthesized netlist ran in ``tb_top``.
   * - ``make model``
     - All 16 runs passed before the early write-back credit of design review row R20 changed the
       message model. They were made in one ``make -k -j2 -C model WALL_FACTOR=8 COMPILE_LOCK=
       model`` at a load average of 15 to 19, which took 56 minutes together with eleven
       counterexample runs. The pipeline model's locator run, which had reached its limit of 300 s
       of processor time after about 1,340,000 of its 1,411,435 states, was cut down to 262,702
       states with the same properties, with migration starts no longer limited to one, and now
       takes 62 s of processor time (Models chapter, section Size of the locator run). The
       counterexample runs give_once, fill_id, wb_credit, inv_ordered and sharer_unique and the six
       pipeline model counterexample runs fail as required, the inv_ordered run on another property
       than the one the Models chapter names (section Findings), and its trace was not read. The
       other fifteen message model counterexample runs were not made again. Neither model holds the
       far request credits (LOC_REQ_CREDITS, 4), because the message model takes a far request into
       the locator without a credit or a queue limit and the pipeline model takes arrivals at the
       lookup as inputs. After the change of row R20 only the evictions, displaced, victim and
       maint_victim runs and the wb_credit counterexample were made. The evictions run passed only
       with ``TIME_LIMIT=900``, three times the 300 s of processor time that a run is given by
       default. With the default limit it stopped in its liveness check after a state search without
       an error, so ``make model`` with its default settings fails on it until the run is cut down.
       The other twelve runs were not made again after the change.
   * - ``make regress``
     - Run as a whole on this release with ``make -k -j4 regress``: 82 runs, every long random run
       of the default, small, three-bankset and four-bankset builds under both placement
       policies, with and without migration, and every directed and full-length run of
       ``dv/regress.list`` (Verification chapter, section Long run results). Every run passes
       with every required cover point except ``bandwidth_static`` (see Failing tests). The
       first run of ``regress_migration_quad`` seed 21 stopped at cycle 28,006 on the copy check
       of the testbench, which did not allow for a refill that the bank installs beside its
       line's locked victim way before the victim report reaches the locator. The check was
       corrected to await the table entry within the request bound, and seed 21 passes on the
       quad build. The other builds were not rebuilt with that correction and their runs were
       not repeated. The directed runs pin static placement, which they were written for, and
       two of them (``model_inv_ordered`` and ``model_wb_credit``) fail by design when
       ``+placement=local`` overrides it, because their lines are chosen by static bank.


Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best measured
     - Measured by
   * - AXI read data occupancy, all cores streaming misses with full L1s, 50-cycle memory, every
       bank set full of valid lines so that every fill evicts (default build)
     - at least 85%
     - 75.2% (port 0), 75.5% (port 1) on this release after two attempts, and 75.6% and
       75.4% before the center port registers of the hub switch
     - ``make run.bandwidth_full.1``
   * - The same stream into empty ways with the static placement policy (``bandwidth_static``)
     - at least 85%
     - 54.5% (port 0), 54.5% (port 1), measured before the fixes of design review rows R16, R17
       and R19
     - ``make LIST=regress run.bandwidth_static.1``
   * - Step ``allocation to AR handshake`` of ``make run.bandwidth.1``, against its budget in
       design review row R18
     - 3 cycles
     - 3.4 mean, 4 at the 90th percentile
     - ``make run.bandwidth.1``
   * - Worst setup slack at 333 MHz, ASAP7 slow corner, per unit
     - 0 ps or more
     - -78.4 ps in ``hub_switch`` (365,803 cells) after two attempts, on the refill of a turn
       register. The other twelve units meet.
     - ``make synth.hub_switch``
   * - Layout of ``edge_node`` of the small build at 333 MHz: every net routed, no router DRC
       violation, no negative setup or hold slack at WC and BC
     - passes ``make pnr``
     - two attempts, neither finished. Best: the second reached detailed routing, with a worst
       setup slack of -145.5 ps at WC after global routing (total -95,347 ps)
     - ``make pnr PNR_UNIT=edge_node``

The edge node has about 9,100 ports and 48,329 cells after the flow's synthesis, so its pins,
not its cells, size its die (Implementation chapter, section Layout). The first layout, at the
shared core utilization of 40%, stopped at pin placement, because the die's edge was too short
for the pins (about 874 um of perimeter needed). The second, with a utilization of 12% for this
unit alone (51,230 um2 of core), placed, built the clock tree and routed globally, then was killed
by the system at 20% of detailed routing, when the router had reached 23.8 GB, all the memory of
the machine (a 2-core ``.ci/run`` ran beside it). After global routing its worst setup path at WC
ran from a core flit input (``core_tx_flit_i``) straight to a yard flit output
(``yard_rx_flit_o``), a path that passes the unit with the fabric budget at both ends. It was
not repaired. A die sized by its pins stretches such pass-through paths
across the unit, which ``make synth.edge_node`` (+142 ps, no wires) does not see.

The hub switch met the clock with +94.5 ps in a form that offered a flit of every class at every
source, which took 607,339 cells. Its rework to one flit per source and cycle missed by 210 ps,
and the second attempt, which registers the flit that each center port chooses, misses by
78.4 ps with 365,803 cells (``make synth.hub_switch``, Implementation chapter, section Timing
changes). The ten worst endpoints all run from a center port's flit through the intake arbiter
and the refill of a turn register to the ready outputs. Taking the refill out again would remove
that path, and that form was not synthesized.

The stream with every bank set full (``make run.bandwidth_full.1``) misses its target after two
attempts. The first was the set of changes of design review rows R15 to R19, after which the
ports reached 75.3% and 74.8%. The second was the early write-back credit of row R20, after which
they reached 75.6% and 75.4%, the best figures measured. The center port registers of the hub
switch, added after it, leave 75.2% and 75.5% on this release (seed 1). The step table, the miss register table and
the load table at the end of this section show where a load spends its time and which points of
the fabric are busiest.

With local placement, the command credit in the victim report, the locator's two switch sources, the
read at allocation, fill forwarding, the second adapter intake and the balanced switch ports, the
stream into empty ways reaches 98.4% and 98.3% (``make run.bandwidth.1``), and a load takes 126.5
cycles from acceptance to release. When every fill evicts a valid line, a load takes 166.4 cycles
(``make run.bandwidth_full.1``). Every adapter's reorder buffer holds 31.0 of its 32 entries, half
of them loads and half the Evicts that the full L1s send with them, so a core keeps about 16 loads
in flight, and 85% needs a load to take at most about 150 cycles. The steps that grow against the
stream into empty ways are the fill's way from the memory interface to the bank (28.3 cycles from
the first R beat against 14.7), the wait for older responses in the reorder buffer (23.6 against
6.3), the far request's trip to the locator (16.6 against 12.0) and the wait for a miss register
(8.2 against 7.0). The memory corners' local ports are held by the fabric in 30% and 31% of cycles,
and a line waits 11.6 cycles from its last R beat to FillSent against 2.7 into empty ways. Every
miss sends four flits into its locator (the far request, the victim report, the VictimDone and the
fill-buffer credit) against three into empty ways, and the four locator intakes are the busiest
points of the fabric at 0.753 to 0.757 flits per cycle, 0.85 when scaled to the target. The
locator's flits of the response class share the center routers' buffers with the fills that cross
the hub region (those of cores 4 and 5 from memory port 0 and of cores 0 and 1 from memory port 1),
which is the likely way from the locator intake to the corner waits. That link was read from the
loads and was not traced flit by flit.

The write-back credit of a clean victim that no L1 holds in E or M now returns with the victim
report (design review row R20). Before that change a locator's 16 miss registers held 1.94 misses
waiting for a write-back credit, an Allocate left 13.9 cycles after allocation and the VictimDone
came 6.5 cycles after FillSent on average. With it these are 0.35 misses, 3.6 cycles and 3.2 cycles,
and a miss waits 8.2 cycles for a register against 10.9, but the occupancy rose by only 0.3 and 0.6
points, because the load latency is held by the fabric. A further change must take a flit per miss
off the locator intake, for example a victim report that also says done when the victim needs
neither snoops nor a write-back, sent once its probe fence is answered. None was made. The steps of
a load and the ten busiest points of ``make run.bandwidth_full.1`` on the RTL before the center
port registers of the hub switch are given below.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step of a load (``make run.bandwidth_full.1``)
     - Mean
     - 90th percentile
   * - acceptance to near probe sent
     - 2.8
     - 6
   * - acceptance to yard answer
     - 8.3
     - 13
   * - acceptance to hub answer
     - 26.4
     - 41
   * - later near answer to far request sent
     - 4.5
     - 11
   * - far request sent to locator input queue
     - 16.6
     - 29
   * - input queue to lookup
     - 0.4
     - 1
   * - lookup to miss register allocation
     - 8.2
     - 22
   * - allocation to AR handshake
     - 3.4
     - 4
   * - AR to first R beat
     - 51.5
     - 54
   * - first R beat to fill flit at the bank
     - 28.3
     - 55
   * - fill at the bank to install
     - 3.5
     - 4
   * - arrival at the adapter to release in order
     - 23.6
     - 63
   * - acceptance to release
     - 166.4
     - 216
   * - far request credit, request sent to credit back
     - 23.2
     - 36

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part of the miss register lifetime (``make run.bandwidth_full.1``)
     - Cycles
   * - allocation to Allocate issue
     - 3.6
   * - allocation to the memory interface, and AR issue
     - 1.4 and 2.1
   * - memory, AR to last R beat
     - 53.2
   * - last R beat to FillSent
     - 11.6
   * - FillSent to free, all of it waiting for VictimDone
     - 3.2
   * - free to reuse by the next miss
     - 13.2
   * - allocation to reuse
     - 84.7

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Busiest point (``make run.bandwidth_full.1``)
     - Flits per cycle
     - Scaled to 0.85 lines per cycle
   * - locator 2 intake
     - 0.757
     - 0.852
   * - locator 0 intake
     - 0.756
     - 0.851
   * - locator 1 intake
     - 0.754
     - 0.848
   * - locator 3 intake
     - 0.753
     - 0.848
   * - link from core 5 (1,3) to center (1,2)
     - 0.691
     - 0.777
   * - link from core 0 (1,0) to center (1,1)
     - 0.682
     - 0.767
   * - link from core 1 (2,0) to center (2,1)
     - 0.679
     - 0.764
   * - link from core 4 (2,3) to center (2,2)
     - 0.678
     - 0.763
   * - link from memory 1 (3,3) to core 4 (2,3)
     - 0.655
     - 0.737
   * - link from memory 0 (0,0) to core 0 (1,0)
     - 0.655
     - 0.737

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Test
     - Expected failure
     - Reason
   * - ``bandwidth_full``
     - memory bandwidth target missed
     - The target above is missed.
   * - ``bandwidth_static``
     - memory bandwidth target missed
     - The target above is missed under the static placement policy, which cannot carry the
       stream (design review row R15). The run is kept under ``make regress`` for comparison.
   * - ``snoop_answer_small``
     - no round reached the cycle in which a snoop meets the first answer
     - No round reaches the cycle in which the first answer to a request meets a snoop to its
       line (cover point ``snoop_meets_answer``, design review row P8). Sweeps of 480 rounds over
       every request pair, line place and delay (options ``+kinds=15 +places=31 +span=24``), with
       migration at its reset settings (``+migration``) and without the burst (``+burst=0``), and
       of 320 rounds with a burst of 16 over 40 delays, did not reach it either. By reading the
       RTL, no top-level sequence reaches that cycle (design review row P8).
   * - ``snoop_parity_small``
     - no round reached the cycle in which a snoop meets the first answer
     - The route of design review row P8 through a migration and a parity eviction is taken in
       every round, but the far bank's answer reaches core 0 49 to 59 cycles before the
       OP_INV_ORDERED (seed 1, 12 rounds), so the answer never meets its ordering cycle (cover
       point ``snoop_meets_answer``). A burst of 12 far hits to the far core's other yard bank,
       from 8 cycles before to 14 cycles after the request, did not move the arrival.

Weaknesses
----------

- The locator testbench bounds the wait of an Allocate behind lookup commands in one directed case,
  with the Allocate's credits free and no migration command waiting. The wait behind migration
  commands, which go first at the command port, has no bound, and no test measures it.
- Most directed top-level tests pick their lines by static bank and run with the static policy.
  At the top level, local placement, the reset value, is exercised by the random tests, the target
  tests, ``smoke``, ``alias``, ``regs``, ``counters``, ``migration_config`` and the reset tests,
  and the locator's unit test checks both policies. The directed tests were not run under local
  placement.
- The protocol models fill each line into a fixed bank and were not run again after local
  placement and the read at allocation. A fill bank that depends on the requester is not
  modelled. Fill data ahead of its Allocate is the model case of design review row R4.
- Under local placement the misses of one core to one bankset share the four fill buffers of its
  yard bank. Misses whose read waits for a fill buffer keep their miss-status registers, so one
  core can hold most registers of a locator while other cores' misses wait for one. They progress
  as installs return fill buffers, but no test measures the wait.
- The fabric load table of the Verification chapter (section Fabric load) was measured on the
  RTL before local placement and the second adapter intake, when the adapter had one intake and
  its local-path part was told by the flit's source. ``tb_link_load`` now counts the mesh and the
  local intake of every adapter as points of their own, and the load table of ``make
  run.bandwidth_full.1`` in this chapter is from the present RTL.
- The fabric load scaled to 0.85 lines per cycle assumes that the flits per line stay as
  measured at the lower rate, so the scaled figures are an estimate and not a measurement.
- ``bandwidth_full`` pairs each victim report with the command pending in its bank endpoint and
  set. A report that finds no command, or a command that finds one still pending, fails the test,
  so a change of the rule of one pending choice per bank and set will show as such a failure
  rather than as a fill that did not evict.

- Design review row P11 (held parity reports whose wait has ended, with every hold taken) is
  reproduced only by a directed case of the locator's unit test. No top-level test is known to
  hold a parity report. A bank sends the victim report of a fill, and its OP_VICTIM_DONE for a
  valid victim, before it installs the line, and the memory interface sends FillSent before the
  fill data leaves for the bank, so the fill's miss register is normally freed before a near
  probe can find a flipped tag in the new line. A held report needs a maintenance operation or
  migration of a line whose tag already fails parity.
  With ``+trace_locator``, ``parity_fill_small``, ``model_parity_wait``, ``model_parity_fence``,
  ``parity_flood_small``, ``parity_empty_inflight`` and ``migration_steps`` in the small build
  (seed 1) and ``regress_migration_small`` seed 21 held no report, nor did six runs of the small
  build's random test with the options of ``regress_random_small`` but 30,000 cycles and no
  resets (seeds 1 to 6, 114 reports). The top-level testbench does not count
  ``parity_taken_from_full_holds``.
- Design review row P13 (a near probe behind a Lock, parity eviction or maintenance invalidation
  of its line) has no top-level test that fails without its change, and no assertion or cover
  point in the bank. Only the bank unit test times out without it. With the change withdrawn,
  ``random_small_set``, ``random_small_shared``, ``set_conflict_small``,
  ``refill_conflict_small``, ``random_small``, ``random_small_migration``,
  ``migration_random_small``, ``probe_fence_small`` and fourteen directed maintenance, fence,
  parity and migration tests of the small build still pass.
- No top-level test reaches the reorder buffer case that the formal harness found (a full buffer
  whose oldest request has been delivered and still waits for a near Miss, which the fetch
  delivered a second time before the fix). The fix is checked by the proof and ``formal_rob``
  alone.
- The port delays of ``make pnr`` start at the clock pin of one register of the unit, so hold at a
  port holds only if the register on the other side sees the clock no earlier than that register
  does. The skew between units of a top-level clock tree is not known, and the hold slack of a
  port (+5.0 ps at BC for ``mesh_endpoint``) is all the margin there is.
- The top-level gate-level test models every cell by its Liberty function in Verilator, which has
  no unknown values. Unknown values pass through the PDK's own cell models only in the Icarus reset
  test, with idle inputs.
- The migration engine's cancel input (``cancel_i``) only sets its cancel register, which only
  assertions and a cover point read, so synthesis removes both and the engine acts on no
  cancellation. Whether the engine needs it was not examined.
- With a register for every flit that turns inside the hub switch (one more cycle between the
  locator, the hub sub-banks and the migration engine), ``migration_random_small`` seed 1 failed
  the copy check at the end of a migration commit of another line of the same set: way 15 of yard
  bank 2 held a line that the locator table did not name. A fill that installs into a way emptied
  by a Release before its victim report reaches the table gave the same message, and the check
  now accepts it while the table names the line there within the request bound. That form was
  withdrawn. With the present turn registers, one for each source, ``migration_random_small``
  passes on seeds 1 and 2 with the present check.
- The cover point ``full.axi_writes`` (16 writes of one port waiting for B) is hard to reach with
  victims and WriteBacks, because each locator keeps one of its write-back credits for parity
  evictions. The last writes need tag parity evictions while B is held, which ``+stall_parity``
  arranges. On this release every long run of ``make regress`` that requires the point reaches it.
  In CI only ``random_small_stall_parity`` reaches it among the random runs, so there the point
  depends on the timing of one random run. The directed tests ``axi_writes_full_small`` and
  ``axi_writes_full`` reach it (design review row P16).
- The random runs of the builds with 16 miss registers reach ``full.miss_registers`` only with
  ``+read_stalls``. On this release every long run of ``make regress`` that requires the point
  reaches it, and the runs under static placement, which do not require it, held at most 12 or
  13 reads of one bankset. The directed tests ``miss_registers_full`` (default build, 16 of 16
  reads of bankset 0) and ``miss_registers_full_three`` pass.
- The directed test ``state_holders`` for the points ``state.ReadShared.I.S``,
  ``state.ReadShared.I.E`` and ``state.ReadUnique.I.E`` passes in the small build
  (``state_holders_small``), the default build and the three-bankset build
  (``state_holders_three``), seed 1 each.
- The memory check of the reference model prints words 0 and 4 of the two lines it compares, so
  a mismatch in another word shows two equal-looking values.
- The coherence engine's assertion ``engine_second_dirty_answer`` sees the answers of one job
  only. An L1 that returns WriteBack data a second time is caught when that answer meets another
  dirty answer in its job, as in ``stale_writeback_small`` and the runs of design review row P15.
  A second answer that is the only dirty answer of its job, for example in a parity eviction after
  the line's newer data reached the L2 by a Pull, looks like a fresh answer to the L2, and only
  the memory check of the reference model would find the lost store. The L1 agent keeps the rule,
  so no test drives such an answer.
- The message model holds a WriteBack on the request channel and a snoop at the core only in
  its coherence and parity runs. Its evictions run has neither wait, because with both it came
  too close to the time limit of a run (Models chapter).
- The race of design review row P8 is reproduced only by the core port unit test ``core_port``.
  No top-level sequence is known to reach it. A top-level sweep of two sharers' stores over 25
  delays, the small random runs and ``snoop_answer_small`` (see Failing tests) never did. The
  route through a migration, an answer to a forwarded request from a bank that the line has
  since left, was traced by reading. A sharer Invalidate cannot take it, and an OP_INV_ORDERED
  can only if link contention holds that answer from the migration's lock until the new home's
  parity eviction has sent its fence. ``snoop_parity_small`` arranges the route, and there the
  answer arrives about 50 cycles ahead of the OP_INV_ORDERED (see Failing tests). The unit
  test reads the adapter's cover signal and reorder-buffer valid bits by hierarchical
  reference, and ``snoop_answer_small`` counts the same signal in every core port.
- The copy check does not see locks. It allows a second bank copy of a line in the two ways of
  a committed migration, until two cycles after the slot ends, and in a fill's victim way while
  the locator table names the new line there, for at most the request bound (20,000 cycles).
  Such a locked victim way is also allowed beside the source way of a migration of the same line
  before its commit, because the line may be filled again and start a migration before the fill
  that took its old way installs. At the end of a migration slot it also allows a line in one of the slot's ways that the table
  does not name there yet, for at most the request bound, because a fill may install into the
  way that the slot's Release emptied before its victim report reaches the table. A
  stale copy in such a way that the bank could still serve is not told from a locked one, and a
  fill installed in the wrong way leaves the old copy allowed until that bound. Outside
  migrations, a bank copy that the locator table does not name (a victim being evicted, a fill)
  is compared with the table only at the idle points of the migration tests, so a stale copy
  left by a lost invalidation is found only when its line gets a second copy. The sharer check
  skips the lines of migrations in flight and for two cycles after their end.
- A migration way that the bank emptied after the commit while the locator table still names its
  line is accepted at the end of the slot, and the table must clear the entry within the request
  bound. The check does not tell a maintenance invalidation from a parity eviction or from a lost
  write in that window.
- The reference model keeps one value per line, so it cannot check an uncorrectable data error in
  an L2 copy while an L1 keeps a clean S copy, and the random tests arm no uncorrectable errors.
  A reported uncorrectable error requires poison only in requests accepted after the report, and
  the requirement ends when an L1 returns data for the line, which the model records when the
  agent sends the data rather than when the bank writes it.
- The migration event counters, the hub-answer counter and the count of the snoop units' cover
  point ``snoop_meets_answer`` read locator and adapter signals by hierarchical reference,
  because the block reports neither migration events, near-probe answers nor that cycle on a
  port or register.
- Design review row P14 (a parity report ahead of its way's OP_CMD_DONE) is reproduced at the
  top level only as far as the order. Without the fix ``parity_overtake_small`` sends reports one
  or two cycles ahead of the OP_CMD_DONE and stops on the assertion, but the locator took each of
  them after the OP_CMD_DONE. The dropped report and the retries that follow it were reached by no
  test, because that needs longer backpressure on the bank's response port than any test applies.
- A parity report that waits in the locator's report queue or hold behind the parity eviction of
  its own way is looked up after the eviction has emptied the way, and starts a repair. The bank
  leaves a sound way alone, but if the way was filled again in the meantime and that line took a
  new tag fault, the repair removes the line while the locator table names it. A bank reports a
  way again only after the eviction or repair of its earlier report has ended, and the second
  report follows that OP_CMD_DONE to the locator.
  The locator testbench reached the stale repair of a sound way while its bank model reported
  every Retry, and reaches none in seeds 1 to 24 since the model follows the bank's rule. No test
  reaches the second fault.
- The random tests arm only data flips and tag flips on valid tags. A tag flip on an empty way is
  armed only by directed tests.
- The message model breaks the invariant that every cached copy has its sharer bit set when a run
  allows both a migration and a tag fault on a valid line. The hub's E grant to a core is still
  queued when the line moves to the yard and is evicted there for a tag fault, and the
  OP_INV_ORDERED from the yard reaches the core before the grant, so the core keeps a copy that no
  sharer bit names. No existing run allows both, the repair_move run allows faults on empty ways
  only. The RTL takes the same sequence in ``snoop_parity_small``, with the grant coming from a
  far yard bank, and there the grant arrived 49 to 59 cycles before the OP_INV_ORDERED in every
  round. A grant that arrived after it would be installed by an L1 that has just answered the
  Invalidate, because the adapter delivers an OP_INV_ORDERED at once to a request with no answer
  yet, and that L1 would then keep a copy that no sharer bit names. No test has held a grant
  that long.
- The write-back buffer pairs the two beats of a write-back by source and line, because the four
  sub-banks of a hub bank share one endpoint and their write-backs can interleave. Only
  ``maint_flush_small`` seed 2 has hit the interleave; no directed test drives it.
- A correctable error is logged on every read of the flipped beat, because reads do not write
  the corrected data back. A line read and then moved logs the error twice.
- The payoff tests run one seed in CI, and Equation 1 leaves out queueing, the in-order response
  wait and the locator trip of far hits, so it lies at about half the measured mean.
- A mutant of the locator can recompile most of the locator testbench, because that testbench
  inlines the locator into the model's root class, whose header the fault changes. At ``-O0`` the
  six locator mutants took 378 CPU seconds to build in all. Building unit testbenches without
  inlining made the locator testbench fail its reset check at time 0, so it was not adopted.
- The lint of the three-bankset build waives slang's useless-cast warning, because that build has
  the widest tag and there the casts of a tag to ``MAX_TAG_W`` and to ``TAG_W`` keep its width.
  The lint of every other build keeps the warning.
- The three-bankset and four-bankset builds are simulated only by ``make regress``. CI lints and
  elaborates them and runs their tests in the small build.
- Yosys elaboration of the default build (``make elab``) needs about 8.5 GB, so a CI machine
  with less memory cannot run it.
- The overall cycle watchdog of 2,000,000 cycles takes longer than the 7,200-second wall-clock
  backstop at the default build's speed on a slow machine, so a hang that escapes every
  per-request and per-operation bound would be ended by the backstop first.
- With random initial values, a flop whose asynchronous reset is already asserted at time zero
  sees no reset edge in simulation and keeps its random value until the first clock edge. The
  port monitors therefore start checking at the second clock edge.
- A hub switch source holds its chosen class while that flit waits for the round robin of its
  center port, and moves on when the credit of the class runs out. The response class can
  therefore wait behind the round robin of another class, never behind a class without credit.
  No assertion bounds that wait, and the mesh testbench checks it only through its 2,000-cycle
  delivery bound.
- The hub switch keeps a second copy of every arbiter whose grant selects a flit. A synthesis
  flow that merges equivalent registers would merge the copies and undo the timing gain.
- ``.ci/run`` on the released tree took 21.3 minutes on 8 cores and 90.7 minutes on 2 cores, each
  alone on the machine (README, section Measured results), so the 2-core run is about 9 minutes
  under its limit. A run of the same tree on 2 cores beside a layout that used the whole memory of
  the machine took 100.5 minutes. Mutant builds take about a quarter of the CPU time of CI.
- The refill arbiter of a turn register in the hub switch has no copy, and its grant drives both
  the flit selection and the source's ready. The agreement of the other arbiters with their
  copies is checked by simulation assertions only, so an upset of one copy's pointer in silicon
  could pair one flit with another's handshake.
- The ready outputs of the hub switch now depend in the same cycle on the ready inputs of the hub
  endpoints. This forms no loop, because every hub endpoint drives its receive ready from a
  register, but no document states that rule for a new endpoint.
- An ordered invalidation is delivered by the adapter at once when its request is unanswered,
  because no answer of its bank can be behind it. Forwarded fill beats leave the bank from their
  own queue, and beat 0 still leaves ahead of any later answer only because of the source order
  of the bank's transmit arbiter (``cm_bank_tx``). No assertion covers that order, and
  ``cm_bank_tx`` has no assertion on its forward source.
- The early return of a clean victim's write-back credit relies on the dirty bit of the victim
  staying clear after the victim report. The directory rows have no parity (only tags do), so an
  upset of that bit would return the credit twice. Only the simulation assertion
  ``mshr_clean_victim_written_back`` checks it. The locator proof sends every victim clean and
  so no longer exercises a credit returned by VictimDone.
- The adapter lowers the grant of an answered request only once its whole response is present,
  where the table of the Protocol chapter says answered. The outcome is the same and cannot hang.
- The hub hit takes 14 cycles (``make run.latency.1``), the whole of its target, so it has no
  margin. The extra cycle comes from the registers at the center ports of the hub switch, and any
  further cycle on the path from a core to a hub sub-bank and back misses the target.
- The coverage exclusions of ``cm_hub_switch.sv`` were taken from a coverage build of the switch
  alone on an earlier form of the file, which showed that the constant functions of the switch
  have line points and no hits outside elaboration. ``make coverage`` was not run on the present
  RTL.
- A tag parity eviction writes back only when an L1 returns data or the directory row is dirty
  (Protocol chapter, section Tag parity). The dirty bit has no parity, so an upset of the dirty
  bit of a line whose tag fails parity loses a store or writes back a clean line. Only the bank's
  simulation assertion ``decide_parity_writes_owed_data`` ties the write to that bit.
- The reference model ties an AXI write to a tag parity eviction through the testbench's probe of
  the tag arrays, not through the ports. A bank that dropped an L1's dirty answer and wrote its own
  older copy would pass the write check when a core was granted the line in E or M after that
  copy, and is caught only at the line's next fill or the final read-back.
- The locator takes migration starts into a two-entry buffer, so that its ready output leaves a
  flop. The proof of the migration slots runs two of the four slots and never fills both entries
  with a third start waiting. No committed test was shown to fill the buffer. A throwaway test of
  the migration unit alone filled it in 12,552 of 20,000 cycles and lost no start.
- The proof of the migration slots by induction (``make formal``) took 223 s and 428 s of wall time
  on a machine with a load average near 29, after the start buffer was added. One run there
  reached the 900 s limit and failed.
- The assertions ``conflict_replay_after_end`` and ``conflict_take_after_end`` of the conflict
  queue run in simulation only, because the formal builds leave out their assertion logic, and
  the whole-locator proof has no maintenance operations. Their note that a wait has ended uses the
  queue's own end condition, so a fault in that condition would escape them as well as the
  design. A miss-status register is taken again at the earliest in the cycle after it is freed,
  which the locator unit test reaches with a clean by address (``directed_maint_retaken``) and
  ``flush_traffic_small`` with the walk of a full flush. The reuse in the cycle of the free is
  reached by no test for the slots of the other kinds.
- ``flush_traffic_small`` cannot send ReadUnique or Upgrade without stores, because the L1 agent
  writes a line whenever it is granted M. The traffic is contended, so only 3 to 34 lines are
  held by L1s when a flush starts. No deliberate fault was run against its checks after a flush.

Mutants
-------

Every row of ``dv/mutants.tsv`` was run by ``make mutants`` in ``.ci/run`` on this release
(Verification chapter, section Mutants). Of the 62 rows, 60 were killed, and the two below survive their tests and are waived in
``dv/mutants_waived.txt``. Both are argued from the source and neither is proved by eqy.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Fault
     - Why it is waived
   * - 28
     - reset value of the adapter's response lock set to all ones
     - The lock register feeds only the mask of response sources, where all ones and all zeros
       both pass every valid source, and its next value never depends on itself, so the fault is
       equivalent.
   * - 63
     - reset value of the read flag of the flop RAM in ``cm_ram_1p`` set to 1
     - The fault changes only the word shown between a reset and the first read after it, and
       that read sets the flag and then the hold register as before. The wrapper's output is
       undefined in that window, because a macro has no reset, and its testbench checks nothing
       there. The users of the wrapper were not checked one by one for a read of the word before
       their first read after a reset.

Forwarded fill and the copy check
---------------------------------

The bank forwards a fill to its requester before the install (Protocol chapter, section Forwarded
fill), and until the install that L1 copy has no L2 copy. The copy check of the top-level
testbench counts such a copy as held by its miss, in the sharer check as well (Verification
chapter, section Testbench). Before that change 56 small-build tests (61 runs) stopped on the
check. A first form of the change, made on a copy of the testbench, skipped every line with no L2
copy. With it the small-build runs of ``make test`` (79 runs of 74 tests, seeds as in the test
list) gave three failures besides those then known.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure with the first form of the change
   * - ``random_small_stall_parity`` seed 12
     - Stopped at cycle 59,332 on the memory check. An AXI read of line 000007326 found stale
       data in memory, about 300 cycles after a tag parity fault on that line was taken and its
       parity eviction began. The cause was not traced. Stale WriteBack data in a parity eviction
       (above) gives the same symptom.
   * - ``migration_source_nack_small``
     - Stopped at cycle 2,096 because the load of the line whose fill waits for a way completed.
       The test expected it to wait, but its fill is forwarded while the Allocate is parked. The
       test now checks instead that the parked line is installed nowhere.
   * - ``migration_locked_victim_small``
     - Stopped at cycle 1,659 on the sharer check. Core 0 held line 0005302f1, and its copy in
       bank 0 way 14 showed no sharer. By reading the test and the check, way 14 was the locked
       victim way of an earlier fill, which keeps the line's old tag until that fill installs,
       and core 0 held the copy forwarded by the line's new fill. This was not traced in a
       waveform.

The runs of ``.ci/run`` whose figures the README gives were made on this release with the present
check and the changed source Nack test. Their three failures were all known issues, so these
three tests, which ``dv/known_issues.txt`` does not name, passed in them. The stop of
``random_small_stall_parity`` seed 12 with the first form was never explained.

The case of four Allocates parked in four sets of one bank, holding every command credit until a
migration's commit frees a way (design review row R17), is built in the bank unit testbench only.
At the top level a way can be taken from a fill only by a tag parity fault, an open transaction or
a migration lock, and the four migrations would have to be held between their locks and their
commits while the four Allocates park, which no top-level sequence of the testbench does yet.

