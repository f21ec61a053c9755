# Eryngium-PCE

Eryngium-PCE is an algorithmic packet classifier for a 2x100GbE DPU. It classifies 336-bit keys against
up to 65,536 non-overlapping megaflows held in a forest of decision trees in SRAM, with a fixed latency
for every key. Table updates arrive as commands on a host ring and travel the lookup pipeline as tokens,
so every key sees exactly the writes that entered its lane before it. Each flow's packets, bytes and
last-hit time are counted and exported to a second host ring. The block runs on one 575 MHz clock in
the ASAP7 PDK.

```
                 +-----------+   +-----------------------------------+   +---------------+
 s0_key_* ------>| admission |-->| root | level 1..L | leaf  x trees  |-->| merger        |--> m0_res_*
 s1_key_* --->   +-----------+   +-----------------------------------+   | result buffer |--> m1_res_*
   (lane 1 the same)  ^  ^  ^              scrub reads and writes         +---------------+
                      |  |  +-- scrubber <------------------------------------+   |  |
                      |  +----- statistics gaps <--- export sweep <-- flow counters (2 banks)
                      | tokens (both lanes)               |                   |
 m_axi_* <--> command fetch --> parse, SECDED --> token FIFOs     releases, flush counts
         <--  write arbiter <-- completion writer, export records  <---------+
 s_axil_* <-> registers, counters, error log, irq
```

The interface is specified in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`, the
review of the plan in `doc/design_review.rst` and the tests in `doc/test_plan.rst`. Software uses the
register header `include/ery_pce_regs.h`.

## Features in this build

- Top level `ery_pce_top` with its final ports: two AXI4-Stream key inputs and result outputs, a
  256-bit AXI4 master, an AXI4-Lite slave and `irq`.
- Two lanes, each with its own admission, pipeline, copy of every table and token FIFO. Admission has a
  registered `tready`, a token credit with a reserved share of one slot in N, result credits equal to
  the credit loop, and a 32-bit token stamp on every result.
- The tree forest generated from the configuration struct: a root in registers, SRAM levels of three
  cycles each, bubbles for short paths, and a leaf stage with eight parallel prefix matches.
- Merger with the live mask, hit, miss, conflict and ECC error results, in order, through a result
  buffer. A flow seen twice with one index (a move between trees) is a hit.
- Command processor: ring fetch with AXI4 bursts, node, rule-slot and tree-map writes, batches that
  enter both lanes whole or not at all, fences, flow flushes and NOP, with completions in ring order.
  Each token is written into both lanes' token FIFOs in one cycle, and the lanes drift by up to the FIFO
  depth.
- SECDED on every node, rule-slot and counter row, checked on the lookup path, with error injection on
  node and rule-slot writes. A scrubber in each lane corrects rows in place through free and reserved
  slots, and scrubs the row of a correctable lookup error next. One error log for both lanes merges
  repeats and counts what it drops.
- Maintenance slots in admission for scrubs and statistics gaps, with the reserved slot alternating
  parity.
- Flow counters in two single-port banks per lane with read-modify-write, forwarding, poison on an
  uncorrectable row and saturation, a background export sweep to the export ring, and flushes that
  return a flow's final counts. One write arbiter shares the AXI4 write channel.
- Registers for the rings, doorbells, control, status, token and maintenance shares, live masks, lane,
  command and ECC counters, the error log window, pacing and interrupts.

## Build and test

```
make lint elab test mutants
```

This is the command that `.ci/run` runs. `lint` runs Verilator and slang on the top at both sizes,
`elab` checks the whole design for latches, loops and undriven or multiply driven nets in synthesis,
`test` runs the cocotb suites of `dv/sim.mk` on the team's simulator and `mutants` runs the mutant rows
of `dv/mutants/mutants.tsv` whose suites are listed in the `Makefile`. `SIM=verilator` runs the same
suites on Verilator. `make model` runs the two Murphi protocol models outside CI, and `make synth`
synthesizes the full-size top. The tools behind each target, the simulator that `make test` uses by
default, their versions and the scripts are in `tools/` (see `tools/README.rst`).

## Configurations

One configuration struct (`ery_pkg::ery_cfg_t`) sets every size, selected by the top parameter `SIZE`.
Simulation uses the reduced size, and the layout run will too. The `top_full` and `stats_full` suites
run the full size.

| Item | Full (`SIZE=0`) | Reduced (`SIZE=1`) |
| --- | --- | --- |
| trees per lane (last is the spare) | 9 | 4 |
| SRAM levels below the root | 11 | 4 |
| leaf rows per tree, slots per row | 1,280, 8 | 32, 8 |
| flows | 65,536 | 1,024 |
| token FIFO depth, largest batch | 128, 64 | 32, 16 |
| lane latency | 45 cycles | 24 cycles |

## Measured results

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, full size, every key of both lanes | at most 48 cycles, identical | 45 cycles, identical | `make test` (`top_full`, `FullSizeLatencyTest`) |
| Latency, reduced size, every key | identical | 24 cycles, identical | `make test` (`top`) |
| Keys per cycle, keys and updates saturated | at least 7 in 8 per lane | 0.8750 in each lane | `make test` (`top`, `SaturatedUpdatesTest`) |
| Keys per cycle, keys, updates and maintenance saturated | at least 7 in 8 per lane | 0.871 to 0.874 per window, within 7W/8 − B − 1 (see known issues) | `make test` (`protect`, `MaintenanceProgressTest`) |
| Table writes applied, both lanes offered 297.6 Mpps, host read latency 256 cycles | 100 M/s (one in 5.75 cycles) | 270.3 and 270.8 M/s (0.470 per cycle), no key dropped | `make test` (`top`, `WriteRateTest`) |
| The same with keys offered in bursts | 100 M/s | 160.7 and 160.8 M/s, no key dropped | `make test` (`top`, `BurstyWriteRateTest`) |
| Export sweep under saturated hits and updates, MAINT_SHARE 2 | none stated | 32 cycles a flow, 32,768 cycles a pass (reduced size); 4,194,304 cycles (7.3 ms) computed for the full size | `make test` (`stats_top`, `SweepProgressTest`) |
| Synthesis, full-size top, slow corner, 575 MHz | no negative slack | 7 ps spare by the synthesis layout estimate; 1,621,655 cells, 2,190 SRAM and register-file macros | `make synth` |

The synthesis figure comes from the tool's estimate of wires, clock tree and port buffers. The same run
reports -818 ps before any buffering repair. The worst estimated path runs from a leaf RAM's row-select
register through the output mux into one part of the 403-bit SECDED check of a rule slot. No layout has
been run.

## Known issues

- The overflow table, overflow writes and read-back are not built. OVF_WR (with its OVF_MASK) and READ
  complete with status NOT_SUPPORTED, no key meets an overflow entry, and cause 3 never occurs.
- Keys per cycle: credit saved while no token waits is spent later, so tokens and maintenance take at
  most ⌈W/N⌉ + B + 1 slots in a window of W cycles (B the largest batch). A lane therefore accepts at
  least 7W/8 − B − 1 keys in any window, and seven in eight over long runs, but a short window that
  starts with a full credit can fall below seven in eight.
- The full-size synthesis meets 575 MHz with 7 ps to spare by the estimate alone. No layout and no
  `make pnr` have been run, and the margin is too thin to rely on.
- The coverage and formal targets do not exist yet.
- Mutants: all 52 rows of `dv/mutants/mutants.tsv` run in CI. In the last run (`dv/mutants/results.tsv`)
  45 were killed, six survivors are proved equivalent by the equivalence checker, and M38 (a reset value
  that only an operation in the first two cycles after reset could see) is waived with its reason in
  `dv/mutants/waivers.tsv`. The proofs at the top level (M46, M49, M52) ran with the checker's guard
  against pulses on clocks and resets turned off.
- The top-level suites start from a random register state, which makes the top two-state there, so X
  propagation is not checked.
- Error injection covers node and rule-slot writes. Counter rows cannot be reached by a command, so the
  counter error tests plant their errors through the memory models.
- A flush completion waits for every export record issued before it opened, of any flow, and only one
  fence or flush is open at a time, so streams of delete and flush run far below the table-write rate
  (one flush per lane trip and record response).
- The completion buffer (128 x 31 bits) sits in flops inside the completion writer rather than behind
  the RAM wrapper. It is under the wrapper's flop limit of 4,096 bits.
- `rtl/ery_export.sv` holds about 800 lines, past the 600 lines at which a unit is normally split.
- The planned tests of `doc/test_plan.rst` wait for the features above.
