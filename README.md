# Eryngium-PCE

Eryngium-PCE is an algorithmic packet classifier for a 2x100GbE DPU. It classifies 336-bit keys against
up to 65,536 non-overlapping megaflows held in a forest of decision trees in SRAM, with a fixed latency
for every key. Table updates arrive as commands on a host ring and travel the lookup pipeline as tokens,
so every key sees exactly the writes that entered its lane before it. Each key carries a profile (IP,
Ethernet only, tunnel outer, or one left to software) that every rule matches exactly, so megaflows of
all profiles share one forest. Each flow's packets, bytes and last-hit time are counted and exported to
a second host ring. The block runs on one 575 MHz clock in the ASAP7 PDK.

```
                 +-----------+   +-----------------------------------+   +---------------+
 s0_key_* ------>| admission |-->| overflow table (flops)            |-->| merger        |--> m0_res_*
 s1_key_* --->   +-----------+   | root | level 1..L | leaf  x trees  |   | result buffer |--> m1_res_*
   (lane 1 the same)  ^  ^  ^    +-----------------------------------+   +---------------+
                      |  |  |              scrub reads and writes           |   |  |  |
                      |  |  +-- scrubber <----------------------------------+   |  |  +--> read exits
                      |  +----- statistics gaps <--- export sweep <-- flow counters (2 banks)
                      | tokens and masks (both lanes)     |                   |        |
 m_axi_* <--> command fetch --> parse, SECDED --> token and mask FIFOs        |        |
         <--  write arbiter <-- completion writer, export records, read-back data <---+
 s_axil_* <-> registers, counters, error log, irq
```

The interface is specified in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`, the
review of the plan in `doc/design_review.rst` and the tests in `doc/test_plan.rst`. Software uses the
register header `include/ery_pce_regs.h`.

## Releases

Release 1.1 (RTL of commit 020712a) adds key profiles, the first item of the requirements' later work,
with its tests, proofs and mutant rows, and the layout, equivalence, gate-level and full-size synthesis
runs of the results table, all on that RTL. The read-row select of the macro-tiled RAMs now has one copy
per column of macros, which brought the reduced top's synthesis estimate back within the clock. No data
corruption or hang is known.

After release 1.1, two faults of the RTL were mended. The write arbiter now starts a burst with its
address and first data beat together, once both output registers are free, so the next burst's address
never leaves while the last beat of the burst ahead still waits for `wready`. The export sweep now keeps
a zero written to `SWEEP_PERIOD` until the running pass ends, even when a new period is written before
the flow being read is done, and starts a pass once the cycles since the previous start reach the period
held at that moment.

Release 1.0 (commit 317e585) has every feature of the requirements' first release and none of their
later work. After it, the admission unit stopped earning a token credit for a reserved maintenance slot
that stays empty (`doc/design_review.rst`, row 49), and the error log sized its entry count from its
depth.

## Features

- Two lanes, each with its own admission, pipeline, copy of every table and token FIFO, behind two
  AXI4-Stream key inputs and result outputs, a 256-bit AXI4 master, an AXI4-Lite slave and `irq`.
- Key profiles: a 2-bit profile in `tuser` bits 31:30, held in every rule slot and overflow entry and
  compared exactly, and a split on the profile as dimension 13. The container layouts of the IP,
  Ethernet-only and tunnel-outer profiles are given in `doc/interface.rst`.
- Admission with a registered `tready`, a token credit with a reserved share of one slot in N, result
  credits equal to the credit loop, maintenance slots of alternating parity and a 32-bit token stamp.
- A tree forest generated from the configuration struct: a root in registers, SRAM levels of three
  cycles each, bubbles for short paths and a leaf stage with eight parallel prefix matches.
- An overflow table of ternary entries in flops beside the trees, and a merger that classifies hit, miss,
  conflict and ECC error in order. A flow seen twice with one index (a move between trees) is a hit.
- A command processor with ring fetch in AXI4 bursts, node, rule-slot, overflow and tree-map writes,
  atomic batches, fences, flow flushes and completions in ring order. Reads return any row of either
  lane as it stands at the read's place in the token stream.
- SECDED on every table and counter row, checked on the lookup path, with error injection, a scrubber
  per lane that walks every row from reset and corrects it in place, and one error log.
- Flow counters in two single-port banks per lane with read-modify-write, forwarding and saturation,
  a background export sweep, and flushes that return a flow's final counts.
- Write errors on completions, export records and read-back data counted and signalled by interrupt.
- The register map of `doc/interface.rst`, checked against `include/ery_pce_regs.h` by `HeaderTest`.

## Build and test

```
make lint elab test coverage formal mutants
```

This is the command that `.ci/run` runs. The tools behind each target, their versions and their
scripts are described in `tools/README.rst`.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the top at the full and reduced sizes |
| `elab` | the synthesis front end on the whole design, which refuses latches, loops and undriven or multiply driven nets |
| `test` | every cocotb suite of `dv/sim.mk`, with the concurrent assertions and the bind files of `dv/formal` on. The unit suites and the full-size top-level suites (`top_full`, `regs_full`) run on the team's simulator, and each reduced top-level suite runs once on its Verilator build with coverage on, which gives both its results and its coverage. The full-size ones stay off Verilator because the C++ compile of their model did not finish in an hour. The long suites run as parts side by side (`top_1` to `top_4`, `stats_top_1` to `stats_top_3`, `write_errors_1` and `write_errors_2`), and `TESTS=top` runs one whole in one process |
| `coverage` | line and branch coverage of `rtl/` on Verilator over every suite but `top_full`, `regs_full` and `overflow_full` (which adds no line or branch to `overflow`). Given with `test`, it takes the reduced top-level suites' data from their runs in `test` and runs only the unit suites itself. It fails below 90 % of lines or of branches, or on a cover point bin of the top-level suites that is neither hit nor excluded with a reason (`dv/coverage/exclusions.tsv`), and writes the unhit lines and branches to `build/coverage/holes.txt` |
| `formal` | the SymbiYosys proofs of `dv/formal` at the formal size (`SIZE=2`), listed in `doc/test_plan.rst` |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` on the team's simulator, each on its own copy of the repository, against the suites listed in the `Makefile`, with a baseline run of the same tests without the fault. Given with `test`, it waits for it and takes the baseline of a row that names a whole suite from `test` where `test` ran that suite on the same simulator, and runs every other baseline in a copy |
| `release-top` | the reduced top-level suites of `test` again, on the team's simulator, before a release and outside CI |

`SIM=verilator` runs the `test` suites on the Verilator builds of `coverage`, and `TEST_JOBS` (the core
count unless given) sets the jobs that the targets of one call share. Outside CI, `make model` runs the
Murphi protocol models, `make builder-full` builds three sets of 65,536 megaflows at full size with the
tree builder alone (about five minutes) and `make synth` synthesizes the full-size top. `make pnr` lays out the reduced
top unit by unit (the units of `pnr/units.mk`) from one `pnr/config.mk` and one `syn/ery_pce.sdc`, as
described in `tools/README.rst` under Layout. `make pnr-equiv` proves each routed netlist equal to its
RTL, `make pnr-sta` times the reduced top assembled from the routed units at both corners, and `make gls`
runs one top-level test and a reset check on the synthesized netlist from X.

## Configurations

One configuration struct (`ery_pkg::ery_cfg_t`) sets every size, selected by the top parameter `SIZE`.
Simulation and `make pnr` use the reduced size. The `top_full`, `stats_full`, `overflow_full` and
`regs_full` suites run the full size, and the formal size serves only `make formal`.

| Item | Full (`SIZE=0`) | Reduced (`SIZE=1`) | Formal (`SIZE=2`) |
| --- | --- | --- | --- |
| trees per lane (last is the spare) | 9 | 4 | 2 |
| SRAM levels below the root | 11 | 4 | 3 |
| leaf rows per tree, slots per row | 1,280, 8 | 32, 8 | 2, 8 |
| flows | 65,536 | 1,024 | 4 |
| overflow entries per lane | 128 | 16 | 1 |
| token FIFO depth, mask FIFO depth, largest batch | 128, 64, 64 | 32, 16, 16 | 6, 2, 2 |
| read-back entries | 4 | 4 | 1 |
| lane latency | 45 cycles | 24 cycles | 21 cycles |

## Measured results

| Quantity | Target | Measured | Met | Make target |
| --- | --- | --- | --- | --- |
| Lint and elaboration, full and reduced sizes | clean | clean | yes | `make lint elab` |
| Unit and top-level tests with assertions | every test passes | 284 tests, all pass but `FlushRateTest` (expected failure) | no | `make test` |
| Reduced top-level suites on the team's simulator | every test passes | 129 tests, all pass but `FlushRateTest` (expected failure); 762 s on three jobs of a shared machine, 2,293 s of CPU, RTL of commit ed46487 | no | `make release-top` |
| Latency, full size, every key of both lanes | at most 48 cycles, identical | 45 cycles, identical, also for keys of every profile | yes | `make test` (`top_full`, `FullSizeLatencyTest`, `FullSizeProfileTest`) |
| Latency, reduced size, every key | identical | 24 cycles, identical | yes | `make test` (`top_1` to `top_4`) |
| Keys per cycle, keys and updates saturated | at least 7 in 8 per lane | 0.8750 in each lane | yes | `make test` (`top_3`, `SaturatedUpdatesTest`) |
| Keys per cycle, keys, updates and maintenance saturated, 100,000 cycles, admission alone | at least 7 in 8 per lane, sustained | 0.8750 (87,496 keys) with one maintenance opportunity in 8 ticks, 0.8749 (87,491) in 2; every window of W cycles at least 7W/8 − B − 1 | yes, as a sustained rate (see known issues) | `make test` (`admit`, `sustained_key_rate`) |
| The same at the top level, 6,000 cycles | as above | 0.8728 to 0.8730 per lane, 0.8750 after the first 1,000 cycles; every window within 7W/8 − B − 1 | yes, as above | `make test` (`protect`, `MaintenanceProgressTest`) |
| Table writes, both lanes offered 297.6 Mpps, host read latency 256 cycles | 100 M/s, no key dropped | 271.8 and 270.7 M/s, no key dropped | yes | `make test` (`top_4`, `WriteRateTest`) |
| The same with keys in bursts of 100 cycles and gaps of 93, source of 30 keys | 100 M/s, no key dropped | 271.6 M/s in each lane, no key dropped, at most 29 keys held | yes | `make test` (`top_4`, `BurstyWriteRateTest`) |
| Overflow writes only, as above | 100 M/s, no key dropped | 134.6 M/s per lane, no key dropped | yes | `make test` (`overflow_top`, `OverflowWriteRateTest`) |
| Export sweep, saturated hits and updates, MAINT_SHARE 2 | none stated | 32 cycles a flow (reduced size), 7.3 ms a pass computed for full size | n/a | `make test` (`stats_top`, `SweepProgressTest`) |
| Delete and flush pairs under keys of every rule in both lanes | about LAT + 20 = 44 cycles a pair (specification) | 53.7 cycles a pair | no | `make test` (`update`, `FlushRateTest`) |
| Line and branch coverage of `rtl/`, cover points | 90 % of lines and of branches, every bin hit or excluded | 97.2 % of lines (723 of 744), 99.5 % of branches (1,038 of 1,043), 278 of 278 bins hit, 15 excluded | yes | `make coverage` |
| Proofs at the formal size | every proof PASS | 14 proofs and 13 cover runs PASS, the counter proof bounded at 20 cycles | yes | `make formal` |
| One-line faults | each killed or proved equivalent, at most two waived | 66 rows: 58 killed, 7 proved equivalent, M38 waived | yes | `make mutants` |
| Murphi protocol models | pass | all three pass | yes | `make model` |
| Full-size builds of 65,536 megaflows: single-tagged L2 (VID and MACs exact, priority open), tunnel outer, mixed | one entry per L2 and tunnel megaflow, fit the eight live trees and the overflow table | 65,536 entries for 65,536 L2 and for 65,536 tunnel megaflows, 66,908 for the mixed set, all in the live trees, answers as the model's | yes | `make builder-full` |
| Synthesis, full-size top, slow corner, 575 MHz | no negative slack | +62 ps by the synthesis estimate, 2,906,189 cells, RTL of commit ed46487 with the port budgets' SDC | yes | `make synth` |
| Synthesis, reduced top with units kept apart, slow corner, 575 MHz | no negative slack | 0 ps to spare by the synthesis estimate, 823,652 cells, RTL of commit ed46487 | yes | `make pnr` (synthesis step) |
| Layout, reduced top unit by unit, WC and BC, 575 MHz | every net routed, no router DRC violation, no negative setup or hold slack | 16 of 18 unit layouts met, with port budgets that sum to the period at every boundary between units; `cmd_parse` misses setup by 110.4 ps at WC and 26.8 ps at BC, and `admit` by 90.8 ps and 33.8 ps, each on a path from an input to an output; every net routed, no router DRC violation, hold met with +7.1 ps or more; RTL of commit ed46487 | no | `make pnr` |
| Reduced top assembled from the routed units, paths between units and every reset copy, WC and BC, 575 MHz | no negative setup, hold, recovery or removal slack | setup and recovery met (worst +173.2 ps setup at WC); hold misses by 118.8 ps at WC (2,222 endpoints) and 108.6 ps at BC (3,012), removal by 102.0 ps at WC (1,170) and 101.6 ps at BC (4,384), and hold from the block's inputs into `cmd_fetch` by 77.4 ps at WC (271), from the skew between the units' own clock trees with no top-level tree to balance them; with the clock edge at every register, as the port budgets assume, no negative slack | no | `make pnr-sta` |
| Routed netlists against the RTL | every unit proved equal | all 18 units proved from reset, each unit's own target run alone, RTL of commit ed46487 | yes | `make pnr-equiv` |
| Control outputs after reset from unknown values, synthesized reduced top | known in every cycle | known in each of 4,000 cycles, RTL of commit ed46487 | yes | `make gls` (`gls-reset`) |
| `Table1Test` on the synthesized reduced top | passes | passes from unknown values, 512 results in 1,689 cycles as on the RTL, RTL of commit ed46487 | yes | `make gls` (`gls-table1`) |
| CI run on a clean clone with an empty `HOME`, eight cores | about half an hour | 11.1 minutes (663 s in make), 3,888 s of CPU (test 1,699, mutants 1,224, coverage 598, formal 244, lint 115, elab 8), layouts on the same cores; about half the CPU of the release 1.1 runs, which no change to the builds explains | yes | `.ci/run` |
| The same held to two cores | under 90 minutes | 30.4 minutes (1,821 s in make), 3,409 s of CPU (test 1,636, mutants 877, coverage 540, formal 237, lint 110, elab 9), other jobs on the machine's other six cores | yes | `taskset -c 0,1 .ci/run` |

## Known issues

- The layouts of `cmd_parse` and `admit` miss setup at both corners (-110.4 ps and -90.8 ps at WC), on
  the token FIFO's room into the parser's push and the scrubber's request into admission's token pop.
  Both are paths from an input to an output inside chains that cross about five layouts, and each layout
  charges the setup uncertainty on its own side of a boundary. A trial that charged it once per path
  brought them to -46.7 ps and -42.6 ps at WC and left two router DRC faults in `cmd_fetch`. A register
  on either side of those two interfaces would remove the misses (`tools/README.rst`, Port budgets).
- The block assembled from the unit layouts misses hold between units by up to 118.8 ps and removal on
  the reset copies by up to 102.0 ps, because the clock reaches each unit through its own tree (about
  400 ps into the trees and 32 to 74 ps into admission and the top's reset copies at WC) with no
  top-level tree to balance them. No whole-top layout with such a tree exists. With the clock edge at
  every register, which the port budgets assume, the assembled block has no negative slack
  (`tools/README.rst`, Assembled timing).
- The reduced top's synthesis estimate meets the clock with no time to spare, because synthesis gives
  spare time back for area up to the clock (`tools/README.rst`, Synthesis).
- The routed top is proved after two equal inverters that the router's resizer cloned behind one reset
  copy are merged, and with the synchronizer's flip-flops taken from the root of their clock tree
  (`tools/README.rst`, Layout equivalence).
- Lane 1, trees 1 to 3 and the second copies of the FIFOs, admission and statistics are not laid out,
  as each matches a laid-out copy but for constant lane and tree numbers (`tools/README.rst`, Layout).
- Routed netlists are proved unit by unit, as a flat check ran 22 minutes without a verdict, and the top's
  reset synchronizer is proved as a box of its own (`tools/README.rst`, Layout equivalence).
- Token credit saved while no token waits lets a window of W cycles fall short of 7W/8 keys by up to
  B + 1 (17 at the reduced size, 65 at full size), so short windows fall below seven keys in eight while
  the long-run rate is 7/8. The tests check this bound in every window, where the margin is as small as
  one key (`doc/interface.rst`, Slot scheduling).
- The proofs leave out the overflow table's scrub reads and its result path, bound fence release at the
  merger only and bound the counter proof in CI at 20 cycles (`doc/test_plan.rst`, Models and proofs).
- `make coverage` leaves out `top_full` and `regs_full`, whose full-size Verilator model takes too long
  to compile, and `overflow_full`, which adds no point to `overflow` (`doc/test_plan.rst`, Code coverage).
- Most of the 26 unhit lines and branches are function arms that Verilator never counts, and two are
  saturation arms of the scrubber's timers (`doc/test_plan.rst`, Code coverage).
- In CI the reduced top-level suites run on Verilator only, and the full-size ones (`top_full`,
  `regs_full`) on the team's simulator only. `make release-top` runs the reduced ones on the team's
  simulator before a release (`doc/test_plan.rst`, Suites and Run time).
- Mutant M38 is waived (`dv/mutants/waivers.tsv`). M64 and M65 were proved from a free power-up state,
  and M65 also from reset. M64 from reset found no difference and no verdict in 1,200 s
  (`tools/README.rst`, Mutant equivalence).
- The profile compare of an overflow entry and the select of dimension 13 have no mutant row of their
  own, because the draw took the overflow line with another operator and no operator applies to the
  select. Proofs and unit tests cover both (`doc/test_plan.rst`, Mutation testing).
- `make builder-full` takes about five minutes, so it runs outside CI (`doc/test_plan.rst`).
- The top-level suites start from a random register state and are two-state, so they do not check X
  propagation. The gate-level runs start from X (`doc/test_plan.rst`, Suites).
- `ErrorResultsTest` plants double errors only, `ECC_CORRECTED`'s cycle is checked in a unit test only,
  counter errors and limits are planted through the memory models, and read-back tests tell the lanes
  apart only where their copies differ (`doc/test_plan.rst`, Limits of the checks).
- A flush waits for every export record issued before it and holds back the commands behind it, so
  delete and flush streams run far below the table-write rate (`doc/interface.rst`, Flow statistics and
  export).
- `FlushRateTest` (`update`) fails, marked as an expected failure, at 53.7 cycles a pair against the
  specification's 44 plus 10 %, mostly because of hits (`doc/test_plan.rst`, Corner cases and review rows).
- The completion buffer and the export record writer's flow queue are flops inside their units, not
  behind the RAM wrapper (`doc/architecture.rst`, Memories).
- `rtl/ery_regs.sv` (about 640 lines) is past the 600 lines at which a unit is normally split.
- The overflow protocol model checks three commands per run, because four take about four minutes
  (`doc/interface.rst`, Overflow model).
