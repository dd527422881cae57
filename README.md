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
- Radix-4 sliding-window Max-Log-MAP with an 8-step backward acquisition
  before every window, started from boundary metrics of the previous
  half-iteration, modulo state metrics and extrinsic scaling by 0.75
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

The build uses Verilator 5.052, slang, Yosys with SymbiYosys and eqy, z3,
Verible, g++ and make. The layout and gate-level
targets also use the OpenROAD flow scripts in `$FLOW_HOME` and Icarus Verilog.

```
make -j "$(nproc)" lint elab test test-params test-macros formal coverage mutants JOBS=2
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
| `make formal` | SymbiYosys proves bank distinctness and the QPP positions of the network at K=64, P=4 (bounded, 34 cycles, with covers of a complete interleaved half after setup and after a mid-half flush) and that the job ring loses or duplicates no job (k-induction). z3 proves the state-metric compare bound for LLR_WIDTH 5 to 8 |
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
- `doc/design_review.rst`: faults found in the planned design and its later
  changes, with their fixes
- `include/htd_regs.h`: register header for firmware

## Measured results

Default build (16 SISOs, 32-step windows, 6-bit LLRs) unless stated. Each
figure names the make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Completion spacing, K=6144, 6 iterations, early stop off, 200 blocks back to back | at most 2900 cycles | 2772 cycles (max and mean over 197 spacings) | `make test-long` (`uc1_throughput +blocks=200`) |
| SISO busy over the same window, counted by the testbench from issues and write-backs | at least 85% | at least 90.0% (491,693 of 546,083 cycles). The design's counter read 508,259 (93.1%), within the testbench's bounds of 491,693 to 524,811 | `make test-long` |
| Half period, K=6144, from one half start to the next, within and across jobs | at most 232 cycles (192 plus 40 of overhead) | 231 cycles (gap of 39 cycles after the 192 issue cycles) | `make test-long`, also `make test` on 12 blocks |
| Throughput at 384 MHz from the cycle count | over 800 Mbit/s | 851 Mbit/s (6144 bits per 2772 cycles) | `make test-long` |
| Hard bits and every half's extrinsics against the model | bit-exact | bit-exact on every top-level test | `make test`, `make test-long` |
| Full top-level list (78 tests) at the default build | pass | 78 of 78 | `make test` |
| Top-level list at the eight further builds below | pass | On this RTL, 78 of 78 at (16, 16, 7), (8, 32, 6), (16, 64, 5), (4, 32, 8), (16, 32, 8), (4, 16, 5) and (8, 64, 8) with the list before its packet-cut helper and the two tests pinned to the cycle, and 77 of 78 at (4, 64, 6), where `reg_fifo_full_decoded` waited 64 cycles for the entry of a two-half job whose CRC second pass had not ended. With that wait corrected, the current list passes 78 of 78 at (4, 64, 6), (4, 32, 8) and (4, 16, 5) | `make test-top NUM_SISO=.. WINDOW_LEN=.. LLR_WIDTH=..` |
| Randomized soak, 600 jobs with aborts at any cycle of a job, seeds 201 to 224 | pass | 24 of 24, 438,087 to 547,493 cycles a seed | `soak_random +jobs=600 +seed=N` on the `make test-top` binary |
| Fixed-point loss against floating-point Max-Log-MAP at FER 1e-2, K=1024, seeds 1 and 2 | at most 0.15 dB | 0.084 dB and 0.077 dB (quantizer scale 4, the model's default) | `make perf` |
| Same at K=6144 | at most 0.15 dB | 0.065 dB and 0.065 dB | `make perf` |
| Line and branch coverage of the RTL by the top-level list | 90% | 99.6% lines (450/452), 99.5% branches (591/594), 35 of 35 cover points, over the 78 tests | `make coverage` |
| Deliberate one-line test bugs caught | 30, at most two waived | 26 killed, 1 waived (M03), 3 equivalent (M26, M28, M32). The eqy proofs of M26 and M32 hold for this RTL, and that of M28 ran on earlier RTL (`dv/mutants/equivalent.txt`) | `make mutants`, `python3 dv/mutants/mutants.py prove <id>` |
| Synthesis at S=16, slow corner, data pins before placement | 2604 ps | 665,814 cells, 71,285 flops, 191 macros, worst setup slack +164.2 ps, 3.9 GiB peak memory | `make synth` |
| Synthesis at S=4, same | 2604 ps | 278,610 cells, 33,418 flops, 37 macros, worst setup slack +152.0 ps | `make synth NUM_SISO=4` |
| Layout of the S=4 build, unit by unit | every net routed, no DRC, no negative setup, hold, recovery or removal slack at WC and BC, no slew or capacitance violation | 10 of 13 blocks met on the RTL and constraints of this release (`htd_reset_sync`, `htd_regs`, `htd_iter_ctrl`, `htd_qpp_agu`, `htd_perm_net`, `htd_siso`, `htd_ext_mem`, the 768 x 60 RAM, `htd_crc` and `htd_output`). `htd_llr_loader` missed setup at WC by 33.9 ps after global routing in its second attempt. The shared part of `htd_siso_array` was stopped in detailed routing, and the 24 x 128 RAM met only on the earlier constraints (table below) | `make pnr BLOCK=...`, `make pnr-report` |
| Connections between laid-out blocks | no negative setup or hold margin | worst setup margin -145.4 ps, on the 1,248 job ring connections from `htd_regs` into `htd_iter_ctrl`, all below zero. The other connections checked have at least +235.4 ps of setup margin and +32.0 ps of hold margin, over 2,848 connections, but 197 of them into the extrinsic RAMs were timed at a slew their driver does not give. The 7,228 connections of the blocks without a final layout are not checked | `make pnr-interfaces` |
| One decode test on the S=4 netlist with the ASAP7 cell models | matches the model | `smoke` (K=40 and K=6144, two iterations each) passes, hard bits and completions equal to the model's at the ports | `make gate-test NUM_SISO=4` |
| Netlist from unknown values in Icarus, control outputs after reset | known | all six known (0 in reset, then `apb_pready` and `llr_tready` 1, the others 0) | `make gate-reset NUM_SISO=4` |

Every figure in this table is from the RTL of this release. CI runs the full top-level
list at the default build, the subset of `dv/tb/tests_params.txt` at (4, 16,
5) and (8, 64, 8) (`make test-params`), and the decode tests on the macro
models at (4, 32, 6) and (8, 64, 8) (`make test-macros`). Lint covers the
builds (S, W, LLR_WIDTH) = (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6),
(8, 32, 6), (16, 64, 5), (4, 32, 8) and (16, 32, 8).
`make test-long`, `make perf`, the soak seeds, synthesis, layout and the
gate-level targets run outside CI. Throughput limits apply to the default
build.

### Cells, flops and macros per unit

Flops and macros come from `make synth`, which flattens the design, so its
combinational cells carry no unit name. Cells come from synthesis of each unit
as a block (`make pnr BLOCK=<unit> PNR_STEP=synth`, with `PNR_NUM_SISO=16` for
the default build), where no logic is optimized across unit boundaries, so
they add up to more than the flattened design (897,833 against 665,814 at
S=16, 332,993 against 278,610 at S=4). The S=16 cells of the SISO array's
shared part are from the RTL before the acquisition control flops were reset,
and were not taken again. The SISO array is its shared part plus
S lanes, and `htd_ext_mem` its shared part plus two extrinsic RAMs and four
hard-decision buffers. The flattened netlist has 10 (S=16) and 14 (S=4) flops
whose names carry no unit, the three of the reset synchronizer among them.

| Unit | S=16 cells | S=16 flops | S=16 macros | S=4 cells | S=4 flops | S=4 macros |
|---|---|---|---|---|---|---|
| `htd_crc` | 39,886 | 5,091 | 0 | 18,214 | 2,309 | 0 |
| `htd_ext_mem` | 105,789 | 14,466 | 16 | 92,333 | 12,932 | 12 |
| `htd_iter_ctrl` | 3,883 | 193 | 0 | 3,869 | 193 | 0 |
| `htd_llr_loader` | 81,478 | 7,786 | 96 | 28,713 | 2,892 | 8 |
| `htd_output` | 6,784 | 641 | 0 | 5,195 | 637 | 0 |
| `htd_perm_net` | 41,841 | 5,620 | 3 | 15,983 | 3,058 | 0 |
| `htd_qpp_agu` | 4,348 | 580 | 0 | 2,865 | 281 | 0 |
| `htd_regs` | 12,835 | 2,343 | 0 | 12,843 | 2,343 | 0 |
| `htd_reset_sync` | 8 | - | 0 | 8 | - | 0 |
| `htd_siso_array` | 600,981 | 34,555 | 76 | 152,970 | 8,759 | 17 |
| one `htd_siso` lane | 34,233 | 1,912 | 3 | 34,233 | 1,912 | 3 |

### Layout

The S=4 top is far above the roughly 40,000 cells that the machine lays out as
one block, so `make pnr` runs it unit by unit: each top-level unit, the SISO
array as one `htd_siso` lane plus the array's shared part, and the
hard-decision and extrinsic RAMs of `htd_ext_mem` on their own. A lane keeps
its window buffer and alpha stack, which are register-file macros.

Each block gets `syn/config.mk` and `syn/constraint.sdc`. The logic outside a
block may use 40% of the period before every input and after every output,
and 10% before the job ring inputs, which `htd_regs` drives from flops. Every
data input of a unit is driven by a flop of another unit on the same clock
tree, so its minimum delay is 55.12 ps, the sum of two lower bounds at the
fast corner:

- 32.22 ps, the fastest clock-to-output of an ASAP7 flop
  (`DFFHQNx1_ASAP7_75t_R`, CLK rise to QN fall at 5 ps clock slew and
  0.72 fF, the smallest entry of its table in the BC Liberty of the
  sequential cells)
- 22.90 ps, the earliest clock arrival in the single-port layout of
  `htd_reset_sync` (column `clk_bc_min` of `make pnr-report`), the smallest
  of the blocks whose flops drive other units

The two-port synchronizer that the top instantiates, laid out for this
release, reaches its first flop at 22.78 ps, so the sum of the two bounds is
55.00 ps, 0.12 ps under the constraint. The other blocks that drive units
reach theirs at 53.95 ps (`htd_iter_ctrl`) or later. `make pnr-interfaces`
checks the hold of every connection between laid-out blocks against the
real arrivals instead (below).

The decoder's own inputs (APB, LLR stream and `hard_tready`) are driven from
outside the IP and keep a zero minimum delay, and so do the outputs. `rst_n`
of a unit is the synchronized reset, timed by recovery and removal checks from
a zero minimum delay.

The cells of a laid-out block are those of its final layout, hold buffers
included and fill and tap cells left out. Peak memory is the largest resident
memory of one step of the flow, which `make pnr-report` reads from the flow
logs. The blocks were laid out on four cores each, several at a time. Every
row marked "met" below is from the RTL of this release and the constraints
above, unless it says otherwise.

| Block | Cells | Area (um^2) | Routed | DRC | WC setup / hold (ps) | BC setup / hold (ps) | Reset recovery / removal (ps) | Peak memory (GiB) | Result |
|---|---|---|---|---|---|---|---|---|---|
| `htd_reset_sync`, two ports | 25 | 2.8 | all | 0 | +1358.7 / +17.3 | +1469.4 / +6.0 | +1527.3 / +6.0 | 0.92 | met |
| `htd_regs` | 14,624 | 1989.7 | all | 0 | +16.6 / +34.3 | +285.6 / +23.1 | +986.6 / +41.7 | 5.60 | met |
| `htd_llr_loader` (8 `fakeram7_256x256`) | 28,713 at synthesis |  |  |  | -33.9 / +1.9 after global routing |  |  |  | setup missed at WC in the second attempt, not detail-routed |
| `htd_iter_ctrl` | 5,454 | 501.6 | all | 0 | +131.1 / +13.3 | +348.4 / +13.2 | +1247.8 / +13.2 | 3.17 | met |
| `htd_qpp_agu` | 2,967 | 389.3 | all | 0 | +1007.7 / +9.2 | +1319.4 / +14.6 | +1369.4 / +14.6 | 2.34 | met |
| `htd_perm_net` | 17,204 | 2405.8 | all | 0 | +854.4 / +61.3 | +1216.7 / +39.3 | +1400.6 / +41.1 | 5.92 | met |
| `htd_siso` (3 `fakeregfile_64x64`) | 38,812 | 5297.6 | all | 0 | +55.6 / +101.4 | +822.6 / +23.4 | no reset | 10.90 | met |
| `htd_siso_array` without its lanes (5 `fakeregfile_128x64`) | 16,038 at synthesis |  |  |  |  |  |  | 8.0 when stopped | not finished, stopped in detailed routing |
| `htd_ext_mem` without its RAMs | 3,960 | 362.2 | all | 0 | +28.4 / +10.2 | +284.5 / +20.9 | +1184.1 / +20.9 | 4.80 | met |
| `htd_ram_1r1w` 24 x 128, hard-decision buffer | 24,056 | 3119.7 | all | 0 | +410.7 / +102.6 | +1025.0 / +30.9 | no reset | not recorded | met on the earlier constraints, stopped in global routing on these |
| `htd_ram_1r1w` 768 x 60, extrinsic RAM (6 macros) | 2,001 | 1846.6 | all | 0 | +756.2 / +72.2 | +1121.8 / +24.0 | no reset | 2.63 | met, macros placed by `syn/macros_ram_768x60.tcl` |
| `htd_crc` | 19,810 | 2680.4 | all | 0 | +901.3 / +49.7 | +1244.5 / +36.3 | +1235.6 / +39.1 | 6.84 | met |
| `htd_output` | 5,620 | 700.0 | all | 0 | +1093.7 / +10.6 | +1356.7 / +7.4 | +1438.0 / +13.7 | 3.02 | met |

`make pnr-report` reads every block of the table and fails, as it must, on
those without a passing layout. Notes on the blocks:

- `htd_llr_loader` met setup at global routing in its first attempt on this
  RTL and these constraints, and was stopped by the kernel at 16.4 GiB in
  detailed routing. In the second attempt, the repair after global routing
  left 39 endpoints at the outputs `loader_siso_tail` with a worst setup
  slack of -33.9 ps at WC. Those outputs are a 2-to-1 select of the tail
  registers, so the miss is the block's late clock (328 ps to 530 ps at BC on
  its 257 um die, which the eight macros set) and the wire to the pins,
  against the 40% output budget. Detailed routing was not run. Registering
  the select at the output, or placing the tail registers and their pins
  together, would recover it.
- `htd_siso` and the shared part of `htd_siso_array` were laid out one
  beside the other after the smaller blocks had finished. The lane met in
  four iterations of detailed routing, where the earlier lane (three
  `fakeregfile_32x46`, no acquisition) had missed hold at BC by 8.7 ps on the
  earlier constraints. The shared part met setup and hold after global
  routing (427 hold buffers) and was stopped in the third iteration of
  detailed routing with 1,293 violations left (1,321 after the second), at
  8.0 GiB, to free the machine for the release's CI run.
- `htd_ext_mem` was laid out again. Its earlier layout read every
  `htd_ram_1r1w` instance as a black box with the ports of the 768 x 60 RAM,
  so its ports to the four 24 x 128 hard-decision RAMs had 60 data and 10
  address bits instead of 128 and 5. `make pnr-interfaces` found the
  mismatch. The RAMs are now cut after elaboration with their own ports, and
  the die is sized for the 3,141 pins that this gives (5% utilization).
  The shared part has 3,132 cells at synthesis at S=4 and 8,853 at S=16, and
  the cells of `htd_ext_mem` in the table of cells per unit are from before
  this change (2,463 cells in the shared part at S=4).
- `htd_reset_sync` was laid out again with the two ports that the top
  instantiates, where its earlier layout had the module's default of one.
- The 24 x 128 hard-decision RAM met on the earlier constraints. Its run on
  these constraints was stopped in global routing to leave memory to the
  SISO blocks, and it has no layout on them.
- The 768 x 60 extrinsic RAM needs its macros in one row
  (`syn/macros_ram_768x60.tcl`), because the macro placer's two rows put
  180 ps of clock latency on them, and a hold-buffer limit of 100%, because
  its inputs go straight to the write ports of six register files with a
  50 ps hold time.
- `htd_iter_ctrl` missed setup by 26.3 ps on the earlier constraints with 40%
  of the period budgeted on the job ring inputs, on the path through the
  next-job configuration to `ctrl_next_cfg`. With the 10% budget of those
  inputs it met, but `htd_regs` does not deliver the ring within that budget
  (below).

The port budgets alone do not make a connection between two blocks fit one
period, so `make pnr-interfaces` times every such connection after layout.
`syn/pnr_interfaces.py` takes the connections between block ports from the
RTL of the S=4 build, read by Yosys with every block as a black box. The
layout of each block instance is named from the parameters that slang
elaborates for it, the way `syn/config.mk` names a layout from `BLOCK_PARAMS`
(`htd_ram_1r1w_DEPTH_768_WIDTH_60`), and a name with no layout fails the
check. For each of these layouts, `syn/pnr_interfaces.tcl` writes the latest
arrival at every output at WC and the earliest at BC, and for every input the
latest and earliest arrival that all paths from it still meet (its required
times at WC and BC). It also writes the slowest slew of every port at WC and
the fastest at BC.

The port times are taken twice. The first run times the inputs with the
driving cell of `syn/constraint.sdc` and gives the slews of the outputs. The
second run times every input that another block drives at the slowest WC
slew and the fastest BC slew of its drivers, rounded outwards to whole
picoseconds, and the check reads this run. The drivers' slews are 36 ps to
83 ps at WC, where the driving cell gives about 11 ps. On the 56 connections
between `htd_reset_sync`, `htd_iter_ctrl`, `htd_qpp_agu` and `htd_output`,
this moved the setup margins by -15.1 ps to -4.7 ps and the hold margins by
+0.9 ps to +5.9 ps.

An output is written as constant only when a tie cell or a supply net drives
it, and an input as unused only when no timing endpoint is in its fanout.
Connections from a constant output or to an unused input are not timed.
Setup and hold are checked separately on every other connection. The check
fails on:

- a layout or port report that is missing, or a flow run that fails
- a line it cannot parse, or a time launched by any edge other than the
  rising edge of `clk`
- a report whose design is not the module of its block
- an instance pin that is not a port of its layout, or the reverse
- logic between blocks (a top-level `assign` counts as a wire)
- a setup or hold time that is missing
- a driver whose slew is slower at WC, or faster at BC, than the slew its
  receiver was timed at
- a negative margin

`PNR_WORK` points the target at another layout tree. The check assumes that:

- the wire between two blocks has no delay, and each output drives the 4 fF
  load of `syn/constraint.sdc`
- a cell's delay grows with its input slew, so the slowest slew is the worst
  case for setup and the fastest for hold
- the clock reaches the clock pin of every block at the same time
- an input with a path to an output of its own block is held to its own input
  delays, because the arrival at that output was timed from them
- one layout stands for every instance with the same parameters (one
  `htd_siso` for the four lanes, one RAM layout for each size)

On the layouts of this release the check fails. Of 10,756 connections it timed
2,848 for setup and hold, 143 come from constant outputs and 537 go to unused
inputs, and the 7,228 others lead to or from `htd_llr_loader`, the shared
part of `htd_siso_array` (which every lane connects to) or the 24 x 128 RAM,
which have no final layout. It reports:

- A setup miss on all 1,248 job ring connections from `htd_regs` into
  `htd_iter_ctrl`, by 52.6 ps to 145.4 ps. `htd_regs` drives the ring from
  flops, but its outputs arrive up to 406.4 ps after the edge at WC, while
  `htd_iter_ctrl` was timed with 10% of the period (260.4 ps) on those inputs,
  which reach `ctrl_next_cfg` through logic (see Known issues).
- 197 connections whose driver slew lies outside the slews their receiver
  was timed at (194 at BC, 3 at WC), from `htd_ext_mem` into the extrinsic
  RAMs. Those outputs are driven through logic from `htd_ext_mem`'s own
  inputs, so their slews move when the second run changes the input slews.
  The RAM's `write_addr[8]` was timed at a BC slew of 61 ps from the first
  run, where its driver gives 21.4 ps in the second, so the hold margins of
  these connections are optimistic. A third run would settle them, and the
  check does not take one.

Apart from these, every connection checked meets setup with at least
235.4 ps (the extrinsic RAM read data into `htd_ext_mem`) and hold with at
least 32.0 ps (the in-service flag of `htd_reset_sync` into `htd_regs`).

## Known issues

- The layout of the S=4 build is incomplete (`make pnr`, table under
  Layout). 10 of its 13 blocks met every criterion on the RTL and
  constraints of this release. `htd_llr_loader` missed setup at WC by
  33.9 ps on its `loader_siso_tail` outputs after global routing in its
  second attempt. The shared part of `htd_siso_array` met after global
  routing and was stopped in detailed routing with 1,293 violations left.
  The 24 x 128 hard-decision RAM met only on the earlier constraints with
  zero minimum input delays.
- The job ring that `htd_regs` drives into `htd_iter_ctrl` misses setup
  between the two layouts by up to 145.4 ps (`make pnr-interfaces`). The ring
  outputs leave flops of `htd_regs` but arrive up to 406.4 ps after the edge
  at WC, and `htd_iter_ctrl` needs them within the 10% budget of 260.4 ps,
  because they feed the next-job configuration (below). Connections to
  the blocks without a final layout are not timed, the wire between blocks
  is taken as ideal and the clock as reaching every block at the same time,
  and 197 connections into the extrinsic RAMs were timed at a slew that
  their driver does not give, so their hold margins are optimistic.
- Hold repair still pads the decoder's own inputs and `rst_n`, whose minimum
  delays are zero, and every unit input whose registers the block's clock
  reaches more than 55.12 ps after the edge. `htd_crc` took 1,993 hold
  buffers (3,820 with zero minimum delays), the 768 x 60 extrinsic RAM 995,
  and the loader's clock arrives 328 ps to 530 ps after the edge.
- The next-job configuration is computed from the job ring's descriptor in
  one cycle (a 16-to-1 descriptor select, the choice of P from K, a shift and
  a subtract) and leaves `htd_iter_ctrl` as `ctrl_next_cfg` for the CRC setup
  and the loader's walker, which add their own logic in the same cycle. The
  block layouts time it with 10% of the period on the ring inputs, because
  `htd_regs` drives them from flops, and it missed setup by 26.3 ps when 40%
  was budgeted. The laid-out `htd_regs` does not meet that 10% (the job
  ring item above). Computing P, the segment length and the last step once at push and
  storing them with the slot, and registering the ring inputs in
  `htd_iter_ctrl`, would leave only a select from flops.
- The interface specification does not give in port events the placement
  of a `sop` beat that waits for a channel buffer side, nor the finish of a
  job aborted while loaded or decoding, so no test pins an abort or a
  `STAT_CLEAR` against these cycles. `abort_at_input_error` places its `sop`
  beats with a side free. A job that reports an even number of halves
  finishes after the CRC second pass, which no port shows either, and
  `stat_clear_at_completion` takes the entry of its two-half job from `irq`
  alone.
- A tag aborted while its job is queued stays reserved until its stale packet
  is dropped or a later job's packet loads. When the stale packet was dropped
  before the loader reached the aborted job, the reservation starts after it
  and lasts until a later job's packet loads, and pushes with that tag are
  rejected meanwhile. This follows the interface specification.

## Release status

Every feature of the specification is built and tested at the top level (the
table "Features and their tests" in `doc/verification.rst`), and the
known-issues list holds no data corruption and no hang. The coding loss meets
its target at both sizes and both seeds, and the gate-level checks pass on
the S=4 netlist of this RTL. The release is not named 1.0, because the layout
of the S=4 build does not meet every criterion: `htd_llr_loader` misses setup at WC in its second attempt,
the shared part of `htd_siso_array` has no finished layout,
the 24 x 128 RAM met only on the earlier constraints, and `make
pnr-interfaces` finds the job ring from `htd_regs` into `htd_iter_ctrl` up to
145.4 ps short of setup (table under Layout, Known issues).
