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
make -j "$(nproc)" lint elab test test-params test-macros formal coverage mutants perf-check JOBS=2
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
| `make perf-check` | The coding-loss requirement at K=1024 and K=6144, seeds 1 and 2, failing on a loss above 0.15 dB, a bracket with too few errors or any modulo, range or metric-bound violation |
| `make test-long` | The long top-level list (200 blocks of use case 1, 50 blocks per point of use case 2, long random runs) |
| `make perf` | Coding performance of the fixed-point model against floating-point Max-Log-MAP, `PERF_ARGS` as in `doc/verification.rst` |
| `make synth` | Synthesis of the whole design for ASAP7 and timing at the slow corner before placement (`NUM_SISO=4` for the S=4 build) |
| `make pnr` | Layout of the S=4 build unit by unit (Layout below), then `make pnr-report`, `make pnr-interfaces`, `make synth NUM_SISO=4`, `make gate-reset` and `make gate-test`, failing when any of them fails |
| `make pnr BLOCK=<unit>` | Layout of one block of the S=4 build from `syn/config.mk` and `syn/constraint.sdc`, with sign-off timing at both corners |
| `make pnr-report` | One row per laid-out block, failing on a missing report or section or a missed criterion |
| `make pnr-interfaces` | Timing of the assembled S=4 layout in OpenSTA |
| `make gate-reset` | The synthesized S=4 netlist in Icarus from unknown values, checking that the control outputs are known after reset |
| `make gate-test` | One top-level decode test on the synthesized S=4 netlist with the ASAP7 cell models, checked at the ports against the model |

Every top-level test compares hard bits, completions and every half's
extrinsics, observed on the write-back to the extrinsic memory, with the
bit-exact C++ model in `dv/model`. Every run, unit or top level, starts from
random initial state (`+verilator+rand+reset+2` with a seed per test that the
runner prints) with the assertion checkers bound in.

## Documents

- `doc/interface.rst`: ports, streams, job flow and registers
- `doc/microarchitecture.rst`: units, memories, schedule and numerics
- `doc/verification.rst`: testbenches, test list, coverage, formal proofs and
  coding performance
- `doc/implementation.rst`: synthesis, layout, timing between blocks and
  gate-level checks
- `doc/design_review.rst`: faults found in the planned design and its later
  changes, with their fixes
- `include/htd_regs.h`: register header for firmware

## Measured results

Default build (16 SISOs, 32-step windows, 6-bit LLRs) unless stated.

| Figure | Required | Measured | Make target | In CI |
|---|---|---|---|---|
| Completion spacing, K=6144, 6 iterations, early stop off, 200 blocks back to back | at most 2900 cycles | 2772 cycles (max and mean over 197 spacings) | `make test-long` (`uc1_throughput +blocks=200`) | no |
| SISO busy over the same window, counted by the testbench from issues and write-backs | at least 85% | at least 90.0% (491,693 of 546,083 cycles). The design's counter read 508,259 (93.1%), within the testbench's bounds of 491,693 to 524,811 | `make test-long` | no |
| Half period, K=6144, from one half start to the next, within and across jobs | at most 232 cycles (192 plus 40 of overhead) | 231 cycles (gap of 39 cycles after the 192 issue cycles) | `make test-long`, also `make test` on 12 blocks | 12 blocks only |
| SISO idle while a loaded job waits, K=6144 then 20 jobs of K=40, early stop on | the next job starts without a bubble (use case 3). Asserted: every job starts within a half switch of the latest of the decision ahead, its CRC setup and the release of its hard-decision buffer | missed: 270 cycles over 21 jobs: 19 job switches of 9 cycles, 44 for the first job's take and CRC setup, and 55 in which job 2 waits for the buffer of the K=6144 job (46 beyond its switch). With the long job ending on an interleaved half, that wait is 190 cycles (181 beyond its switch) | `make test` (`siso_idle_short_after_long`) | yes |
| Same over the stream of `p_change_back_to_back` | same | 874 cycles over 66 jobs: 58 job switches of 9 cycles and 8 waits of 44 for the take and CRC setup of a K=6144 job whose packet arrived after the engine went idle. No job waits for a buffer at seed 1 | `make test` (`siso_idle_p_change`) | yes |
| Throughput at 384 MHz from the cycle count | over 800 Mbit/s | 851 Mbit/s (6144 bits per 2772 cycles) | `make test-long` | no |
| Hard bits and every half's extrinsics against the model | bit-exact | bit-exact on every top-level test | `make test`, `make test-long` | `make test` only |
| Full top-level list (113 tests) at the default build | pass | 113 of 113 | `make test` | yes |
| Top-level list at the eight further builds below | pass | 113 of 113 at each of (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6), (8, 32, 6), (16, 64, 5), (4, 32, 8) and (16, 32, 8) | `make test-top NUM_SISO=.. WINDOW_LEN=.. LLR_WIDTH=..` | no, a subset in `make test-params` |
| Randomized soak, 600 jobs with aborts at any cycle of a job, seeds 201 to 224 | pass | 24 of 24, 453,609 to 537,632 cycles a seed | `soak_random +jobs=600 +seed=N` on the `make test-top` binary | no |
| Fixed-point loss against floating-point Max-Log-MAP at FER 1e-2, K=1024, seeds 1 and 2 | at most 0.15 dB | 0.084 dB and 0.077 dB (quantizer scale 4, the model's default), 100 errors at every bracket point | `make perf-check`, which fails above the limit | yes |
| Same at K=6144 | at most 0.15 dB | 0.065 dB and 0.065 dB, 100 errors at every bracket point | `make perf-check` | yes |
| Line and branch coverage of the RTL by the top-level list | 90% | 99.6% lines (467/469), 99.5% branches (617/620), 35 of 35 cover points, over the 113 tests, as `verilator_coverage` reports them with the exclusions of `dv/coverage/htd_coverage.vlt` | `make coverage` | yes |
| Deliberate one-line test bugs caught | 30, at most two waived | 27 killed, none waived, 3 equivalent (M26, M28, M32), each with an eqy k-induction proof on this RTL (`dv/mutants/equivalent.txt`). Each mutant is built before its test runs, so a mutant that does not compile is never counted as killed | `make mutants`, `python3 dv/mutants/mutants.py prove <id>` | `make mutants` only |
| Synthesis at S=16, slow corner, data pins before placement | 2604 ps | 669,079 cells, 71,807 flops, 191 macros, worst setup slack +128.5 ps (`apb_pwrite` to `apb_prdata`), `check_setup` clean, 3.9 GiB peak memory | `make synth` | no |
| Synthesis at S=4, same | 2604 ps | 283,195 cells, 33,954 flops, 37 macros, worst setup slack +110.6 ps (`apb_pstrb` to `apb_prdata`), `check_setup` clean. Worst path of `htd_regs` with the job ring +617.8 ps, of `htd_llr_loader` +1285.3 ps | `make synth NUM_SISO=4` | no |
| Layout of the S=4 build, unit by unit | every net routed, no DRC, no negative setup, hold, recovery or removal slack at WC and BC, no slew or capacitance violation | 12 of 13 blocks met, nine of them laid out on this commit. `htd_llr_loader` met setup and hold but missed max slew on 2 pins (320.3 ps against 320 ps) in its sixth attempt (Layout below) | `make pnr`, `make pnr BLOCK=...`, `make pnr-report` | no |
| Timing of the assembled S=4 layout | no negative setup, hold, recovery or removal slack at WC and BC | not run, because three blocks were not laid out again into the tree of this commit | `make pnr-interfaces` | no |
| One decode test on the S=4 netlist with the ASAP7 cell models | matches the model | not run on this RTL. On the netlist of the RTL before, `smoke` (K=40 and K=6144, two iterations each) passed, hard bits and completions equal to the model's at the ports | `make gate-test NUM_SISO=4` | no |
| Netlist from unknown values in Icarus, control outputs after reset | known | all six known (0 in reset, then `apb_pready` and `llr_tready` 1, the others 0) | `make gate-reset NUM_SISO=4` | no |

Every figure in this table is from the RTL of this release unless its row
says otherwise. CI runs the subset of `dv/tb/tests_params.txt` at (4, 16, 5)
and (8, 64, 8) (`make test-params`) and the decode tests on the macro models
at (4, 32, 6) and (8, 64, 8) (`make test-macros`). Lint covers the builds
(S, W, LLR_WIDTH) = (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6), (8, 32,
6), (16, 64, 5), (4, 32, 8) and (16, 32, 8). Throughput limits apply to the
default build.

## Layout

The S=4 top has about 283,000 cells, far past the 40,000 cells that the
requirements let one layout take, so `make pnr` lays it out unit by unit. The
blocks are the units of the top, the SISO array split into one `htd_siso`
lane and its shared part, and `htd_ext_mem` split into its shared part, its
extrinsic RAM and its hard-decision RAM. One layout stands for every instance
with the same parameters (four lanes, two extrinsic RAMs, four hard-decision
RAMs). Plain `make pnr` lays out all thirteen blocks, as many side by side as
the peak memories listed in `syn/pnr_blocks.py` allow within
`PNR_MEMORY_GIB` (20), then runs `make pnr-report`, `make pnr-interfaces`,
`make synth NUM_SISO=4`, `make gate-reset` and `make gate-test`, and fails
when any of them fails. `make pnr BLOCK=<unit>` lays out one block.

A row marked "met" met every criterion on the constraints of
`syn/constraint.sdc`. Ten rows are from layouts of the files of this commit
in one tree, whose input records match it (`make pnr-report`). The rows of
`htd_siso`, `htd_regs` and the 24 x 128 RAM are from the release before and
were not laid out again. No input file of theirs changed. Areas, routing,
DRC, reset checks, peak memory and notes on each block are in
`doc/implementation.rst`.

| Block | Cells | WC setup / hold (ps) | BC setup / hold (ps) | Result |
|---|---|---|---|---|
| `htd_reset_sync`, two ports | 25 | +1358.7 / +17.3 | +1469.4 / +6.0 | met |
| `htd_regs` | 20,291 | +56.1 / +45.3 | +305.0 / +30.6 | met, not laid out again |
| `htd_llr_loader` | 41,371 | +265.9 / +66.2 | +413.1 / +25.9 | missed max slew on 2 pins by 0.3 ps, sixth attempt |
| `htd_iter_ctrl` | 2,349 | +162.5 / +14.0 | +356.9 / +6.8 | met |
| `htd_qpp_agu` | 2,967 | +1007.7 / +9.2 | +1319.4 / +14.6 | met |
| `htd_perm_net` | 17,204 | +854.4 / +61.3 | +1216.7 / +39.3 | met |
| `htd_siso` | 38,812 | +55.6 / +101.4 | +822.6 / +23.4 | met, not laid out again |
| `htd_siso_array` without its lanes | 23,079 | +18.6 / +56.8 | +274.5 / +7.3 | met |
| `htd_ext_mem` without its RAMs | 3,960 | +28.4 / +10.2 | +284.5 / +20.9 | met |
| `htd_ram_1r1w` 24 x 128 | 22,386 | +587.6 / +36.1 | +1106.0 / +26.6 | met, not laid out again |
| `htd_ram_1r1w` 768 x 60 | 2,001 | +756.2 / +72.2 | +1121.8 / +24.0 | met |
| `htd_crc` | 19,810 | +901.3 / +49.7 | +1244.5 / +36.3 | met |
| `htd_output` | 5,620 | +1093.7 / +10.6 | +1356.7 / +7.4 | met |

## Known issues

Each item has one line here and its details in `doc/implementation.rst` or
`doc/verification.rst`.

- The layout of `htd_llr_loader` misses max slew on 2 pins by 0.3 ps
  (320.3 ps against the 320 ps limit) in its sixth attempt, so `make pnr`
  fails. It meets setup and hold at both corners. Its slew repair after global
  routing left +69.2 ps of slack, and detailed routing took it away.
- Plain `make pnr` has not been run in one piece on this commit. Ten of its
  thirteen layouts were made by its per-block command into one tree, and
  `htd_siso`, `htd_regs` and the 24 x 128 RAM were not laid out again (their
  inputs did not change), so `make pnr-interfaces` has not been run, and
  `make gate-test` was not run on the netlist of this RTL.
- `llr_tready` is the input buffer's ready flop gated by the port's in-service
  flag rather than a flop of its own, because a register would delay it by a
  cycle after reset.
- Use case 3 is missed: the next job does not always start without a bubble.
  A job waits for a hard-decision buffer while the two jobs ahead still hold
  both, as when a K=40 job follows an early-stopped K=40 job behind a K=6144
  job. The wait is 46 cycles beyond its switch (181 when the long job ends on
  an interleaved half, 771 at S=4) (`siso_idle_short_after_long`). Use case 1
  never meets it. Removing it needs a third buffer (two more 24 x 128 RAMs) or
  an earlier release of the buffer.
- Hold repair pads the decoder's own inputs and `rst_n`, whose minimum delays
  are zero, and unit inputs that a block's clock reaches late (1,993 hold
  buffers in `htd_crc`).
- No port shows the placement of a `sop` beat that waits for a channel buffer
  side, the finish of a job aborted while loaded or decoding, or the finish of
  a two-half job after the CRC second pass, so no test pins an abort or a
  `STAT_CLEAR` against these cycles.
- The register decode of `htd_regs` uses literal offsets and bit slices where
  its checker names them, and the checkers compute reference values with `%`
  and `/` (simulation only).
- The APB decode flops of `htd_regs` have no reset, because an access held
  through a reset is served with the address of its setup phase. They are
  unknown in gate-level simulation until the first access, which nothing reads
  before.
- Some tests take a rule from the design where the specification gives none:
  the decision's one-cycle lag behind the last write-back, either outcome of an
  abort one cycle after it in the soak, and a change of `ctrl_job_cfg` or
  `ctrl_half_cfg` up to two cycles after its start pulse.
- `bound_two_step_window` has no case file at (16, 16, 7), (16, 64, 5),
  (4, 32, 8) and (16, 32, 8), all outside CI.
- The engine cannot tell the stale packet of a job aborted while queued from
  a later packet with the same tag, so the upstream block must send the packet
  of every descriptor that is not rejected, aborted jobs included. Otherwise
  the next packet with that tag is dropped in its place.

## Release status

Every feature of the specification is built and tested at the top level (the
table "Features and their tests" in `doc/verification.rst`), and the
known-issues list holds no data corruption and no hang. The coding loss meets
its target at both sizes and both seeds, and synthesis meets timing at both
sizes. The release is not named 1.0, because these are missing:

- a layout of `htd_llr_loader` that meets every criterion (best: max slew
  violated by 0.3 ps on 2 pins, sixth attempt)
- one run of plain `make pnr` on this commit, with `make pnr-interfaces` on
  thirteen layouts of one tree and `make gate-test` on the netlist of this RTL
- a start without a bubble in every case of use case 3 (a job can wait 46
  cycles beyond its switch for a hard-decision buffer)
