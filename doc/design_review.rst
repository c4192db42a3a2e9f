Design Review
=============

The architecture and then the unit protocol were reviewed by working concrete cases through them
step by step, with operations meeting on the same state, full queues, errors and resets in
mid-operation, and by recomputing the budgets. Every finding below has a failing case, and its fix
is part of the specification. The last column names the test or run that covers the case.

Architecture
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 37 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An Allocate, or the LockVictim of another migration, reaches a bank before a migration's
       Lock and chooses the line that migration is moving. Two slots then commit the same line,
       so one line is duplicated and another is lost.
     - critical
     - Every bank command leaves through the locator's command port. At most one victim choice is
       pending per bank and set, and a Lock waits while one is pending. Every reported victim is
       checked against the migration slots and miss-status registers and cancels a matching
       migration. A bank never chooses a locked way, and a Lock that does not find its line valid
       and unlocked is answered with Nack.
     - bank unit test (a locked way is never a victim, Nack for a locked or absent line), and
       top-level tests ``migration_cancel_cases`` and ``migration_writeback``, in which demand
       requests, a clean and write-backs meet the Lock and the LockVictim of a swap, and
       ``migration_victim_race``, in which a fill or another migration's LockVictim chooses the
       moving line
   * - R2
     - A core's near probe to its yard waits in the yard's queue while the line, just served from
       the hub, moves from the hub into that yard. The delayed probe hits again and grants M a
       second time with stale data.
     - critical
     - The line is fenced before it leaves its bank, so the adapter flushes its near probes for
       the line first (extended to every departure by P3).
     - bank unit test (fence count of every Lock and LockVictim, probes to a locked line), and
       top-level tests ``model_migration_fence`` (hub to yard), ``migration_probe_race`` (yard to
       yard) and ``migration_delayed_probe`` (yard to hub, with the hub probe held behind a full
       transaction table)
   * - R3
     - A victim whose L2 dirty bit is clear, but whose L1 owner holds it in E and has written it,
       is reported clean. Its write-back credit is reused, and the back-invalidation then returns
       dirty data with no buffer entry for it.
     - critical
     - A write-back credit returns early only for an invalid victim, for a victim that the report
       shows clean and held by no L1 in E or M (R20), or with a VictimDone that reports no
       write-back. Otherwise it returns when the data leaves the buffer.
     - top-level test ``silent_victim``, bank unit test, message model run wb_credit
   * - R4
     - A read served from the write-back buffer returns its fill while the Allocate waits behind a
       blocked command. The fill has nowhere to go and the line hangs.
     - critical
     - Every bank has fill buffers credited by the locator. Allocate and fill data carry the fill
       id, and either may arrive first.
     - top-level test ``writeback_hit``, bank unit test (fill before Allocate)
   * - R5
     - A move into an empty way leaves the source slot locked. Sixteen such moves lock a whole set,
       and the next Allocate to it waits forever.
     - major
     - A move with no victim sends Release, which invalidates and unlocks the source slot.
     - bank unit test (move into an empty hub way, then Release), top-level tests
       ``migration_move_small``, ``model_release`` (out of a hub set) and ``migration_writeback``
       (sixteen moves out of one yard set, then sixteen fills to it)
   * - R6
     - With three banksets, bits [7:6] take four values, so two addresses share one bankset, set
       and tag.
     - critical
     - The bankset is the line address modulo 3, computed by a constant reduction, and the tag
       keeps bits [7:6].
     - top-level test ``alias_three``
   * - R7
     - A poisoned line granted M comes back through a Downgrade or a WriteBack without a poison
       bit and is later returned clean.
     - critical
     - Every data beat carries a poison bit in both directions of the core port. Poison is stored
       as a reserved check-bit pattern, carried through every buffer and the AXI USER bits, and
       returned by the L1s with any data it came with.
     - top-level tests ``poison_axi`` and ``poison_inject``
   * - R8
     - A flipped tag bit makes a forwarded request retry forever, or sends a dirty victim to the
       wrong address.
     - critical
     - Forwards and commands name the way. The bank reports the error, and the locator evicts the
       line with the address from its own parity-protected table and an Invalidate to every core.
       The line is written back as a victim is (row P17).
     - top-level test ``tag_parity``, bank and locator unit tests
   * - R9
     - After a reset of the block alone, L1s keep lines in M, so a second writer appears. Memory
       data for a read issued before the reset can match a reused AXI ID.
     - critical
     - The reset covers the coherence domain. The L1s and the AXI slave are reset with the block,
       and requests outstanding at reset are never answered.
     - top-level tests ``reset_traffic`` and ``reset_first_cycle``
   * - R10
     - Two fill flits and a FillSent flit per line through one local port cap a memory port at
       67%, and each center router's single local port must carry about 1.3 flits per cycle.
     - critical
     - Two local ports per memory interface and per center router, and FillSent on a registered
       sideband.
     - top-level test ``bandwidth`` (98.4% and 98.3%, ``make run.bandwidth.1``)
   * - R11
     - With write-back credits held until the B response, a store stream with dirty victims keeps
       memory only about 40% busy.
     - major
     - Buffer data is freed after its last W beat, and a write tracker keeps the address until the
       B response for the read-after-write check. Credits return as in R3.
     - memory interface unit test (read-after-write and replacement); no streaming test with dirty
       victims yet
   * - R12
     - A static-bank table indexed by tag bits alone maps the aligned streams of all cores to one
       bank number, so every fill lands on one edge router.
     - major
     - The table is indexed by tag bits XOR the low set-index bits.
     - top-level test ``bandwidth`` with aligned per-core streams
   * - R13
     - Two near-probe flits through one port, a register stage in the switch and an input stage in
       the bank add three cycles, and one of the two hit-latency targets is missed.
     - major
     - The adapter reaches its yard banks over a local path, tag read and compare share one cycle,
       an idle bank passes a request straight to its macros, and the switch decodes in the cycle
       before the tag macro registers the address. The budget is 6 of 10 and 14 of 14 cycles, since
       the center ports of the switch register their flits.
     - top-level test ``latency``
   * - R14
     - Two data rows per line and a tag write on every hit each halve the rate of a one-port
       macro, so a hub sub-bank cannot accept one request per cycle.
     - major
     - The beats of a line sit in separate macro columns read together, address tags are written
       only on install, eviction and move, and the directory fields that change on hits live in
       1R1W register files or flops.
     - top-level test ``hub_throughput``
   * - R15
     - Under static placement the data of a streaming load crosses the mesh from a far yard bank,
       and seven Evicts in nine go far. At 0.85 lines per cycle the locator intake needs 1.18
       flits per cycle, the busiest edge-to-center links 1.03 and the adapter intake 0.91, so no
       buffer or port added elsewhere brings the loaded miss latency near 140 cycles, and the
       bandwidth test stayed at 55.8% (``make run.bandwidth.1`` on the RTL before the fix).
     - critical
     - Local placement: a miss fills the requester's own yard bank, where the bank picks the victim
       as for any fill. The static bank stays as a second policy, selected by PLACEMENT.STATIC,
       whose reset value selects local placement.
     - top-level test ``bandwidth`` in the default build (98.4% and 98.3%,
       ``make run.bandwidth.1``),
       ``payoff_apache`` and ``payoff_ocean`` with local placement and their ``_static`` runs
       under ``make regress``, random runs with either policy and with a change under traffic,
       the locator unit test with both policies, and ``bandwidth_full``, in which every fill of
       the window evicts a valid line.
   * - R16
     - The center-router port that a source uses is chosen by the parity of its endpoint number.
       That puts cores 1 and 2 on one port of one center router and cores 5 and 6 on one port of
       another, about 1.17 flits per cycle through each at the bandwidth target, while the other
       port of those routers carries no core.
     - major
     - A constant table gives every switch port one core, with the core's adapter and yard banks
       on one port in the eight-core build and on the two ports of their center router in the
       four-core build. The yard banks of half the cores reach each port of a memory corner.
     - mesh unit tests ``mesh`` and ``mesh_small``, which record the cores seen on every switch
       port and the yard banks seen on every memory corner port, and top-level test
       ``bandwidth``
   * - R17
     - A miss sends four response flits through the locator's one intake: the bank's command
       credit, its victim report, the fill-buffer credit and far-request traffic. At 0.85 lines
       per cycle the intake is 0.85 busy even with local placement. Returning the command credit
       in the victim report instead lets BANK_CMD_CREDITS Allocates parked in different sets of
       one bank hold every credit, while the Install or Release that frees one of their ways waits
       behind them at the locator.
     - major
     - A bank returns the command credit of an Allocate or LockVictim that chooses a way inside
       its victim report. An Allocate that parks returns its credit at once in an OP_CREDIT, and
       its later victim report carries none.
     - bank unit test (four Allocates parked in four sets of the yard whose last way a migration
       locks, then the commits that release those ways; with the parked credit kept until the
       victim report, no commit finishes and the traffic does not drain), assertions
       ``subbank_credits_held_range`` and ``subbank_victim_report_carries_credit``
   * - R18
     - At the bandwidth target the locator shares one switch source with two hub sub-banks, 0.97
       flits per cycle. The miss read waits until the Allocate has left the command port, which
       takes 5 of the 8 cycles from allocation to the AR handshake.
     - major
     - The switch takes the locator's request class on one source and its snoop and response
       classes on a second source on the other port of the center router, so the locator can
       send two flits per cycle, and its transmit channels are unchanged. The Read leaves in the
       cycle that the miss-status register is allocated, ahead of the Allocate, which the fill
       buffers allow because fill data may come before its Allocate (R4).
     - mesh unit tests ``mesh`` and ``mesh_small`` (order and delivery of every locator class),
       the locator output figures and step ``allocation to AR handshake`` of the top-level test
       ``bandwidth`` against its 3-cycle budget, and the locator unit test, which fails a Read
       that comes after its Allocate
   * - R19
     - The core's data of a miss waits for the victim to leave and for the install, about 20
       cycles, and the adapter takes the flits of the mesh and of its own yard banks on one intake
       of one flit per cycle, about 0.74 busy at 85% memory occupancy even with local placement.
       Together they put the loaded miss latency over its budget.
     - major
     - The bank forwards each fill beat to the requester as it arrives, with the state that the
       locator grants in the Allocate. The line stays transient at the locator until the register
       is freed and waits at the bank behind the allocation until the install, so no other
       request, snoop, migration or maintenance operation reaches the forwarded copy. The adapter
       takes mesh flits and local-path flits on two intakes of one flit per cycle each, and each
       source uses one intake, so the order per source and class holds. The reorder buffer takes
       an answer on each intake in a cycle, every credit pool takes two returns a cycle, and the
       snoop unit has a snoop and an ordered queue per intake, with an answer on either intake
       counting as answered in the ordering cycle.
     - message model runs with fill forwarding (Models chapter), bank unit test (parked Allocates
       forward before a way is chosen, fills before and after the Allocate), the testbench's copy
       check, which counts the forwarded copy as held by its miss until the install, core port
       unit test ``core_port`` (ordering cases on both intakes and in one cycle), proof
       ``cm_core_port_rob`` with an answer per intake, and the step and load tables of
       ``bandwidth``
   * - R20
     - With every fill evicting a valid line, an Allocate keeps its write-back credit until the
       VictimDone even when the victim is clean and no L1 owns it, so the credit is held through
       the probe fence. A locator's seven credits for misses then run out at about 0.19 misses
       per cycle. In ``bandwidth_full`` (``make run.bandwidth_full.1``) 1.94 of a locator's miss
       registers waited for a credit, the Allocate left 13.9 cycles after allocation, and the
       VictimDone came 6.5 cycles after FillSent on average, which lengthened every register's
       life.
     - major
     - The credit of a valid victim that the report shows clean and held by no L1 in E or M
       returns with the victim report, as the rule of R3 allows. Its locked way can gain no owner
       and no dirty data before it leaves, and its VictimDone returns no credit. The locator
       keeps a bit per miss register for such a victim and asserts that its VictimDone never
       reports a write-back.
     - message model runs evictions (covers of both outcomes), displaced, victim and
       maint_victim, counterexample run wb_credit, locator unit test (reports of clean, owned and
       dirty victims), assertion ``mshr_clean_victim_written_back``, top-level tests
       ``silent_victim`` and ``bandwidth_full`` (``make run.bandwidth_full.1``, 1.94 to 0.35
       registers waiting for a credit, occupancy 75.3% and 74.8% to 75.6% and 75.4%, still below
       the target)

Unit protocol
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 37 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A snoop delivered while the core's granted response still waits in the reorder buffer
       leaves the core's sharer bit set although the core does not keep the line. A later request
       of that core then waits at the bank behind an Invalidate to the same core, which the adapter
       holds until that request is answered.
     - critical
     - The snoop answer carries ``keep``, and the bank clears the sharer bit when it is 0. The
       adapter sets ``keep`` from the lowered grant.
     - bank unit test, top-level test ``keep_race``
   * - P2
     - A miss-status register number is reused while the fill data of its previous use is still in
       the mesh, and the new allocation installs the wrong line.
     - critical
     - Allocate, Read and fill data carry a fill-buffer id, which is freed only after the line is
       installed.
     - bank unit test (fill ids, fill before and after Allocate), top-level tests
       ``fill_id_reuse`` and ``model_fill_id``
   * - P3
     - A near probe held up in a queue hits a second time after its line was evicted and refilled
       into the core's other near bank.
     - critical
     - Every departure of a valid line fences the adapters that near-probe its bank (the yard
       bank's core, or every core for the hub), and the adapter retires a request only after both
       near answers.
     - top-level tests ``probe_race``, ``model_victim_fence`` and ``migration_delayed_probe``
   * - P4
     - The Invalidate of a parity eviction waits at the adapter behind the read that found the
       error, while that read waits at the locator behind the eviction.
     - critical
     - The Invalidate travels in the response class behind the bank's earlier answers
       (OP_INV_ORDERED), and the adapter delivers it at once when its request has no answer yet.
     - top-level tests ``tag_parity`` and ``model_inv_ordered``
   * - P5
     - Write-back credits leak when a victim owned in E proves clean, and when a write-back
       replaces data still in the buffer.
     - critical
     - The credit returns with VictimDone when no write-back was sent, and the memory interface
       returns one at once when it replaces buffered data.
     - top-level tests ``silent_victim`` and ``model_wb_credit``, memory interface unit test
       (replacement)
   * - P6
     - Evicts and WriteBacks fill a 16-entry reorder buffer, so streaming misses cannot keep
       memory 85% busy.
     - major
     - The reorder buffer has 32 entries with a 5-bit ``txn``.
     - top-level test ``bandwidth``
   * - P7
     - A snoop that the adapter delivers ahead of a response, for example with the buffered grant
       lowered while an older response is missing, waits in the snoop output register while the
       core holds its snoop ready low. The older response then arrives, and the core takes the
       lowered response, or its first beat, before the snoop. The core then applies the snoop to
       a grant that the snoop has already lowered, or takes it between the beats of a response.
     - critical
     - While a snoop waits for the core's ready, the reorder buffer holds back the first beat of a
       response to the snoop's line. An assertion in the reorder buffer checks that no snoop is
       taken between the beats of a response to its line.
     - top-level test ``snoop_wait``, whose small form fails on the RTL before the change (the
       core takes its ReadUnique response before the Downgrade that lowered it), random runs
   * - P8
     - The first answer to a request reaches the adapter in the cycle in which a snoop to the
       line is ordered. The snoop sees the request as unanswered and is delivered now, while the
       answer passes straight into the response queue, so the snoop reaches the core in the same
       cycle as the first beat.
     - major
     - An answer arriving in the ordering cycle counts as answered, so the snoop follows the rows
       for answered requests. The snoop unit asserts that it never delivers a snoop in that cycle
       (``snoop_meets_answer_held``) and covers the cycle (``snoop_meets_answer``).
     - core port unit test ``core_port``, which fails without the change in all four request and
       snoop pairs when the answer follows the snoop by one cycle. The assertion of P7 also covers
       the window in every run. By reading the RTL, no top-level sequence reaches the window.

       A sharer Invalidate comes only from the line's home bank while its directory holds the core
       in S. That bank serves the core's Upgrade or ReadUnique only after the core has answered the
       Invalidate. A bank that the line has since left by migration can still have an answer to a
       forwarded request in flight, because a fence waits for near probes only. When it answers an
       Upgrade or ReadUnique, it has made the core the owner in M, and the Install carries the
       directory to the new home, which then sends the core owner snoops. The adapter holds those
       until the answer is in.

       An OP_INV_ORDERED comes only from a parity eviction at the line's home. It follows that
       bank's earlier answers to the core on the response class, and later requests to the line
       wait behind the eviction. An earlier home queues its answer when it serves the request,
       before the migration locks the line there. The OP_INV_ORDERED is sent only after the lock
       data, the Install, a tag read that finds the error, its report, the eviction command and
       the eviction's fence. Every endpoint takes the response class at once, so only link
       contention could hold the answer that long. No run has measured how long contention can
       hold a response.

       Top-level test ``snoop_answer_small`` sweeps a core's read or Upgrade against another
       core's ReadUnique behind a burst of hub hits and requires the cover point. It has not
       reached the window in 32 rounds, nor in 480 rounds of every request pair and line place,
       and is a known failing test.

       Top-level test ``snoop_parity_small`` takes the route through a migration. Core 0 reads a
       line from a far yard bank, the line then moves into core 0's own yard bank with a tag flip
       armed there, core 0's near probes find the flip, and the parity eviction sends
       OP_INV_ORDERED to core 0 over the local path. The route was taken in all 12 rounds of
       seed 1, and the far bank's answer reached core 0's port 49 to 59 cycles before the
       OP_INV_ORDERED, whether a burst of 12 far hits by every core to the far core's other yard
       bank started 8 cycles before the request or up to 14 cycles after it. The burst did not
       hold the answer, so contention would have to add about 50 cycles. The test is a known
       failing test.
   * - P9
     - A tag parity error strikes a way that holds no line. The locator drops the report because
       its table shows the way empty, and no victim choice takes a way in parity error, so the way
       stays out of use until reset. A set whose every way ends so parks every miss to it.
     - major
     - A report for a way that the table shows empty starts a parity repair through a parity
       eviction slot. The bank rewrites the way as empty with correct parity and lets its parked
       victim choices choose again. A report that meets a maintenance operation on its line is
       held until the operation ends.
     - protocol model runs ``repair`` and ``repair_move`` and counterexample ``parity_repair``,
       locator unit test (report of an empty way), bank unit test (an empty way in error refilled
       with the whole set, which kills mutant row 45), top-level test ``parity_repair_small``
   * - P10
     - A bank holds two ways of one set in tag parity error while both parity eviction slots wait
       for a held write-back. Its near probes report the lower way and its retried forwards the
       higher one, and because the bank keeps only the last reported way it sends the two in
       turn. The locator's report queue, sized for one report of every bank, fills, and the report
       of a third way in another bank is dropped. That bank never reports the way again, so a
       request to its line is answered with Retry until the request bound
       (``regress_migration_small`` seed 21 with ``+stall_parity=200`` on the RTL before the fix).
     - critical
     - A bank keeps one report outstanding from its detection until the parity eviction or repair
       of its way, and detects no other way meanwhile. Assertions ``tx_second_parity_report``
       (bank) and ``parity_report_dropped`` (locator) check both halves. The message model takes
       a report into the locator at once and holds at most one parity error, so it does not
       represent the report queue, and its run ``parity`` passes unchanged.
     - top-level test ``parity_flood_small``, which fails without the fix (46 reports instead of
       3, and the load of the dropped way's line unanswered after 8,000 cycles), top-level test
       ``parity_one_report_small`` (two ways of one bank in two sets), bank and locator unit
       tests
   * - P11
     - Both parity report holds take a report whose line is transient, and both waits end. The
       lookup takes a parity report only while a hold is free, in case the report must wait
       again, so neither held report is ever taken. Every later report stays in the queue and
       every request to a way in error is retried until the request bound (the same run as P10,
       where two copies of one report filled the holds).
     - critical
     - A report taken from a hold counts the hold that it leaves as free, because only one report
       is in the lookup at a time. Assertion ``parity_hold_without_room`` checks that a held
       report is written only into an empty hold, and cover point
       ``parity_taken_from_full_holds`` counts takes with every hold full.
     - locator unit test, in a directed case where two banks report ways whose fills are still in
       flight and a third bank reports a resident line while both reports are held. The held
       reports must leave the holds once the fills end, and all three lines must be evicted and
       their requests answered. Without the fix the case stops with both holds taken and no
       report evicted. No top-level test holds a parity report (see the Known Issues chapter).
       ``regress_migration_small`` seed 21 with ``+stall_parity=200`` reached the case on the RTL
       before the second local port of the edge nodes and holds no report on the present RTL
   * - P12
     - Two cores hold a line in S and both ask for M, at least one with a ReadUnique. The bank
       serves one request and sends the other core an Invalidate as sharer, which that core's
       adapter holds until its own ReadUnique is answered, while the bank serves that ReadUnique
       only after the Invalidate is answered. Neither request completes, and the held snoop
       blocks every later snoop and fence of the core.
     - critical
     - The adapter delivers a sharer Invalidate at once when the core's unanswered request is a
       ReadUnique, as it does for an Upgrade. Cover point ``snoop_sharer_read_unique`` in the
       snoop unit counts these deliveries.
     - top-level test ``sharer_read_unique`` (default and small builds), whose small form
       leaves a store unanswered on the RTL before the change, message model counterexample run
       ``sharer_unique``
   * - P13
     - A near probe reaches a bank behind a Lock, a parity eviction or a maintenance invalidation
       of its line and waits for that command's transaction. The command waits for its fence,
       and the fence waits at the adapter for the probe's answer.
     - critical
     - A near probe whose line has such a command ahead of it is answered with OP_RSP_MISS at
       once, as for a locked line. No assertion or cover point marks the case.
     - bank unit test ``bank``, whose seeds 1, 3, 4 and 5 time out with the change withdrawn
       (seeds 2 and 6 pass). No top-level test fails without the change. Top-level test
       ``probe_fence_small`` sweeps a near probe against a clean and invalidate of its line and
       passes with and without it.
   * - P14
     - A bank detects a tag parity error at the decision stage, two stages before the locator
       messages of earlier actions enter its queue, and its response arbiter is round robin. A near
       probe that finds a way just emptied by its parity eviction with a flipped tag (INJECT.KIND
       3) can therefore send OP_PARITY_ERR ahead of that eviction's OP_CMD_DONE. A report that
       the locator looks up before the OP_CMD_DONE is dropped, and the bank keeps it outstanding
       for good, so it reports no later way and requests to those ways are retried until the
       request bound. The message model keeps a bank's OP_PARITY_ERR behind its earlier locator
       messages, so only the RTL broke the order.
     - critical
     - A report waits until the locator messages of every earlier action have been sent. The bank
       counts those in its queue and in the two stages before it at the detection, and counts them
       down as they leave. Assertion ``tx_parity_overtakes_locator`` checks the order against
       sequence numbers of the locator queue.
     - top-level test ``parity_overtake_small``, which stops on the assertion without the fix
       (a report one or two cycles ahead of the OP_CMD_DONE). The locator took those reports after
       the OP_CMD_DONE, so the dropped report and the retries were reached by no test.
   * - P15
     - An L1 answers a snoop from the data of a WriteBack that its adapter has not matched to an
       unheld reorder-buffer slot at the snoop's delivery, so the adapter does not record that the
       data has left. The line is then filled for another core, which stores to it, and a tag
       parity fault evicts it. The eviction's OP_INV_ORDERED reaches the first core, whose
       WriteBack is still in flight, and its second answer carries the stale data again. The bank
       writes the dirty answer that arrives last, and memory loses the store
       (``regress_migration_quad`` seeds 21 and 22, ``regress_parity_data_quad`` seed 13,
       ``regress_random_default`` seed 13).
     - critical
     - An L1 returns the data of a WriteBack in one snoop answer at most, and answers later
       snoops of the line with ``dirty`` = 0 and ``keep`` = 0 until the WriteBack's response
       (Interface chapter, section Obligations of the L1). The adapter still strips an answer
       that follows a Pull. WriteBack data thus leaves the core once (Protocol chapter, section
       WriteBack data), and the coherence engine asserts that a job takes at most one dirty
       answer (``engine_second_dirty_answer``). The L2's RTL is otherwise unchanged.
     - top-level test ``stale_writeback_small``, which stops on the assertion at cycle 986 with
       an L1 agent that answers from the WriteBack data every time (before the memory check that
       it failed at cycle 1,027). ``regress_parity_data_quad`` seed 13 and
       ``regress_migration_quad`` seeds 21 and 22 pass, and ``regress_random_default`` seed 13
       passes every check but misses two cover points (Verification chapter, section Long run
       results). The message model's give_once run, in which the L1 answers every snoop from its
       WriteBack data, fails in 34 steps on a stale read, and the model passes with the rule
   * - P16
     - The write-back buffer issues each write with its entry number as AXI ID, and an entry is
       taken again as soon as its data has left, by the lowest free number. While B responses are
       held, a new victim can therefore land in an entry whose last write still waits for B, and
       it cannot issue although entries with no write pending are free. With port 0's B held and
       15 dirty victims, only 8 writes were issued and the rest waited for 19,000 cycles.
     - major
     - A new write-back takes a free entry with no write pending first, and an entry whose write
       waits for B only when no other is free.
     - top-level test ``axi_writes_full_small``, which stopped at 8 writes waiting for B before
       the change and now reaches 16 (cover point ``full.axi_writes``)
   * - P17
     - A tag parity eviction with no data returned by an L1 writes the line back with both beats
       poisoned, whatever the data array holds and whatever the dirty bit says. A clean line that
       core 2 read into its yard and then evicted, with its tag flipped at the install, is
       written to memory poisoned, and core 2's next read returns poison. A line that only the
       L2 holds dirty, moved by a migration into a yard bank whose Install takes the flip, loses
       its store. The requirements keep poison for uncorrectable data errors, and a tag flip
       leaves the directory row and the SECDED-protected data intact.
     - critical
     - The bank evicts the line as a victim. It writes back the data that an L1 returned, or
       else the data array's copy with its stored poison when the directory shows the line
       dirty, and writes nothing for a clean line. An eviction that writes nothing answers
       OP_CMD_DONE with ``dirty`` = 0, and the locator then returns its write-back credit.
       Assertion ``decide_parity_writes_owed_data`` checks the rule in the bank, and
       ``locator_wb_return_once`` checks that one answer returns at most one credit.
     - top-level tests ``parity_clean_evict_small`` and ``parity_dirty_evict_small``, bank unit
       test ``bank`` (directed parity cases, which fail on the write of the clean line before the
       fix), locator unit test ``locator`` (a clean and a dirty parity eviction)

Protocol models
---------------

The protocol models found these cases (see the Protocol chapter, section Findings). Their fixes are
part of the specification, and each counterexample is replayed by a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 37 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A WriteBack pulled but not yet retired still gives its data to a parity eviction's
       Invalidate, which merges it over a newer value written by another core.
     - critical
     - WriteBack data is given out once, to the Pull or to one snoop answer.
     - top-level test ``model_pulled_data``
   * - M2
     - A tag parity error reported on a way just filled, before the locator has written the new
       tag, finds the way empty in the locator copy.
     - critical
     - The locator holds the report until no miss-status register names the way.
     - top-level test ``model_parity_wait``
   * - M3
     - A parity eviction waits for a write-back credit held by a fill that waits for the way the
       parity error locked.
     - critical
     - The locator keeps one write-back credit for parity evictions.
     - top-level test ``model_wb_reserve``
   * - M4
     - A delayed near probe hits a line refilled in the hub after a parity eviction from the
       yard, and answers a request a second time.
     - critical
     - A parity eviction fences the adapters like any departure.
     - top-level test ``model_parity_fence``
   * - M5
     - An Allocate waits at the head of the command queue for a way that the Release behind it
       would free.
     - critical
     - A victim choice that finds every way locked is set aside, and later commands go on.
     - top-level test ``model_park``
   * - M6
     - The bank's tag stage reads a stale directory state written by the request ahead of it.
     - critical
     - Same-set directory bypass from the data and write stages.
     - top-level test ``model_dir_bypass``
   * - M7
     - A busy request reaches the tag stage with the transaction table full.
     - critical
     - Entries are counted, taken and released only in the decision stage. A request that finds
       too few free entries is rejected, its queue rewinds to it and waits for a release, and the
       request issued behind it from the same queue is dropped.
     - pipeline model runs ``bank`` and ``drop_behind``, top-level tests ``model_busy_ahead`` and
       ``model_drop_behind``
   * - M8
     - A locator lookup misses a table write and allocates a second miss-status register or
       forwards to a stale way.
     - critical
     - No lookup reads the table in a cycle with a table write, a write in the compare cycle is
       bypassed into the compare, and a held compare stage reads its set again.
     - pipeline model run ``locator``, top-level test ``model_table_bypass``
   * - M9
     - A lookup misses the miss decided one stage ahead of it and allocates a second miss-status
       register for the line.
     - critical
     - The compare stage checks the miss one stage ahead.
     - top-level test ``model_mshr_ahead``
   * - M10
     - A lookup of a line in the cycle in which the victim report naming it reaches the locator
       forwards the request to the victim way while the eviction runs.
     - critical
     - The compare stage treats the victim of a victim report of the same cycle as transient.
     - pipeline model runs ``locator`` and ``victim_event``, top-level test
       ``model_victim_event``

Maintenance operations
----------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 37 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MA1
     - A core writes a line it holds in M, and a clean of the line finds the L2 copy not dirty. The
       clean completes while memory still holds the old value.
     - critical
     - A clean of a line with an E or M owner sends it a Downgrade, merges the returned data into
       the L2 copy, writes it back and clears the dirty bit.
     - protocol model run ``maint_owner``, top-level tests ``maint_ops`` (clean of a line in M)
       and ``model_maint_race``
   * - MA2
     - An invalidation removes a line from a yard bank while the core's probe to the hub is still
       queued. The line is refilled into the hub and the late probe hits it, so an Evict is
       answered twice. With a fence but no lock, a yard probe waits behind the invalidation
       while the fence waits for that probe.
     - critical
     - An invalidating OP_MAINT_WAY locks its way, then fences the adapters that near-probe the
       bank, then invalidates every L1 copy.
     - protocol model runs ``maint_fence`` and ``maint_lock``, top-level tests ``maint_flush``
       (random traffic) and ``model_maint_race``
   * - MA3
     - An Allocate chooses the way of a line as victim, and a clean of that line reaches the bank
       before the victim report reaches the locator. The bank finds the way locked and the clean
       completes before the victim's data is written back.
     - major
     - The locator sends OP_MAINT_WAY only while no victim choice is pending in its bank and set,
       and no miss issues while a maintenance command waits at the command port.
     - protocol model runs ``maint_wait`` and ``maint_drain``, top-level test ``model_maint_wait``
   * - MA4
     - Every OP_MAINT_WAY holds a write-back credit. A command that writes nothing back never
       returns it, so a flush of a clean cache stops after eight commands per bankset.
     - critical
     - OP_CMD_DONE carries ``dirty`` = 0 when no write-back was sent, and the locator then returns
       the credit to its own pool.
     - top-level tests ``maint_flush`` and ``maint_reset``
   * - MA5
     - A flush sent as one credited request per way, with one maintenance credit per locator,
       takes one credit round trip per way, about 150,000 round trips in the default build.
     - major
     - A flush is one request per locator. Each locator walks its own copy of the tags and keeps up
       to eight commands in flight.
     - top-level test ``maint_flush`` (flush time)
   * - MA6
     - A migration starts while a full flush walks the set of its line. It swaps the line from a
       way that the walk has not reached into one that the walk has passed, and the line is
       never flushed.
     - major
     - While the walk is in progress the locator refuses every migration start, and the walk
       begins only once no migration is between its start and its commit or cancellation.
     - assertion ``lookup_no_refused_start``, top-level tests ``maint_flush`` and ``maint_reset``
       (random traffic with migration enabled)
   * - MA7
     - A migration's LockVictim is pending in a bank and set, and an OP_MAINT_WAY for a line of
       that set is sent. The LockVictim chooses the line's way, and the maintenance command finds
       the way locked by the migration.
     - major
     - The locator holds an OP_MAINT_WAY in the line's conflict queue while any migration whose
       line has the same set index is between its start and its commit or cancellation.
     - protocol model run ``maint_wait`` (victim choice of an Allocate), cover point
       ``lookup_maint_behind_migration``, top-level test ``maint_migration``
   * - MA8
     - MIGRATION.ENABLE is cleared while the engine still holds queued candidates. They are
       started after the write, so migrations go on with the enable clear.
     - minor
     - The locators refuse every start while the enable is clear.
     - top-level test ``migration_config``

Migration
---------

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 37 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MG1
     - A core reads a line that another core holds and then evicts it. The bank serves the Evict
       as an access, so the line is marked shared and raises a candidate for the hub after one
       read, and a private line can move toward a core that has just dropped it.
     - major
     - Only ReadShared, ReadUnique and Upgrade count for the migration counter and the sticky
       shared bit.
     - top-level tests ``migration_hub_small`` and ``migration_cancel_small``, bank unit test
       (policy model)
   * - MG2
     - Two slots end in the same cycle, for example one on its last Install answer and one on two
       Nacks. The done port names only one, so the engine never frees the other slot.
     - major
     - Slots that are ready together end one a cycle, lowest first, and stay migrating until then.
     - locator unit test (two slots ending together at six offsets)
   * - MG3
     - Two migrations whose lines sit in each other's destination set each hold the way that the
       other's LockVictim waits for.
     - critical
     - A LockVictim that finds no way it may choose is answered with OP_NACK, and the migration is
       cancelled (model rule ``FIX_VICTIM_NACK``).
     - locator and migration engine unit tests (Nack from Z), protocol model runs ``slots`` and
       ``victim_nack``, top-level tests ``model_victim_nack`` (crossing migrations with busy ways)
       and ``migration_victim_race`` (a set with fifteen ways in tag parity error and the last
       way locked by a Lock)
   * - MG4
     - A tag parity report names a line that is migrating, and the locator drops it.
     - minor
     - The report cancels the migration and is held until the line has left the migrating state,
       and no commit starts while a report is in the lookup.
     - locator unit test (parity report during a migration)
   * - MG5
     - A request or maintenance operation for a migrating line cancels its slot in the cycle in
       which the slot's commit starts. The commit goes ahead, but the engine and the counters are
       told of a cancellation.
     - minor
     - A cancellation that meets the start of its slot's commit is not reported.
     - top-level test ``migration_cancel_cases_small``
   * - MG6
     - The source bank answers a Lock with OP_NACK, because a candidate that waited in the
       engine's queue starts after its line was filled into the same way again with a tag parity
       error. The locator unlocks Z and ends the slot, but never reports the cancellation, so the
       engine and the migration events show a migration that neither committed nor was cancelled.
     - minor
     - A Nack from X cancels the slot as a Nack from Z does.
     - top-level test ``migration_source_nack``
   * - MG7
     - The victim report of a LockVictim names line B in the cycle in which the act stage takes
       the start of B for another slot. The report is checked only against slots that were
       migrating before that cycle, and the start checks only the state before it, so neither
       slot is cancelled. The first slot commits B into its source way while the second still
       moves B.
     - critical
     - The compare and act stages refuse a migration start whose line a victim report of the
       same cycle names, for a fill victim and for a LockVictim alike (model rule
       ``FIX_START_VICTIM``). Assertions ``migration_victim_meets_take`` and
       ``migration_victim_cancels`` check that no start meets such a report and that a line
       held by two slots cancels both.
     - pipeline model runs ``locator`` and ``start_victim``, top-level test
       ``migration_victim_race``
   * - MG8
     - A cancelled slot sends its Unlock, which ends the migrating state of its line, and the
       lookup takes a new start of the same line and way before the bank answers. The new slot's
       Lock is answered to the engine, so it can be cancelled and send its own Unlock before the
       first OP_CMD_DONE arrives. Both slots then wait on one bank, set and way and both claim
       that answer.
     - major
     - The act stage refuses a migration start whose bank, set and way a slot, cancelled or not,
       still waits on for the answer to an Install, Release or Unlock (``decide_held_o`` of
       ``cm_locator_migration``, model rule ``FIX_START_ANSWER``). Assertion
       ``migration_wait_unique`` checks that no two slots wait on one bank, set and way, and
       cover ``lookup_start_refused_held`` marks the refusal.
     - pipeline model runs ``locator`` and ``start_answer``, migration proof in
       ``make formal-long`` (fails ``done_claimed`` at step 17 without the refusal)

Fill storage is stressed when many Allocates target one bank, which the fill-buffer credits now
bound. This suspect remains open.
