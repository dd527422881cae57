# Houstonia-TDEC

Houstonia-TDEC is a turbo decoder engine for the rate-1/3 4G uplink turbo code.
It decodes code blocks of 40 to 6,144 bits with up to 16 radix-4 Max-Log-MAP
SISO units working in parallel on segments of the block, with a QPP
interleaver, early stop by CRC-24 or hard-decision agreement, and streaming
input and output.

```
             APB4                         irq
              |                            ^
        +-----v------------------------------+-----+
        | htd_regs: job ring, completions, status  |
        +-----+---------------+---------------+----+
              |               |               ^ finish
  LLR    +----v-----+   +-----v------+   +----+------+   hard bits
 ------->| loader   |-->| iter_ctrl  |   | output    |------------>
 AXI-S   | ping-pong|   +--+------+--+   +----^------+   AXI-S
         | channel  |      |      |           |
         | buffer   |   +--v--+ +-v-----+  +--+------------------+
         +----+-----+   | QPP | |  CRC  |  | ext_mem: extrinsic |
              |         | AGU | +---^---+  | RAMs, hard-decision|
              |         +--+--+     |      | buffers, agreement |
              |            |        |      +--+------------^----+
              |        +---v--------+---------v--+         |
              +------->| perm_net read crossbars |          |
                       +-----------+-------------+          |
                                   v                        |
                       +-------------------------+  write   |
                       | SISO array (S radix-4   |----------+
                       | lanes, NII, tail unit)  |  crossbar
                       +-------------------------+
```

## Features

- LTE turbo code, K = 40 to 6,144 (all 188 sizes), run-time QPP (f1, f2) and
  CRC-24 polynomial per descriptor
- Run-time parallelism P, the largest power of two up to the SISO count with
  K/P even and at least 32
- Radix-4 sliding-window Max-Log-MAP with boundary-metric initialization from
  the previous half-iteration, modulo state metrics and extrinsic scaling by
  0.75
- Early stop by CRC (segment CRCs combined at run time) or by hard-decision
  agreement, one to eight iterations
- 16-slot job ring with in-order completions, abort by tag, framing checks on
  the input stream, statistics counters and a level interrupt

## Parameters

| Define | Range | Default |
|---|---|---|
| `HTD_NUM_SISO` | 4, 8, 16 | 16 |
| `HTD_WINDOW_LEN` | 16, 32, 64 | 32 |
| `HTD_LLR_WIDTH` | 5 to 8 | 6 |

The make variables `NUM_SISO`, `WINDOW_LEN` and `LLR_WIDTH` set them.

## Build and test

The tools are those of the rtl-flow machine: Verilator 5.052, slang, Yosys
with SymbiYosys and eqy, z3, Verible, g++ and make. The layout and gate-level
targets also use the OpenROAD flow scripts in `$FLOW_HOME` and Icarus Verilog.

```
make -j8 lint elab test test-params test-macros formal coverage mutants JOBS=2
```

This is what CI runs (`.ci/run`). The targets of the table from `make
test-long` on run outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without its assertion checkers, at every build listed below and in the macro build |
| `make elab` | Yosys reads the design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Reference model self-tests (with the metric bound sweep over every legal K at every (S, W)), unit testbenches (SISO array, QPP AGU and network, CRC, loader, registers, extrinsic memory and output) over several builds, and the top-level test list at the default build |
| `make test-params` | A subset of the top-level tests at the builds (4, 16, 5) and (8, 64, 8) |
| `make test-macros` | Decode tests on the macro build's RAM wrappers and behavioural macro models at (4, 32, 6) and (8, 64, 8) |
| `make formal` | SymbiYosys: bank distinctness and QPP positions of the network at K=64, P=4 (bounded, 34 cycles, with covers of a complete interleaved half after setup and after a mid-half flush), no job lost or duplicated by the job ring (k-induction); z3: the state-metric compare bound for LLR_WIDTH 5 to 8 |
| `make coverage` | Line, branch and cover-point coverage of the RTL by the top-level list |
| `make mutants` | The committed table of 30 deliberate one-line test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its catching test |
| `make test-long` | The long top-level list (200 blocks of use case 1, 50 blocks per point of use case 2, long random runs) |
| `make perf` | Coding performance of the fixed-point model against floating-point Max-Log-MAP, `PERF_ARGS` as in `doc/verification.rst` |
| `make synth` | Synthesis of the whole design for ASAP7 and timing at the slow corner before placement (`NUM_SISO=4` for the S=4 build) |
| `make pnr BLOCK=<unit>` | Layout of one block of the S=4 build from `syn/config.mk` and `syn/constraint.sdc`, with sign-off timing at both corners |
| `make pnr-report` | One row per laid-out block, failing on a missing report or section or a missed criterion |
| `make gate-reset` | The synthesized S=4 netlist in Icarus from unknown values, checking that the control outputs are known after reset |
| `make gate-test` | One top-level decode test on the synthesized S=4 netlist with the ASAP7 cell models, checked at the ports against the model |

Every top-level test compares hard bits, completions and every half's
extrinsics, observed on the write-back to the extrinsic memory, with the
bit-exact C++ model in `dv/model`.

## Documents

- `doc/interface.rst`: ports, streams, job flow and registers
- `doc/microarchitecture.rst`: units, memories, schedule and numerics
- `doc/verification.rst`: testbenches, test list, coverage, formal proofs and
  coding performance
- `doc/design_review.rst`: faults found in the plan and its changes, with
  their fixes
- `include/htd_regs.h`: register header for firmware

## Measured results

Default build (16 SISOs, 32-step windows, 6-bit LLRs) unless stated. Each
figure names the make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Completion spacing, K=6144, 6 iterations, early stop off, 200 blocks back to back | at most 2900 cycles | 2688 cycles (max and mean over 197 spacings) | `make test-long` (`uc1_throughput +blocks=200`) |
| SISO busy over the same window, counted by the testbench from issues and write-backs | at least 85% | 92.9% (at least 491,700 of 529,535 cycles; the design's counter read 491,711, within the testbench's bounds) | `make test-long` |
| Gap between halves, within and across jobs, W=32 | at most 32 cycles | 32 cycles | `make test-long`, also `make test` on 12 blocks |
| Throughput at 384 MHz from the cycle count | over 800 Mbit/s | 878 Mbit/s (6144 bits per 2688 cycles) | `make test-long` |
| Hard bits and every half's extrinsics against the model | bit-exact | bit-exact on every top-level test | `make test`, `make test-long` |
| Fixed-point loss against floating-point Max-Log-MAP at FER 1e-2, K=1024, seeds 1 and 2 | at most 0.15 dB | 0.167 dB and 0.147 dB (quantizer scale 4, the model's default) | `make perf` |
| Same at K=6144 | at most 0.15 dB | 0.180 dB and 0.188 dB | `make perf` |
| Line and branch coverage of the RTL by the top-level list | 90% | 99.1% lines, 98.8% branches, 30 of 30 cover points | `make coverage` |
| Deliberate one-line test bugs caught | 30, at most two waived | 26 killed, 1 waived (M03), 3 proved equivalent with eqy (M26, M28, M32) | `make mutants` |
| Synthesis at S=16, slow corner, data pins before placement | 2604 ps | 603,366 cells, 66,103 flops, 191 macros, worst setup slack +209.2 ps | `make synth` |
| Synthesis at S=4, same | 2604 ps | 261,010 cells, 32,138 flops, 37 macros, worst setup slack +210.1 ps | `make synth NUM_SISO=4` |
| Layout of the S=4 build, unit by unit | every net routed, no DRC, no negative setup or hold slack at WC and BC | 3 of 13 blocks laid out, all met (table below) | `make pnr BLOCK=...` |
| Netlist from unknown values in Icarus, control outputs after reset | known | all six known (0 in reset, then `apb_pready` and `llr_tready` 1, the others 0), on the S=4 netlist of the RTL before the changes of the reset ports, tags, boundary metrics and SISO stores | `make gate-reset NUM_SISO=4` |

The full top-level list passes at the default build. CI runs the subset at
(4, 16, 5) and (8, 64, 8) (`make test-params`), and the decode tests on the
macro models at (4, 32, 6) and (8, 64, 8) (`make test-macros`). Lint covers the
builds (S, W, LLR_WIDTH) = (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6),
(8, 32, 6), (16, 64, 5), (4, 32, 8) and (16, 32, 8). The full top-level list
was last run at those further builds before the changes of the reset ports,
tags, boundary metrics and SISO stores. Throughput limits apply to the default
build.

### Flops and macros per unit

From `make synth` (flattened, so combinational cells carry no unit name and
only flops and macros are placed per unit).

| Unit | S=16 flops | S=16 macros | S=4 flops | S=4 macros |
|---|---|---|---|---|
| `htd_crc` | 5,091 | 0 | 2,309 | 0 |
| `htd_ext_mem` | 14,466 | 16 | 12,932 | 12 |
| `htd_iter_ctrl` | 197 | 0 | 197 | 0 |
| `htd_llr_loader` | 7,786 | 96 | 2,892 | 8 |
| `htd_output` | 641 | 0 | 637 | 0 |
| `htd_perm_net` | 5,620 | 3 | 3,058 | 0 |
| `htd_qpp_agu` | 580 | 0 | 281 | 0 |
| `htd_regs` | 2,343 | 0 | 2,343 | 0 |
| `htd_siso_array` | 29,369 | 76 | 7,475 | 17 |
| one `htd_siso` lane | 1,586 | 3 | 1,586 | 3 |

The reset synchronizer holds the remaining few flops. Cells per unit of the
S=4 build, from synthesis of each unit as a layout block, are in the layout
tables below.

### Layout

The S=4 top is far above the roughly 40,000 cells that the machine lays out as
one block, so `make pnr` runs it unit by unit: each top-level unit, the SISO
array as one `htd_siso` lane plus the array's shared part, and the hard-decision
and extrinsic RAMs of `htd_ext_mem` on their own. Each block gets the same
`syn/config.mk` and `syn/constraint.sdc`, with 40% of the period for the logic
outside it on every port and zero minimum delays. The cells of a laid-out
block are those of its final layout, hold buffers included and fill and tap
cells left out. The lane's window buffer and alpha stack are register-file
macros, so they need no block of their own.

| Block | Cells | Area (um^2) | Routed | DRC | WC setup / hold (ps) | BC setup / hold (ps) | Result |
|---|---|---|---|---|---|---|---|
| `htd_qpp_agu` | 3,162 | 403.6 | all | 0 | +1014.3 / +26.4 | +1323.1 / +6.3 | met |
| `htd_output` | 6,392 | 756.2 | all | 0 | +1055.3 / +31.4 | +1346.5 / +8.2 | met |
| `htd_crc` | 21,637 | 2813.7 | all | 0 | +844.5 / +99.6 | +1246.6 / +29.1 | met (second attempt, after more hold buffers were allowed) |

The other blocks have been synthesized as layout blocks but not laid out. Their
cell counts come from `make pnr BLOCK=... PNR_STEP=synth` on the RTL before
the changes of the reset ports, tags, boundary metrics and SISO stores of this
release.

| Block | Cells at synthesis |
|---|---|
| `htd_reset_sync` | 5 |
| `htd_regs` | 12,144 |
| `htd_llr_loader` (8 `fakeram7_256x256`) | 30,225 |
| `htd_iter_ctrl` | 3,921 |
| `htd_perm_net` (layout started, detailed routing not finished) | 15,983 |
| `htd_siso_array` without its lanes (5 macros) | 7,397 |
| `htd_siso` without its RAMs (47,471 with them in flops) | 26,461 |
| `htd_ext_mem` without its RAMs (93,881 with them) | 2,463 |
| `htd_ram_1r1w` 24 x 128, hard-decision buffer, four of them | 22,208 |
| `htd_ram_1r1w` 768 x 60, extrinsic RAM, two of them (6 macros each) | 519 |

## Known issues

- The fixed-point decoder loses 0.167 and 0.147 dB (K=1024, seeds 1 and 2)
  and 0.180 and 0.188 dB (K=6144) against floating-point Max-Log-MAP at FER
  1e-2, above the 0.15 dB target (`make perf`, second attempt). The
  attribution table in `doc/verification.rst` puts the loss in the window and
  lane boundary metrics: one window per lane gives 0.10 and 0.04 dB, while
  quantizer scale, saturations, metric width, rounding and tail start change
  little. In the model, a 16-step backward acquisition from the stored
  boundary metrics in every half gives 0.05 and 0.03 dB, but it needs an
  acquisition recursion in each SISO and about 16 more cycles per half, which
  are not built.
- `make pnr` has laid out 3 of the 13 blocks of the S=4 build (all met). The
  other blocks have not been laid out. Each block is timed with budgets on its
  ports, and the assembled units have not been timed together after layout.
- `make gate-test` has not passed. Its one run, on the S=4 netlist of the RTL
  before the changes of the reset ports, tags, boundary metrics and SISO
  stores, decoded both jobs of the smoke test to the model's hard bits and
  completions but reported a ready output high at cycle 0, which came from the
  testbench's two-state flop model applying asynchronous clears only on an
  edge. The model now acts on the level, and the target has not been run since.
  `make gate-reset` also ran on that older netlist only.
- The layout blocks are cut at the RAM wrappers and lanes as black boxes, and
  the `htd_siso` block was synthesized with its window buffer and alpha stack
  cut out, which are register-file macros in the macro build now.
- Hold repair adds buffers on inputs that go straight to registers, because
  the minimum input delays are zero against an ideal clock edge
  (`htd_crc` got 3,820 hold buffers).
- The full top-level list was not re-run at the six further builds of the
  parameter range after this round's RTL changes (only lint, `make
  test-params` and `make test-macros` were).

## Release status

Every feature listed above is built and tested at the top level, and the
known-issues list holds no data corruption and no hang. The release is not
named 1.0 yet, because the coding loss misses its target, the layout of the
S=4 build is incomplete, and the gate-level decode test has not passed.
