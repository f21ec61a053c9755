# Eryngium-PCE

Eryngium-PCE is an algorithmic packet classifier for a 2x100GbE DPU. It classifies 336-bit keys against
up to 65,536 non-overlapping megaflows held in a forest of decision trees in SRAM, with a fixed latency
for every key. Table updates arrive as commands on a host ring and travel the lookup pipeline as tokens,
so every key sees exactly the writes that entered its lane before it. Each flow's packets, bytes and
last-hit time are counted and exported to a second host ring. The block runs on one 575 MHz clock in
the ASAP7 PDK.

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

## Release 1.0

This is release 1.0 of the block. It has every feature of the requirements' first release, listed
under Features. The later work of the requirements (key profiles, four lanes, meters, per-tree
telemetry and an off-chip tier) is not part of it. No data corruption or hang is known. The release
was checked with these runs, whose figures stand under Measured results:

| Run | Make target | Outcome |
| --- | --- | --- |
| Lint and elaboration at the full and reduced sizes | `make lint elab` | clean |
| Unit and top-level tests, with the assertions and the concurrent forms of the proofs | `make test` | every test passes, one expected failure (`FlushRateTest`, see known issues) |
| Line, branch and cover point coverage | `make coverage` | above 90 % of lines and of branches, every cover point bin hit or excluded with a reason |
| Proofs at the formal size (`SIZE=2`), listed in `doc/test_plan.rst` | every proof PASS | 14 proofs and 13 cover runs PASS in the release's CI run (489 s beside the other targets, 446 s of CPU); the counter proof is bounded at 20 cycles, its unbounded form (`FORMAL_LONG=1`) passed in 6.5 and in 9.2 minutes | `make formal` |
| Deliberate one-line faults | `make mutants` | every row killed, proved equivalent or waived with a reason |
| Murphi protocol models | `make model` | the three models pass |
| Full-size synthesis | `make synth` | the clock met by the synthesis estimate |
| Layout of every unit at the reduced size, WC and BC | `make pnr` | every unit passes |
| Routed netlists against the RTL | `make pnr-equiv` | every unit proved from reset |
| Gate-level runs of the synthesized reduced top | `make gls` | `Table1Test` and the reset check pass from unknown values |

Three targets are missed, each with its best figure under Measured results and in the known issues:
the CI run's half hour on eight cores and its time on two cores, seven keys in eight in short windows
while keys, updates and maintenance are all saturated, and the specification's figure for a stream of
delete and flush pairs. The layout, the equivalence proofs and the gate-level runs were made
on the RTL as it stands (`rtl/` unchanged since commit 1d24a51). Lane 1, trees 1 to 3 and the second
copies of the lane's units are represented in the layout by the copies that were laid out.

## Features

- Top level `ery_pce_top` with two AXI4-Stream key inputs and result outputs, a 256-bit AXI4 master, an
  AXI4-Lite slave and `irq`.
- Two lanes, each with its own admission, pipeline, copy of every table and token FIFO. Admission has a
  registered `tready`, a token credit with a reserved share of one slot in N, result credits equal to
  the credit loop, and a 32-bit token stamp on every result.
- The tree forest generated from the configuration struct: a root in registers, SRAM levels of three
  cycles each, bubbles for short paths, and a leaf stage with eight parallel prefix matches.
- An overflow table of ternary entries in flops per lane (128 at full size), compared with every key
  beside the root and written by one token whose mask half comes from a per-lane side FIFO.
- Merger with the live mask, hit, miss, conflict and ECC error results over the trees and the overflow
  table, in order, through a result buffer. A flow seen twice with one index (a move between trees or
  into the overflow table) is a hit.
- Command processor: ring fetch with AXI4 bursts, node, rule-slot, overflow and tree-map writes, batches
  that enter both lanes whole or not at all, fences, flow flushes, NOP and reads, with completions in
  ring order. Each token is written into both lanes' token FIFOs in one cycle, and the lanes drift by up
  to the FIFO depth.
- Read-back of any row of either lane (node, rule slot, overflow entry, tree map or a flow's counters)
  as it stands at the read's place in the token stream, written to a host buffer with its check bits and
  a status word.
- SECDED on every node, rule-slot, overflow and counter row, checked on the lookup path, with error
  injection on node, rule-slot and overflow writes. Every overflow entry's full syndrome is checked for
  every key. A scrubber in each lane corrects rows in place through free and reserved slots, and scrubs
  the row of a correctable lookup error next. Its walk runs from reset, one row index every 1,024 cycles
  (`SCRUB_PERIOD`), so rows that no key reads are scrubbed too. One error log for both lanes merges
  repeats and counts what it drops.
- One reset synchronizer whose second stage is a register for each unit, all released on the same edge.
  Every valid and ready at the ports is gated by a register of its own unit, and registers that hold only
  data have no reset.
- Maintenance slots in admission for scrubs and statistics gaps, with the reserved slot alternating
  parity.
- Flow counters in two single-port banks per lane with read-modify-write, forwarding, poison on an
  uncorrectable row and saturation, a background export sweep to the export ring, and flushes that
  return a flow's final counts. One write arbiter shares the AXI4 write channel.
- Error responses on completion, export record and read-back data writes are counted and raise their
  own interrupt bits, with the ring index of the first failed completion and the flow of the first
  failed record captured, and the block moves on as after a good response.
- The register map of `doc/interface.rst` in full: rings, doorbells, control, status, token and
  maintenance shares, live masks, lane, command and ECC counters, the error log window, pacing and
  interrupts. `HeaderTest` (`regs` suite) compiles the header `include/ery_pce_regs.h` and checks it
  against the testbench's register model, and checks every register of the block against that model.

## Build and test

```
make lint elab test coverage formal mutants
```

This is the command that `.ci/run` runs.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the top at the full and reduced sizes |
| `elab` | the synthesis front end on the whole design, which refuses latches, loops and undriven or multiply driven nets |
| `test` | every cocotb suite of `dv/sim.mk`, with the concurrent assertions and the bind files of `dv/formal` on. The unit suites and the full-size top-level suites (`top_full`, `regs_full`) run on the team's simulator, and each reduced top-level suite runs once on its Verilator build with coverage on, which gives both its results and its coverage. The full-size ones stay off Verilator because the C++ compile of their model did not finish in an hour. The long suites run as parts side by side (`top_1` to `top_4`, `stats_top_1` to `stats_top_3`, `write_errors_1` and `write_errors_2`), and `TESTS=top` runs one whole in one process |
| `coverage` | line and branch coverage of `rtl/` on Verilator over every suite but `top_full`, `regs_full` and `overflow_full` (which adds no line or branch to `overflow`). Given with `test`, it takes the reduced top-level suites' data from their runs in `test` and runs only the unit suites itself. It fails below 90 % of lines or of branches, or on a cover point bin of the top-level suites that is neither hit nor excluded with a reason (`dv/coverage/exclusions.tsv`), and writes the unhit lines and branches to `build/coverage/holes.txt` |
| `formal` | the SymbiYosys proofs of `dv/formal` at the formal size (`SIZE=2`), listed in `doc/test_plan.rst` |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` on the team's simulator, each on its own copy of the repository, against the suites listed in the `Makefile`, with a baseline run of the same tests without the fault. Given with `test`, it waits for it and takes the baseline of a row that names a whole suite from `test` where `test` ran that suite on the same simulator, and runs every other baseline in a copy |
| `release-top` | the reduced top-level suites of `test` again, on the team's simulator, before a release and outside CI |

`SIM=verilator` runs the `test` suites on Verilator, on the builds that `coverage` shares. Make runs
`TEST_JOBS` jobs at once (the core count unless given, or `-j`), and the targets named in one call share
them, so `.ci/run` runs all six side by side. The C++ compiles of the Verilator builds and the mutant runs
take their slots from the same job server. Each job prints its wall time and the CPU time of its
processes when it ends, and each target prints the same for all of its jobs on a line that begins with
`time:`. Outside CI, `make model` runs the three Murphi protocol models and `make synth` synthesizes the
full-size top. `make pnr` synthesizes the reduced top with its units kept apart, lays out each unit of
`pnr/units.mk` alone at the slow and fast corners with `pnr/config.mk` and `syn/ery_pce.sdc`, and
`pnr/check_layout.py` fails it on any unrouted net, router DRC violation or negative slack in any unit.
`make pnr-equiv` proves the routed netlist of each unit equal to its RTL module, and `make gls` runs one
top-level test and a reset check from unknown values on the synthesized netlist. The tools behind each
target, the simulator that `make test` uses by default, their versions and the scripts are in `tools/`
(see `tools/README.rst`).

## Configurations

One configuration struct (`ery_pkg::ery_cfg_t`) sets every size, selected by the top parameter `SIZE`.
Simulation and `make pnr` use the reduced size, which `make pnr` lays out unit by unit (see Layout).
The formal size serves only the proofs of `make formal`, and holds
every array in flops. The `top_full`, `stats_full`, `overflow_full` and `regs_full` suites run the
full size.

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

## Layout

`make pnr` lays out the reduced top unit by unit, because the whole top (about 750,000 cells and 700
memory macros) had not reached routing after 41 minutes of placement, with 460 ps of setup slack
still missing on the reset net. Synthesis keeps the units of
`pnr/units.mk` apart with the ports of their text, and each unit is laid out alone from that netlist
with the one `pnr/config.mk` and the one `syn/ery_pce.sdc`, at the slow (WC) and fast (BC) corners
of ASAP7 at 575 MHz. The lane and the top are laid out as their own logic, with the units below them
taken out and the pins of those units as ports. Lane 0 stands for both lanes and its tree 0 for all
four trees, because the copies differ only in the constant lane and tree numbers that they compare
tokens with and put in error locations. The 18 layouts therefore hold every unit of the block once,
318,436 of the 818,512 cells after synthesis.

The ports of a unit are timed with input and output delays of 350 ps (maximum) and 100 ps and 0 ps
(minimum) against a copy of the clock with 100 ps of source latency, which stands for the clock tree
on the far side. A path from one unit into another is therefore timed in two parts, each within its
port budget, and not end to end. The synthesis estimate of the whole top times such paths whole. The
tools and the runs that set these figures are described in `tools/README.rst`.

Hold is repaired with a margin of 20 ps, and `pnr/repair_hold.tcl` repairs it a second time after clock
tree synthesis with no cap on the delay buffers that it adds. The lane's own logic needs this. Its die
is sized for its 27,281 pins (449 um square), so its clock tree reaches the 8,028 registers with a
latency of about 550 ps at WC, and a path from an input, timed against the 100 ps of the far side's
tree, needs up to 375 ps of delay. The flow's own repair stops at 14,376 buffers (a fifth of the
instances), and the lane's layout ends with some 75,000 timing repair buffers beside its 25,965 cells
after synthesis.

The command fetch unit gets a die at 25 % utilization and 6 um around its eight register files, and
`pnr/align_macros.tcl` moves each of them so that an M5 track runs along its pin edge, because the
router could not otherwise reach the pins, which sit between the macro's M4 supply rails. In every
unit, `pnr/route_again.tcl` routes again while the router's report lists violations.

| Unit | Instance | Cells after synthesis | Macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Nets routed | Router DRC |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| overflow | `g_lane[0].u_lane/u_overflow` | 79,071 | 0 | 577.6 | 48.8 | 835.2 | 19.2 | 91581/91581 | 0 |
| tree | `g_lane[0].u_lane/g_tree[0].u_tree` | 50,803 | 72 | 440.1 | 48.6 | 854.2 | 15.8 | 69047/69047 | 0 |
| export | `u_export` | 37,101 | 0 | 272.8 | 34.3 | 765.2 | 17.5 | 43650/43650 | 0 |
| lane | `g_lane[0].u_lane` | 25,965 | 0 | 126.1 | 55.5 | 630.8 | 16.5 | 123936/123936 | 0 |
| cmd_cpl | `u_cmd_cpl` | 19,442 | 0 | 313.7 | 45.4 | 779.3 | 19.6 | 21853/21853 | 0 |
| read_back | `u_read_back` | 19,372 | 0 | 287.5 | 35.8 | 889.0 | 19.3 | 27617/27617 | 0 |
| cmd_parse | `u_cmd_parse` | 17,449 | 0 | 618.0 | 47.3 | 836.6 | 15.5 | 20072/20072 | 0 |
| err_log | `u_err_log` | 15,656 | 0 | 357.7 | 37.9 | 825.8 | 13.6 | 17889/17889 | 0 |
| stats | `g_lane[0].u_stats` | 14,396 | 40 | 370.1 | 44.9 | 719.0 | 11.9 | 18655/18655 | 0 |
| merge | `g_lane[0].u_lane/u_merge` | 9,304 | 0 | 893.8 | 43.8 | 941.4 | 13.6 | 12408/12408 | 0 |
| scrub | `g_lane[0].u_lane/u_scrub` | 8,403 | 0 | 392.5 | 63.2 | 819.7 | 20.0 | 13204/13204 | 0 |
| cmd_fetch | `u_cmd_fetch` | 6,118 | 8 | 316.8 | 38.7 | 784.5 | 16.0 | 9488/9488 | 0 |
| regs | `u_regs` | 4,152 | 0 | 226.0 | 67.3 | 763.0 | 13.5 | 5787/5787 | 0 |
| tokens | `g_lane[0].u_tokens` | 3,833 | 10 | 696.5 | 48.0 | 1011.5 | 11.3 | 7287/7287 | 0 |
| admit | `g_lane[0].u_admit` | 3,212 | 0 | 394.5 | 65.8 | 819.7 | 14.2 | 7572/7572 | 0 |
| masks | `g_lane[0].u_masks` | 2,198 | 8 | 820.2 | 60.3 | 1050.8 | 10.1 | 4758/4758 | 0 |
| axi_wr_arb | `u_axi_wr_arb` | 1,589 | 0 | 590.9 | 73.2 | 793.1 | 16.6 | 5273/5273 | 0 |
| top | `(top)` | 372 | 0 | 159.0 | 66.8 | 736.5 | 16.8 | 719/719 | 0 |

The lane and the top rows are their own logic alone. Slack is the worst of every path group at the
corner, from `make pnr` (`pnr/check_layout.py`).

## Measured results

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, full size, every key of both lanes | at most 48 cycles, identical | 45 cycles, identical | `make test` (`top_full`, `FullSizeLatencyTest`) |
| Latency, reduced size, every key | identical | 24 cycles, identical | `make test` (`top_1` to `top_4`) |
| Keys per cycle, keys and updates saturated | at least 7 in 8 per lane | 0.8750 in each lane | `make test` (`top_3`, `SaturatedUpdatesTest`) |
| Keys per cycle, keys, updates and maintenance saturated | at least 7 in 8 per lane | 0.871 to 0.874 per window, within 7W/8 − B − 1 (see known issues) | `make test` (`protect`, `MaintenanceProgressTest`) |
| Table writes applied, both lanes offered 297.6 Mpps, host read latency 256 cycles | 100 M/s (one in 5.75 cycles) | 270.2 and 270.9 M/s (0.470 and 0.471 per cycle), no key dropped | `make test` (`top_4`, `WriteRateTest`) |
| The same with keys in bursts of 100 cycles and gaps of 93, from a source holding ⌈L/N⌉ + B + 1 = 30 keys | 100 M/s, no key dropped | 271.3 and 270.9 M/s (0.472 and 0.471 per cycle), no key dropped, at most 29 keys held | `make test` (`top_4`, `BurstyWriteRateTest`) |
| Export sweep under saturated hits and updates, MAINT_SHARE 2 | none stated | 32 cycles a flow, 32,768 cycles a pass (reduced size); 4,194,304 cycles (7.3 ms) computed for the full size | `make test` (`stats_top`, `SweepProgressTest`) |
| Delete and flush pairs, keys of every rule offered in every cycle of both lanes, outputs ready, no export record outstanding | about LAT + 20 cycles a pair by the specification (44 at reduced size, 65 at full size), no requirement | not met: 53.7 cycles a pair in each lane at reduced size (see known issues) | `make test` (`update`, `FlushRateTest`) |
| Overflow writes only, both lanes offered 297.6 Mpps, host read latency 256 cycles | 100 M/s (one in 5.75 cycles) | 134.6 M/s per lane (one in 4.27 cycles), no key dropped | `make test` (`overflow_top`, `OverflowWriteRateTest`) |
| Proofs at the formal size (`SIZE=2`), listed in `doc/test_plan.rst` | every proof PASS | 14 proofs and 13 cover runs PASS in the release's CI run (489 s beside the other targets, 446 s of CPU); the counter proof is bounded at 20 cycles, its unbounded form (`FORMAL_LONG=1`) passed in 6.5 and in 9.2 minutes | `make formal` |
| CI run, `.ci/run` on a clean clone with an empty `HOME`, eight cores | about half an hour | not met: 53 minutes (3,175 s in make), passed, on the release's tree with the machine otherwise idle; 18,853 s of CPU (lint 208, elab 21, formal 446, test 6,204, coverage 8,965, mutants 3,002), with 250 tests in `make test` | `.ci/run` |
| CI run as above, held to two cores | under 90 minutes | not met: not measured; the 18,853 s of CPU of the eight-core run need at least 157 minutes on two cores, over CI's two hours | `taskset -c 0,1 .ci/run` |
| Line and branch coverage of `rtl/` | at least 90 % of lines and of branches | 97.3 % of lines (719 of 739) and 99.5 % of branches (1,038 of 1,043) over every suite but `top_full`, `regs_full` and `overflow_full`, 222 of 222 cover point bins hit over 13 top-level suites, 15 excluded with a reason | `make coverage` |
| Synthesis, full-size top, slow corner, 575 MHz | no negative slack | 26 ps spare by the synthesis layout estimate; 2,893,190 cells, 594,039 registers, 2,222 SRAM and register-file macros, 6,265,335 um2; RTL of commit 1d24a51 | `make synth` |
| Synthesis, reduced top (SIZE 1) with its units kept apart, slow corner, 575 MHz | no negative slack | 3 ps spare by the synthesis layout estimate, on a path inside a leaf stage of a tree; 818,512 cells, 165,703 registers, 700 SRAM and register-file macros, 184,981 um2 | `make pnr` (synthesis step) |
| Control outputs after reset from unknown register values, synthesized reduced top | every valid, ready, `irq` and AXI control output known in every cycle | known in each of 4,000 cycles; netlist of the RTL of commit 1d24a51 with its units kept apart (818,512 cells), 90 minutes of simulation, 9.7 GB | `make gls` (`gls-reset`) |
| `Table1Test` on the synthesized reduced top | passes | passes from unknown register values: 512 results in lane 0 (320 hits, 192 misses) in 1,689 cycles, as on the RTL at the same seed; netlist of the RTL of commit 1d24a51 with its units kept apart (818,512 cells), 55 minutes of simulation, 9.8 GB | `make gls` (`gls-table1`) |
| Routed netlists equal to the RTL, unit by unit | every unit proved | met for the 18 unit layouts of `make pnr`: each proved equal from reset with the guard against pulses on clocks and clears on, the top with its reset synchronizer as a box proved alone; the longest the lane's own logic with its units' synthesized netlists inside (24 minutes, 3.7 GB) | `make pnr-equiv` |
| Layout, reduced top (SIZE 1) unit by unit, WC and BC corners, 575 MHz | every net routed, no router DRC violation, no negative setup or hold slack at either corner | met in all 18 unit layouts: every net routed, no router DRC violation, worst setup slack +126.1 ps (the lane's own logic at WC), worst hold slack +10.1 ps (the mask FIFO at BC); RTL of commit 1d04dbd | `make pnr` |

The synthesis figures come from the tool's estimate of wires, clock tree and port buffers. The
full-size run reports -824 ps before any buffering repair, on wide nets that layout buffers, and its
latest estimated path runs inside a leaf stage (tree 1 of lane 1), from a rule RAM's row select register
into a partial syndrome register. It ran for 27 minutes on three threads of a shared machine (1,247 s
of CPU) and peaked at 9.6 GB. The full syndrome check of every overflow entry on the lookup path
accounts for about 270,000 of the cells. The reduced
top was synthesized with its units kept apart for the layout. Its estimate meets the clock with 3 ps to
spare, on the same kind of path in one of the trees of lane 0, and the layout of tree 0, which stands
for every tree, meets it with 440 ps to spare at WC.

## Known issues

- Unit layouts time a path from one unit into another in two parts, each against the port budgets of
  the SDC, and not end to end, and hold across a unit boundary is checked against a far-side clock tree
  of 100 ps at both corners. The synthesis estimate of the whole reduced top times such paths whole.
  The lane's own logic sits on a die sized for its pins, whose clock tree is far longer than the 100 ps
  of the far side, so its layout carries some 75,000 timing repair buffers, most of them hold delay
  behind its inputs, which a layout of the lane with its units inside would not need.
- Lane 1, trees 1 to 3 of each lane and the second copies of the token and mask FIFOs, admission and
  statistics are not laid out. Each is the same netlist as the copy laid out, or differs from it only
  in the constant lane and tree numbers that it compares tokens with and puts in error locations.
- The routed netlists are checked unit by unit (`make pnr-equiv`), because a flat check of the reduced
  top from reset ran 22 minutes without a verdict and was stopped for memory. Each unit is proved from
  reset with the checker's guard against pulses on clocks and clears on. That guard finds no partner in
  the reference for a register that drives a clear, so the top's own logic failed it at its reset
  synchronizer. The synchronizer's cells are therefore taken out of the top's layout into a box of their
  own, which the top compares at its pins and which is proved alone (see `tools/README.rst`). The proofs
  assume a start from reset with `rst_n` low for one clock, and the lane is proved with the synthesized
  netlists of its units inside, whose routed netlists are proved as units of their own. The top-level
  mutant proofs (M46, M52) ran before the synchronizer was boxed, with the guard turned off.
- Keys per cycle: credit saved while no token waits is spent later, so tokens and maintenance take at
  most ⌈W/N⌉ + B + 1 slots in a window of W cycles (B the largest batch). A lane therefore accepts at
  least 7W/8 − B − 1 keys in any window, and seven in eight over long runs, but a short window that
  starts with a full credit can fall below seven in eight. With keys, updates and maintenance saturated,
  `MaintenanceProgressTest` measured 0.871 to 0.874 keys per cycle in its windows, against 0.875.
- The formal target proves that a key's reads of the tree tables, its overflow compare and the live
  mask of its result see all of a batch or none of it. The overflow proof leaves out scrub reads, with
  the in-place correction and the bad mark, and the compare's result on its way to the merger, whose
  proof took 7.5 minutes on a loaded machine. Fence release is bounded at the merger only, not from
  the command to its completion. The counter proof that CI runs is bounded at 20 cycles; its unbounded
  form (`FORMAL_LONG=1`) passed in 6.5 and 9.2 minutes, too long for CI. Simulation checks all of
  these.
- `make coverage` leaves out `top_full` and `regs_full`, whose Verilator model of the full-size top had
  not finished compiling after an hour on a shared machine. The reduced top runs the same RTL at smaller
  parameters. It also leaves out `overflow_full`, whose model took 877 s of CPU to build and 62 s to
  run. Every line and branch point of that run is also in the `overflow` suite's run, and each that it
  hit was hit there, so the figures do not change.
- Of the 25 unhit lines and branches, most are `case` and `if` arms that return from a function
  (`ery_pkg::key_dim`, the event decode of `ery_regs`, the check positions of `ery_lane` and the syndrome
  class of `ery_read_back`). Verilator 5.052 never counts such an arm even when it runs, as a small
  example showed. Two more are the arms at which the scrubber's 32-bit elapsed and waiting times stop at
  their largest value, which no test reaches in simulation time.
- CI time: every target of `.ci/run` shares one job server, the Verilator builds compile through ccache,
  a mutant row stops at its first killing test, cocotb's paths are found once per run, the mutant
  target takes the baselines of the suites that its rows name whole from `make test` in the same call,
  `make coverage` leaves out `overflow_full`, and `StampWrapTest` starts its token stamps near 65,536
  instead of issuing 65,600 writes. The release's run still needed 18,853 s of CPU, because the soak
  suite and five new top-level tests came in beside these savings. It took 53 minutes on eight cores,
  against the half hour that CI aims at, and cannot finish on two cores within CI's two hours. Coverage
  (8,965 s) and test (6,204 s) are the bulk, and the last coverage jobs to end were the `stats_top` and
  `write_errors` suites, each run whole. Most of the CPU cannot be cut by the testbench: the simulators
  spend 82 to 85 % of a top-level test in the design and 10 to 15 % in Python, and a top-level test
  costs about as much CPU on the Verilator build as on the default simulator (31 s and 26 s for
  `LeafDoubleErrorTest`), so `make coverage` repeats the cost of `make test` on top of its builds. The
  reduced top's Verilator build took 1,404 s of CPU from an empty cache. At `-O0` it compiled in 600 s
  in place of 1,321 s, but the test ran 3.3 times slower, so the builds stay at `-O1`. The next steps
  are to make only the signals that the testbench reaches public in the Verilator builds, in place of
  `--public-flat-rw` (54 % of the Verilator run above is spent in the model's input-combinational
  region), to split the long suites into parts as the top-level tests are, and to leave out of
  `make coverage` the top-level suites that add no line, branch or cover bin to the others, measured on
  the merged data of a full run. Of the two full-size unit suites, `stats_full` hits one branch
  (`rtl/ery_stats.sv`, line 242) that `stats` misses, so it stays.
- Mutants: all 62 rows of `dv/mutants/mutants.tsv` run in CI. In the last run (`dv/mutants/results.tsv`)
  54 were killed, seven survivors are proved equivalent by the equivalence checker, and M38 is waived
  with its reason in `dv/mutants/waivers.tsv`. M38 sets a reset value that only an operation in the first
  two cycles after reset could see, and the statistics unit takes no operation before its counter
  initialization ends, so the unit test of an operation in the first cycle that takes one
  (`first_cycle_after_reset`) does not kill it, and its equivalence runs from reset ended without a
  verdict after 20 and 40 minutes. The proofs at the top level (M46, M52) ran with the checker's guard
  against pulses on clocks and resets turned off, and those through the overflow and read-back wrappers
  (M64, M65) from a free power-up state, M65 also from reset.
- The top-level suites start from a random register state, which makes the top two-state there, so X
  propagation is not checked in them. On the synthesized netlist, `Table1Test` and the reset check start
  from X.
- `ErrorResultsTest` plants a double error, not a single one, in the rule slot that it checks. A lookup
  of a row with a single error hands the row to the scrubber, which may correct it while the keys run,
  and the test's scoreboard cannot tell from which key on the row is good again. Single errors on the
  lookup path, with keys running until the scrubber rewrites the row, are checked by
  `ScrubSingleErrorTest` (`protect`).
- The cycle in which `ECC_CORRECTED` counts a correction is checked only in the error log's unit test,
  from the specification's slot rule and the scrubber's delays to the log. The top-level tests check
  the count after each scrub, not the cycle.
- Error injection covers node, rule-slot and overflow writes. Counter rows cannot be reached by a
  command, so the counter error tests plant their errors through the memory models, and the test of a
  third upset on an overflow entry marked bad plants it through the unit testbench.
- Read-back tests can tell which lane answered a table read only where the two lanes' copies differ
  (`ReadLaneTest`). Counter reads are checked as the sum of both banks, because the split between the
  banks follows cycle parity, and their last-hit times are checked against a window of the lane latency
  after the last hit (`CounterReadTimeTest`), because the specification gives no exact cycle.
- Counter wrap, the saturation of the flow counters, `ELOG_COUNT` and the dropped count are reached by
  planting values near the limit through the memory models and the counter registers, not by traffic.
- A flush completion waits for every export record issued before it opened, of any flow, and only one
  fence or flush is open at a time, so streams of delete and flush run far below the table-write rate
  (one flush per lane trip and record response).
- `FlushRateTest` (`update`) fails and is marked as an expected failure. A stream of delete and flush
  pairs applies one delete every 53.7 cycles at reduced size with keys of every rule offered in both
  lanes, where the specification gives about LAT + 20 = 44 cycles and the test allows 10 % above that.
  Each flush takes 46.9 cycles from its admission in the later lane to the issue of its completion
  write, and the next flush enters 6.0 cycles after that. The same stream gave 49.0 cycles a pair when
  every key missed and 47.0 with no keys, so most of the excess comes with hits, under which a flush's
  clear of the second counter bank waits for a gap in that bank. The specification does not say whether
  its figure holds under such hits.
- The completion buffer (128 x 31 bits) sits in flops inside the completion writer rather than behind
  the RAM wrapper, and so does the record writer's queue of the flows of sent export records (128 x 16
  bits). Each is under the wrapper's flop limit of 4,096 bits.
- `rtl/ery_regs.sv` (about 640 lines) is past the 600 lines at which a unit is normally split.
- The overflow protocol model checks three commands per run. Four commands also pass but take about
  four minutes, so the shipped size stays at three.
