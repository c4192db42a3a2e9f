# Comoe-L2

Comoe-L2 is an inclusive, non-uniform shared L2 cache for a cluster of up to eight cores, written
in SystemVerilog. The default build holds 9 MiB in 36 banks of 256 KiB (16 ways, 64-byte lines).
Every address belongs to one of four banksets. A bankset has a yard bank beside each core and a
hub bank in the center of a 4x4 mesh, and a locator that knows where each of its lines lives.
Every tag holds the line's MESI state, an 8-bit sharer vector and a dirty bit. Memory is reached
through two 256-bit AXI4 masters, and software sees the block through an APB4 register file.

This is release 1.0, whose VERSION register reads 0x0001_0000.

```
        x=0            x=1              x=2              x=3
 y=0  [mem port 0]---[core 0 + yard]---[core 1 + yard]---[maintenance]
           |               |                |                 |
 y=1  [core 7 + yard]--[center]---------[center]--------[core 2 + yard]
           |               |  \  hub    /   |                 |
           |               |   banks 0-3    |                 |
           |               |   locators 0-3 |                 |
           |               |   migration    |                 |
           |               |   engines 0-3  |                 |
 y=2  [core 6 + yard]--[center]---------[center]--------[core 3 + yard]
           |               |                |                 |
 y=3  [spare]-----------[core 5 + yard]--[core 4 + yard]---[mem port 1]
```

Each edge node holds a core port adapter and that core's yard banks, which it reaches over a local
path. The four center routers share a hub switch that joins them to the hub banks and the
locators, so every hub bank is one mesh hop from every core.

## Features

- Near probe of the requester's yard bank and the bankset's hub bank in the same cycle, then the
  bankset locator, which forwards to the holding bank or starts a fill.
- A miss fills the requester's own yard bank, and its memory read leaves in the cycle that its
  miss-status register is allocated. A register selects the line's static bank instead.
- MESI directory in every tag with Invalidate and Downgrade snoops, in-order responses per core
  from a 32-entry reorder buffer, and the snoop/response ordering table of the core port.
- Per-line FIFO conflict queue and 4 to 16 miss-status registers per locator.
- Fill data forwarded to the requester beat by beat as it arrives, before the victim has left and
  the line is installed.
- SECDED (72,64) on data with poison stored as a reserved check pattern, poison carried on every
  data beat and on the AXI USER signals, and parity on tags. A line whose tag fails parity is
  evicted as a victim is, after every L1 is invalidated.
- Two AXI4 masters with 32 outstanding reads each, a 16-entry write-back buffer each and
  read-after-write checks against buffered and issued writes.
- Migration of lines between the banks of a bankset: a migration engine per bankset with a
  candidate queue, a token-bucket rate limiter and four swap slots, migration counters and sticky
  shared bits in the banks, and swaps committed at the locator with probe fences.
- Maintenance operations: clean, invalidate and clean-and-invalidate by address or by bankset,
  bank, set and way, and a full flush walked by every locator in parallel.
- APB4 registers with identification, build parameters, migration controls, maintenance
  operations with a done interrupt, error logs, error injection, interrupt and per-core
  hit-location and latency counters.

The documents in `doc/` are the specification: architecture, interface, protocol, registers,
verification plan, design review and known issues.

## Building and testing

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with ABC
(`yosys-abc`) and Verible on the PATH, and GNU make. The protocol models need rumur (Debian package `rumur`), `flock` (util-linux) and GNU time (`/usr/bin/time`, Debian package `time`).
`make model` is not part of CI. Each of its 14 message model runs compiles an 8 MB generated
verifier, which takes 2.5 to 4.5 minutes of processor time at `-O2`, and the runs compile one at a
time, so the compilations alone take at least half an hour. On a machine loaded by other builds the
target took about 90 minutes.

```
make -j$(nproc) lint test elab
```

This is the test command. CI (`.ci/run`) runs its targets, `coverage`, `mutants` and `formal` in
two makes side by side. Every build, test run and mutant shares one job server sized from
`nproc`, and lint, elaboration and the proofs run in a second make with two jobs, because each of
them holds its job while it waits for a front-end slot and would otherwise keep the test runs from
starting. Tests that share a build configuration share one Verilator build, and the C++ is
compiled through ccache when it is installed, so a mutant recompiles only the files its fault
changes. The model of `tb_top` is compiled at `-O2` and the unit testbenches and their mutants at
`-O0` (`OPT_FAST` and `UNIT_OPT_FAST` set other levels). `make test` builds `tb_top` in the
default and the small build. The small build takes line and branch coverage, and `make coverage`
merges the data of its runs, so in CI coverage adds the instrumentation of that build and the
report. The runs of the three-bankset and four-bankset builds are in `dv/regress.list`, and the
small build runs their tests in CI.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of `cm_l2_top` in the table below, and a check that the register header and the register tables of the Registers chapter match `cm_reg_pkg` |
| `make regs` | prints the C register header `sw/include/cm_l2_regs.h` from `cm_reg_pkg` with `sw/cm_l2_regs_gen.sv` |
| `make test` | every unit testbench in `dv/unit/` and the top-level tests in `dv/tests.list` |
| `make elab` | Yosys elaboration of every build in the table below, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `dv/formal` (FIFO, credit counter, round-robin arbiter, both forms of the mesh VC buffer, the core port's reorder buffer at 2 slots, the locator's credit unit and the safety of the locator's migration slots, all unbounded, the migration slots with their bound to depth 15, and the whole locator against two abstract banks to depth 12), one result line per proof |
| `make formal-long` | the proof of the locator's migration slots to depth 18, the whole locator to depth 13 and its request bound, outside CI for their run time |
| `make formal-faults` | each deliberate fault of `dv/formal/faults.tsv` on a copy of the RTL against its proof and simulation test, outside CI |
| `make coverage` | line and branch coverage of `rtl/` and the cover points over the small-build runs of `dv/coverage.list`, which are also runs of `make test` |
| `make model` | the Murphi protocol models in `model/`, outside CI (see below) |
| `make mutants UNITS="..."` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy of the RTL against the test named in its row |
| `make regress` | the long random runs, the three-bankset and four-bankset builds and the full forms of shortened tests, all from `dv/regress.list`, outside CI |
| `make flush-time` | the full-length flush time measurement of the default build (`maint_flush_time_long`), outside CI |
| `make format` | Verible formatting of `rtl/` and `dv/` |
| `make synth` | Yosys synthesis and OpenSTA timing of every distinct unit of the default build, ASAP7 slow corner, 333 MHz |
| `make pnr` | the OpenROAD flow for one unit of the small build (`PNR_UNIT`, default `mesh_endpoint`), failing on an unrouted net, a router DRC violation or negative setup or hold slack at either corner, outside CI |
| `make gates` | the synthesized netlist of that unit in one top-level test (`make gates-test`, `GATES_TEST`, default `random_small`) and through reset from unknown registers in Icarus Verilog (`make gates-reset`), outside CI |

| build | NUM_CORES | NUM_BANKSETS | BANK_KB | NUM_MSHRS | NAME in `make lint-NAME` and `make elab-NAME` |
|---|---|---|---|---|---|
| default | 8 | 4 | 256 | 16 | `default` |
| small tests (names ending in `_small`) | 4 | 2 | 32 | 4 | `small_tests` |
| three banksets (names ending in `_three`, `make regress`) | 8 | 3 | 32 | 16 | `three` |
| four banksets, four miss registers (names ending in `_quad`, `make regress`) | 4 | 4 | 64 | 4 | `quad` |
| small build of `make pnr` | 4 | 2 | 32 | 16 | `small` |

`make synth` and `make pnr` run outside CI and need `FLOW_HOME` set to an OpenROAD flow
installation with the ASAP7 platform. The default build holds about 1.7 million cells in its
routers alone, so `make synth` synthesizes each distinct unit once at its default parameters and
times it alone, with input and output delays that stand for what drives and loads each port at
the top (see the Implementation chapter). On a shared machine run `make synth` without `-j`, so
that one Yosys job runs at a time, and `make synth.UNIT` for one unit. The report is
`build/synth/report.txt`.

`make pnr` takes the small build (4 cores, 2 banksets, 32 KiB banks) unit by unit, because each of
its routers alone takes more than 80,000 cells. Each run takes the unit named by `PNR_UNIT` (a unit
of `make synth`, or `bank_data`, the data array of a yard bank with its SRAM macros) through the
stock flow from `syn/config.mk` and the same SDC, with two threads, and then checks the finished
layout (`make pnr-report`). Every unit that fits the machine is laid out, one at a time, and must
pass. Detailed routing needs the most memory, 8.6 GB for the 27,583 cells of `migration` and 13.8
GB for `bank_data` with its 12 macros. A unit of up to about 60,000 cells after the flow's
synthesis is taken to fit in 24 GB. A unit that does not fit is listed with its cell count and is
never split or cut down to fit. The Implementation chapter lists every unit and the results of
those that were run. `make gates` needs the synthesized netlist of a `make pnr` run and a wrapper
with the unit's RTL ports in `dv/gates/`, which exists for `mesh_endpoint` only.

## Measured results

`make synth.locator` was run on the RTL of this release. After the change of the tag parity eviction, `make synth` of the bank units and the maintenance unit, and `make regress` (82 runs, 81 pass, `bandwidth_static` is the listed failure, on the tree before the last test list and assertion changes), were run again. The other rows were measured before that change.

Each result names the make target that measured it. The rows of `make test`, `make run.*`,
`make lint`, `make elab`, `make formal`, `make synth`, `make regress`, coverage, mutants and
`.ci/run` were measured on release 1.0, the simulations with seed 1. The rows of
`make formal-long`, of the layouts other than `migration` and `bank_data` and of the gate-level runs were not
measured again for this release, and a row marked "not measured on this release" has no figure.

| result | measured | target | measured by |
|---|---|---|---|
| read hit in the own yard, request accepted to first data beat, every core (default build) | 6 cycles | at most 10 | `make test`, test `latency` |
| read hit in the hub, every core (default build) | 14 cycles | at most 14 | `make test`, test `latency` |
| eight cores sending ReadUnique to one line, worst completion (default build) | 281 cycles | at most 600 | `make test`, test `bounded_wait` |
| the same with the migration registers at their reset values (default build) | 295 cycles | at most 600 | `make test`, test `bounded_wait_migration` |
| mean read latency, request accepted to first data beat, apache-shaped workload, migration disabled and enabled (default build, local placement, seed 1) | 46.4 and 25.4 cycles, 45.2% lower | at least 20% lower | `make test`, test `payoff_apache` |
| Equation 1 of the reference document for the same two runs | 20.6 and 12.6 cycles | printed beside the measured mean | `make test`, test `payoff_apache` |
| mean read latency, ocean-shaped workload, migration disabled and enabled (default build, local placement, seed 1) | 27.5 and 17.7 cycles, 35.4% lower | reported without a threshold | `make test`, test `payoff_ocean` |
| Equation 1 for the ocean-shaped runs | 11.6 and 8.4 cycles | printed beside the measured mean | `make test`, test `payoff_ocean` |
| AXI read data occupancy per port, all cores streaming misses with full L1s, 50-cycle memory (default build, local placement) | 98.6% and 98.5% | at least 85% | `make run.bandwidth.1` |
| miss register lifetime from allocation to reuse in that run | 64.9 cycles | about 75 for 85% | `make run.bandwidth.1` |
| miss registers in use per locator in that run, and misses waiting for one | 14.9 of 16, 1.22 | | `make run.bandwidth.1` |
| miss register allocation to AR handshake in that run | 3.4 cycles (4 at the 90th percentile) | 3 (missed) | `make run.bandwidth.1` |
| load latency from request accepted to release in that run | 126.0 cycles (139 at the 90th percentile) | at most about 150 for 85% with 16 misses per core | `make run.bandwidth.1` |
| busiest fabric points in that run at 0.986 lines per cycle: edge-to-center link (core 0), locator intakes, memory corner to edge link | 0.745, 0.739 to 0.741, 0.739 flits per cycle | each at most about 0.65 at 0.85 lines per cycle (0.643, 0.638 to 0.639 and 0.637 to 0.638 scaled) | `make run.bandwidth.1` |
| the same streams over 16 sets of every bankset with every bank set full: fills in the window that evicted a valid line, and AXI read data occupancy per port | 4,513 of 4,513, 75.2% and 75.5% | every fill, at least 85% (missed, the run fails) | `make run.bandwidth_full.1` |
| AXI read data occupancy of one memory interface alone, 50-cycle memory | 95.5% (3,823 of 3,999 cycles) | at least 85% | `make run.mem_if.1` |
| back-to-back Evict hits to one hub sub-bank | 1.00 per cycle | 1 per cycle | `make test`, test `hub_throughput` |
| ReadShared hits to one hub sub-bank, beats on its response link | 1.00 per cycle | every cycle | `make test`, test `hub_throughput` |
| one mesh hop, router and link together, on every path from an adapter to a far yard bank and from a memory corner to a yard bank (default build) | 2 cycles per hop on every path (4 to 10 cycles to a far yard bank, 4 to 12 from a memory corner) | one cycle per router and one per link | `make run.mesh.1` |
| AXI reads outstanding for one bankset with every miss register of its locator busy (default build) | 16 of 16 in bankset 0, the only locator that the test fills | 16 miss registers per locator, 64 misses outstanding in total | `make test`, test `miss_registers_full` |
| writes waiting for B on one memory port with every write-back buffer entry of that port in use (default build) | 16 of 16 on port 0, which holds half of the 32 entries (port 1 is not filled by the test) | a 32-entry write-back buffer | `make test`, test `axi_writes_full` |
| reads of one memory interface against its write-back buffer under random traffic: buffered lines served from the buffer, lines of issued writes held until B | passed, 664 of 2,663 fills served from the buffer and 175 issued after a pending write | read-after-write checks against the buffer | `make run.mem_if.1` |
| migration slots of one bankset in use at once, random traffic with three resets (default build) | 4 | up to 4 migrations in flight | `make test`, test `reset_traffic` |
| full flush of the empty cache, written in the first cycle after reset, tag sweep included (default build) | 43,748 cycles, about 1.2 per way of a locator (36,864 ways) | none stated | `make test`, test `maint_reset`, seed 1 |
| full flush of the empty cache (default build) | 36,890 cycles, 1.00 per way of a locator | in proportion to the lines | `make test`, test `maint_flush_time`, seed 1 |
| full flush with 512 resident lines, 128 per locator, a quarter of them dirty (default build) | 37,018 cycles, 1.00 cycle per resident line of a locator above the empty flush | in proportion to the lines | `make test`, test `maint_flush_time`, seed 1 |
| reset of the block in mid-traffic, three times with 131 to 158 requests outstanding (default build) | passed | each reset tested alone and in mid-traffic | `make test`, test `reset_traffic` |
| a core request and an APB transfer presented in the first cycle after reset ends (default build) | passed, the transfer done 262 cycles and `init_done_o` high 260 cycles after reset | an access in the first cycle after each reset | `make test`, test `reset_first_cycle` |
| reset 927 and 2,264 cycles into a full flush, then a flush written in the first cycle after reset (default build) | passed | the same | `make test`, test `maint_reset` |
| near-probe hit racing the line's departure, as a fill victim (yard, hub and memory rounds) and by a migration (32 rounds) (default build) | passed | tested | `make test`, tests `probe_race` and `migration_probe_race` |
| swap victim that is itself being written back, 12 rounds (default build) | passed | tested | `make test`, test `migration_writeback` |
| two Upgrades from sharers in the same cycle, 6 lines (default build) | passed, one M without data and the other M with data each time | tested | `make test`, test `upgrade_race` |
| hub set filled entirely with shared lines (default build) | passed, the least recently used line spilled to a yard | tested | `make test`, test `migration_hub_full` |
| correctable ECC error on a migrating line (default build) | passed | tested | `make test`, test `migration_ecc` |
| uncorrectable error from an AXI read error and from an injected double-bit error (default build) | passed, returned poisoned and never clean | tested | `make test`, tests `poison_axi` and `poison_inject` |
| single writer or many readers, exactly one valid L2 copy of every line also mid-swap, a sharer bit for every L1 copy, and every read against the reference model, checked throughout each top-level run | no violation in the 21 passing top-level runs of this table | checked in every run | `make test` |
| every long random run of the default, small, three-bankset and four-bankset builds under both placement policies, with and without migration, and every directed and full-length run of `dv/regress.list` | 82 runs, 81 pass with every required cover point, `bandwidth_static` fails (a listed target miss under static placement); 70 minutes with four jobs | every run passes | `make regress` |
| worst setup slack at 333 MHz, ASAP7 slow corner, each of the 13 units alone (Implementation chapter) | 12 units meet (`hub_subbank` +33 ps, `router_center` +63 ps, `locator` +113 ps and `bank_yard` +119 ps the closest); `hub_switch` -78 ps after its center port registers, the second attempt (missed). `locator` with the sideband budget on every port to the migration engine but the cancel mask, after its start buffer, timed on the RTL of this release. `bank_yard`, `hub_subbank` and `maint` (+708 ps) were timed after the tag parity eviction change | 0 ps or more | `make synth` |
| cells of the hub switch, default build, before its rework to one flit per source and cycle and now | 607,339 and 365,803 (60%) | a fraction of the earlier count | `make synth.hub_switch` |
| one unit of the small build laid out at 333 MHz (`mesh_endpoint`, 18,889 cells): unrouted nets, router DRC violations, worst setup and hold slack at WC and at BC | 0, 0, +260.6 and +16.4 ps at WC, +632.1 and +5.0 ps at BC | every net routed, no violation, 0 ps or more | `make pnr` |
| `maint` of the small build laid out at 333 MHz (20,198 cells, no macro): unrouted nets, router DRC violations, worst setup and hold slack at WC and at BC, wall time | 0, 0, +569.5 and +44.2 ps at WC, +794.9 and +20.1 ps at BC, 81 minutes | every net routed, no violation, 0 ps or more | `make pnr PNR_UNIT=maint` |
| `migration` of the small build laid out at 333 MHz (27,100 cells, no macro): unrouted nets, router DRC violations, worst setup and hold slack at WC and at BC, wall time | 0, 0, +72.2 and +49.4 ps at WC, +522.0 and +19.6 ps at BC, 54 minutes | every net routed, no violation, 0 ps or more | `make pnr PNR_UNIT=migration` |
| `bank_data` of the small build laid out at 333 MHz (16,274 cells, 12 macros): unrouted nets, router DRC violations, worst setup and hold slack at WC and at BC, wall time | 0, 0, +12.8 and +52.6 ps at WC, +673.1 and +13.1 ps at BC, 59 minutes | every net routed, no violation, 0 ps or more | `make pnr PNR_UNIT=bank_data` |
| the synthesized `mesh_endpoint` netlist in all five mesh endpoints of `tb_top`, test `random_small` seed 1 | passed | passes | `make gates-test` |
| the same netlist in Icarus Verilog, every register unknown at the start, control outputs during and after reset | every control output known | every control output known | `make gates-reset` |
| Verilator `-Wall` and slang on the five builds, and the register header and Registers chapter against `cm_reg_pkg` | passed, no warning in any build (three Verilator waivers, each with its reason), 545 s of CPU time | no warning, every waiver with a reason | `make lint` |
| Yosys elaboration of the five builds | passed on every build, 852 s of CPU time and at most 8.9 GB | no unintended latch, combinational loop, undriven or multiply driven net | `make elab` |
| `make lint test elab` alone on 8 cores | not measured on this release | about ten minutes | `make -j8 lint test elab` |
| `.ci/run` on 2 cores (`taskset -c 0,1`), empty compiler cache, no other build on the machine | 90.7 minutes (161 minutes of user and 19 of system CPU time), 185 runs passed, 3 failed (all known issues), 10 proofs passed, 62 mutants (60 killed, 2 waived), coverage 99.3% of lines, 98.3% of branches and 56 of 56 cover points. An earlier 2-core run of the same tree took 100.5 minutes (152 and 43), while a layout beside it used the whole memory of the machine | under 100 on 2 cores | `.ci/run` |
| `.ci/run` on 8 cores, empty compiler cache, no other build on the machine | 21.3 minutes (147 minutes of user and 18 of system CPU time), 185 runs passed, 3 failed (all known issues), 10 proofs passed, 62 mutants (60 killed, 2 waived), coverage 99.3% of lines, 98.3% of branches and 56 of 56 cover points, lint and elaboration passed | under 30 on 8 cores | `.ci/run` |
| deliberate test bugs of `dv/mutants.tsv`, every row run on this release by `.ci/run` | 62 rows, 60 killed, 2 waived (rows 28 and 63), none survived unwaived; their front ends and C++ took 2,381 s of CPU time in the 8-core run | every row killed or waived, at most two waived | `make mutants` |
| RTL lines and branches hit by the small-build runs of `dv/coverage.list` (78 runs, this release) | 99.3% and 98.3% | at least 90% | `make coverage` |
| cover points hit by those runs | 56 of 56 | every point | `make coverage` |
| CPU time that coverage adds to CI (instrumented small build, its runs and mutants, two more runs, the report), against the same part without coverage | about 10 minutes (build, runs and report 1,540 s against 1,039 s without coverage) | the whole of `.ci/run` under 30 minutes on 8 cores and under 100 on 2 | `make test coverage` of the small build, `scripts/mutants_run.sh run 30 1` |
| SymbiYosys proofs of the FIFO, credit counter, round-robin arbiter, mesh VC buffer, reorder buffer and locator credit unit | 7 of 7 pass, all unbounded, 127 s of wall time together | every proof passes | `make formal` |
| SymbiYosys proof of the safety of the locator's migration slots (two banks, three lines, two slots) | pass, unbounded by induction, 82 s of wall time | every proof passes | `make formal` |
| the same harness with the bound on each slot, to depth 15 | pass, 52 s of wall time (the bound lies beyond the depth) | every proof passes | `make formal` |
| the same harness to depth 18 | pass, 32 s of wall time and 33 s of CPU time (310 s and 305 s before the invariants were added) | every proof passes | `make formal-long` |
| SymbiYosys proof of the whole locator (lookup, table, miss registers, conflict queue, migration slots) against two abstract banks: no line lost or duplicated | pass to depth 12, 61 s of wall time, not unbounded | every proof passes, unbounded | `make formal` |
| the same harness to depth 13 | pass to depth 13, 899 s of wall time and 332 s of CPU time, not unbounded | every proof passes, unbounded | `make formal-long` |
| the same harness with every request answered within 128 cycles | not proved: ABC PDR did not finish within its 600 s time-out; 33 cycles at most in simulation (`formal_locator`, seeds 1 to 4) and 51 with one way per bank (`formal_locator_one_way`) | every proof passes | `make formal-long` |
| the properties of every proof as concurrent SVA in Verilator, each harness for 200,000 cycles of random stimulus with 50 resets | 10 of 10 runs pass, oldest locator request 33 cycles and 48 with one way per bank (seed 1) | every property also run as SVA in Verilator | `make test`, tests `formal_*` |
| the message and pipeline models of the protocol in Murphi, rumur at three cores and two banks per bankset | not measured on this release | ownership, data, order and deadlock checked, each model within five minutes | `make model` |

The bandwidth test splits every load accepted in its window into the steps below, in cycles
(`make run.bandwidth.1`, default build). The Known issues chapter says which steps queue, and the
Verification chapter (section Fabric load) gives the load of every link, port and intake.

| step of a load | mean | 90th percentile | measured by |
|---|---|---|---|
| acceptance to near probe sent | 1.5 | 3 | `make run.bandwidth.1` |
| acceptance to yard answer | 6.3 | 8 | `make run.bandwidth.1` |
| acceptance to hub answer | 24.3 | 33 | `make run.bandwidth.1` |
| later near answer to far request sent | 2.6 | 4 | `make run.bandwidth.1` |
| far request sent to locator input queue | 11.6 | 20 | `make run.bandwidth.1` |
| input queue to lookup | 0.8 | 2 | `make run.bandwidth.1` |
| lookup to miss register allocation | 7.0 | 14 | `make run.bandwidth.1` |
| allocation to AR handshake | 3.4 | 4 | `make run.bandwidth.1` |
| AR to first R beat | 52.3 | 54 | `make run.bandwidth.1` |
| first R beat to fill flit at the bank | 14.5 | 20 | `make run.bandwidth.1` |
| fill at the bank to install | 3.3 | 4 | `make run.bandwidth.1` |
| install to first beat at the adapter (the beats are forwarded before the install) | 0.0 | 0 | `make run.bandwidth.1` |
| arrival at the adapter to release in order | 6.2 | 16 | `make run.bandwidth.1` |
| acceptance to release | 126.0 | 139 | `make run.bandwidth.1` |
| Evict or WriteBack, acceptance to release | 122.2 | 137 | `make run.bandwidth.1` |
| far request credit, request sent to credit back | 20.0 | 28 | `make run.bandwidth.1` |

In that run the fills find empty ways. With every bank set full, so that every fill evicts a
valid line (`make run.bandwidth_full.1`), the occupancy falls to 75.2% and 75.5%, and the Known
issues chapter gives its step and load tables.

The payoff workloads follow rows of Table 1 of "Nahalal: Memory Organization for Chip
Multiprocessors" (Section III) and are described in the Verification chapter. Their mean latency
includes the wait for earlier responses of the same core, which are returned in order, so it lies
well above Equation 1, which counts only bank access and hops.

The flush figures were taken after the change that makes DONE wait for the write responses of
the write-backs an operation caused. The flush with 2,048 resident lines (`make flush-time`) was
not run again after that change.

The 2-core run was made on this release before the last change to the testbench, which moved
mutant row 32 from a build of the small tests to the core port unit testbench. In that run the
row's build took 903 s of CPU time, and in the unit testbench it takes about 6 s, so the present
tree needs about 15 minutes less CPU time than the run measured. The 2-core run was not repeated
after that change.

The last run was made on the final tree, but `.ci/run` took its job count from the six cores it
was given at its start and kept six test jobs after all eight were free. No run on eight cores
alone was made on this release, so the 30-minute aim on 8 cores is not shown (Known issues
chapter).

## Build and simulation speed

The figures below come from an earlier 2-core run of `.ci/run`, with an empty compiler cache, so
its C++ compile times are those of a clean machine. CPU times are the user and system time of
each step with its children, as `scripts/sim.sh` prints them. Rates divide the cycles that the
testbench counts (reset and drain included) by the CPU time of the simulator.

| result | measured | measured by |
|---|---|---|
| Verilator front end and C++ compile of `tb_top`, default build, at `-O2` | 268 s and 1,125 s CPU | `.ci/run` |
| the same, build of the small tests | 103 s and 656 s CPU | `.ci/run` |
| the same, all eleven unit testbench builds at `-O0` | 84 s and 544 s CPU | `.ci/run` |
| builds of the 42 mutants, front end and C++ | 952 s and 968 s CPU, of which the 7 mutants of the small build 633 s and 116 s | `.ci/run`, `make mutants` |
| simulation speed, default build, all 55 of its runs | 756 cycles per CPU second (558,457 cycles in 739 s) | `.ci/run`, `make test` |
| simulation speed, build of the small tests, all 65 of its runs | 2,173 cycles per CPU second (753,751 cycles in 347 s) | `.ci/run`, `make test` |
| unit testbench runs at `-O0`, all 26 | 124 s CPU | `.ci/run`, `make test` |
| Verilator lint of the five builds | 600 s CPU, of which the default build 196 s | `.ci/run`, `make lint` |
| Yosys elaboration of the default build | 410 s CPU and 8.9 GB, on a machine under a load average of about 25 | `make elab-default` |
| Yosys elaboration of the three-bankset build, after the run | 282 s CPU and 7.1 GB | `make elab-three` |
| Verilator lint and slang of the three-bankset build, after the run | 162 s CPU | `make lint-three` |
| C++ compile of the locator testbench at `-O0`, `-O1` and `-O2`, without the compiler cache | 160, 308 and 702 s CPU | `make run.locator.1` with `UNIT_OPT_FAST` |
| run of that testbench, seed 1, at the same three levels | 27.9, 4.8 and 5.0 s CPU | `make run.locator.1` with `UNIT_OPT_FAST` |

The builds of `tb_top` inline the modules into one model class (no `-fno-inline`) and compile it
at `-O2`, which about doubled the speed of the default build against the earlier `-fno-inline`
build at `-O1` (Verification chapter, section Simulation speed). The rest of the time is spread
thinly over the design's logic. About 12% goes to sampling values for concurrent assertions and 4%
to Verilator's assertion enable checks. The unit testbenches run for seconds, so they and their
mutants are compiled at `-O0`, which costs the locator testbench 23 s more per run and saves
542 s per compile.

CI before these changes ran the three-bankset and four-bankset builds and three more flush tests of
the default build, and compiled the unit testbenches at `-O2`. Its run on 6 cores took 60.1
minutes with 265 CPU minutes, against 140 now.

## Status

See `doc/known_issues.rst` for every test that fails, every target not met and every feature not
yet built.
