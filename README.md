# Eryngium-PCE

Eryngium-PCE is an algorithmic packet classifier for a 2x100GbE DPU. It classifies 336-bit keys against
up to 65,536 non-overlapping megaflows held in a forest of decision trees in SRAM, with a fixed latency
for every key. Table updates arrive as commands on a host ring and travel the lookup pipeline as tokens,
so every key sees exactly the writes that entered its lane before it. The block runs on one 575 MHz
clock in the ASAP7 PDK.

```
                 +-----------+   +------------------------------------+   +---------------+
 s0_key_* ------>| admission |-->| root | level 1..L | leaf  x trees   |-->| merger        |--> m0_res_*
                 +-----------+   +------------------------------------+   | result buffer |
                      ^ tokens                                            +---------------+
                      |
 m_axi_* <--> command fetch --> parse, SECDED encode --> token FIFO
         <--  completion writer <-- completions
 s_axil_* <-> registers, counters, irq
```

The interface is specified in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`, the
review of the plan in `doc/design_review.rst` and the tests in `doc/test_plan.rst`. Software uses the
register header `include/ery_pce_regs.h`.

## Features in this build

- Top level `ery_pce_top` with its final ports: two AXI4-Stream key inputs and result outputs, a
  256-bit AXI4 master, an AXI4-Lite slave and `irq`.
- Lane 0 end to end: admission with registered `tready`, token credit with a reserved share of one slot
  in N, result credits equal to the credit loop, an initialization sweep of every RAM row after reset,
  and a 32-bit token stamp on every result.
- The tree forest generated from the configuration struct: a root in registers, SRAM levels of three
  cycles each, bubbles for short paths, and a leaf stage with eight parallel prefix matches.
- Merger with the live mask, hit, miss, conflict and ECC error results, in order, through a result
  buffer.
- SECDED on every node and rule-slot row, checked on the lookup path, with the error-injection field.
- Command processor: ring fetch with AXI4 bursts, validation of node writes (root included), rule-slot
  writes and nop, a token FIFO with speculative write, commit and rollback, and completions in ring
  order.
- Registers for the rings, doorbells, control, status, token share, live masks, lane and command
  counters and interrupts.

## Build and test

```
make lint elab test mutants
```

This is the command that `.ci/run` runs. `lint` runs Verilator and slang on the top at both sizes,
`elab` checks the whole design for latches, loops and undriven or multiply driven nets in synthesis,
`test` runs the cocotb suites of `dv/sim.mk` on the team's simulator and `mutants` runs the mutants of
the units that have their own testbenches. `SIM=verilator` runs the same suites on Verilator.
`make model` runs the two Murphi protocol models outside CI (both complete without error, the token
protocol model in about a minute over 11.0 million states, the statistics model over 4,991 states)
and `make synth` synthesizes the full-size top. The tools behind each target, the simulator that
`make test` uses by default, their versions and the scripts are in `tools/` (see `tools/README.rst`).

## Configurations

One configuration struct (`ery_pkg::ery_cfg_t`) sets every size, selected by the top parameter `SIZE`.
Simulation uses the reduced size, and the layout run will too. One test (`top_full`) runs the full
size.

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
| Latency, full size, every key | at most 48 cycles, identical | 45 cycles, identical | `make test` (`top_full`) |
| Latency, reduced size, every key | identical | 24 cycles, identical | `make test` (`top`) |
| Keys per cycle, keys and updates saturated, lane 0 | at least 7 in 8 | 0.875 (7,005 keys, 1,001 tokens in 8,006 cycles) | `make test` (`top`, `SaturatedUpdatesTest`) |
| Table writes applied, lane 0, keys at 297.6 Mpps, host read latency 256 cycles | 100 M/s (one in 5.75 cycles) | 264.9 M/s (0.461 per cycle), no key dropped | `make test` (`top`, `WriteRateTest`) |
| Synthesis, full-size top (lane 0), slow corner, 575 MHz | no negative slack | 40 ps spare by the synthesis layout estimate; 612,824 cells, 843 SRAM macros | `make synth` |

The synthesis figure comes from the tool's estimate of wires, clock tree and port buffers. The same run
reports -136 ps before any buffering repair. The worst estimated path runs from a leaf RAM's row-select
register through the output mux into one quarter of the 403-bit SECDED check of a rule slot. No layout
has been run. The RAM wrapper picks the macro with the fewest tiles among those that waste at most a
quarter of the allocated bits, so a full-size leaf slot RAM (1,280 x 403 bits) is ten 256x256 macros.

## Known issues

- Lane 1 is not built. Its `s1_key_tready` is held low and `m1_res_tvalid` is never asserted.
- Batches, overflow-entry writes and the overflow table, tree-map writes, fences, read-back and flow
  flushes are not built. Their commands, and the chain flag, complete with status NOT_SUPPORTED.
- The scrubber, the error log, flow statistics and export are not built. Their registers read as zero
  or hold values that nothing uses.
- The coverage and formal targets do not exist yet, and `make pnr` has not been run.
- Mutants: the 8 rows of the leaf stage and the command parser run in CI (7 killed, 1 proved
  equivalent). The 22 rows whose test is the top-level suite were run outside CI
  (`python3 -m dv.mutants.run --suites top`, results in `dv/mutants/results_top.tsv`): 18 killed, 2
  waived with reasons in `dv/mutants/waivers.tsv` and 2 survivors, so these rows do not join CI yet.
  M02 (live-mask reset) can only be seen once tree-map writes exist, and M31 (macro choice of the RAM
  wrapper) changes the tiling and not the function, which no test at the ports can see; neither has a
  test or an equivalence proof yet.
- The write-rate and key-rate figures are for lane 0 alone, because lane 1 is not built.
- Verilator builds of the top take over 30 minutes on this machine, so the suites run on the team's simulator in CI
  and the Verilator runs were made by hand. The top-level suites start from a random register state,
  which makes the top two-state in those runs, so X propagation is not checked there.
- The planned tests of `doc/test_plan.rst` wait for the features above.
