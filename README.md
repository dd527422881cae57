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
with SymbiYosys and eqy, Verible, g++ and make.

```
make -j8 lint elab test test-params test-macros formal coverage mutants JOBS=2
```

This is what CI runs (`.ci/run`).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without its assertion checkers |
| `make elab` | Yosys reads the design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Reference model self-tests, unit testbenches (SISO array, QPP AGU and network, CRC, loader, registers, extrinsic memory and output) over several builds, and the top-level test list at the default build |
| `make test-params` | A subset of the top-level tests at the builds (4, 16, 5) and (8, 64, 8) |
| `make test-long` | The long top-level list (200 blocks of use case 1, 50 blocks per point of use case 2, long random runs) |
| `make formal` | SymbiYosys: bank distinctness and QPP positions of the network at K=64, P=4 (bounded, 30 cycles), and no job lost or duplicated by the job ring (k-induction) |
| `make mutants` | The committed table of 30 deliberate one-line test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its catching test |
| `make perf` | Coding performance of the fixed-point model against floating-point Max-Log-MAP (outside CI, long) |

Every top-level test compares hard bits, completions and every half's
extrinsics, observed on the write-back to the extrinsic memory, with the
bit-exact C++ model in `dv/model`.

## Documents

- `doc/interface.rst`: ports, streams, job flow and registers
- `doc/microarchitecture.rst`: units, memories, schedule and numerics
- `doc/design_review.rst`: faults found in the plan and their fixes
- `include/htd_regs.h`: register header for firmware

## Measured results

Default build (16 SISOs, 32-step windows, 6-bit LLRs). Each figure names the
make target that measured it.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Completion spacing, K=6144, 6 iterations, early stop off, 200 blocks back to back | at most 2900 cycles | 2688 cycles (max and mean over 197 spacings) | `make test-long` (`uc1_throughput +blocks=200`) |
| SISO busy over the same window | at least 85% | 92.9% | `make test-long` |
| Gap between halves, within and across jobs, W=32 | at most 32 cycles | 32 cycles | `make test-long`, also `make test` on 12 blocks |
| Throughput at 384 MHz from the cycle count | over 800 Mbit/s | 878 Mbit/s (6144 bits per 2688 cycles) | `make test-long` |
| Hard bits and every half's extrinsics against the model | bit-exact | bit-exact on every top-level test | `make test`, `make test-long` |
| Fixed-point loss against floating-point Max-Log-MAP at FER 1e-2, K=1024 | at most 0.15 dB | 0.157 dB | `make perf` |
| Same at K=6144 | at most 0.15 dB | 0.194 dB | `make perf` |
| Line and branch coverage of the RTL by the top-level list | 90% | 98.6% lines, 98.2% branches, 30 of 30 cover points | `make coverage` |
| Deliberate one-line test bugs caught | 30, at most two waived | 26 killed, 1 waived (M03), 3 proved equivalent with eqy (M26, M28, M32) | `make mutants` |
| Synthesis at S=16, slow corner, before placement | 2604 ps | 926,757 cells, 128,419 flops, 143 macros, worst setup slack -21.6 ps, on the APB read path since registered (not re-run since) | `make synth` |
| Synthesis at S=4, slow corner, before placement | 2604 ps | 341,890 cells, 47,903 flops, 25 macros, worst setup slack +191.5 ps | `make synth NUM_SISO=4` |

The parameter range was run with the full top-level list at the builds (S, W,
LLR_WIDTH) = (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6), (8, 32, 6),
(16, 64, 5), (4, 32, 8) and (16, 32, 8), and CI runs a subset at (4, 16, 5) and
(8, 64, 8) (`make test-params`). Throughput limits apply to the default build.
Completion spacing of K=6144 at 6 iterations was 9542 cycles at S=4 and 5030
at S=8 (`make -C dv/tb test NUM_SISO=...`).

## Known issues

- The fixed-point decoder loses 0.157 dB (K=1024) and 0.194 dB (K=6144)
  against floating-point Max-Log-MAP at FER 1e-2, above the 0.15 dB target.
  Quantization costs a few hundredths of a dB. Most of the loss comes from the
  32-step windows, whose boundary metrics are all zero in the first half of
  each code and come from the previous half afterwards.
- After a last window of exactly two trellis steps (M mod W = 2, for example
  K=544 at 16 SISOs) the stored boundary metrics can differ by up to 5 DELTA,
  so the next half's first backward compare of the window before it could see
  a spread of 7 DELTA, above the 2^(LLR_WIDTH+3) that modulo metrics allow.
  The bound proof covers every other window. No test has reached it, and the
  SISO checker asserts the 5 DELTA bound on every compare.
- The reserved tags of jobs aborted before their packets are cleared together,
  not one by one. When a stale packet of one such job is dropped, the
  reservation of another aborted job's tag ends with it, so a second stale
  packet is then placed like any other packet.
- `make pnr`, the gate-level simulation of the synthesized netlist and timing
  sign-off at both corners have not been run. At 341,890 cells the S=4 top is
  about ten times what the machine can lay out in one block, so the layout has
  to run unit by unit, and that configuration does not exist yet.
- The S=16 synthesis was run before the APB address decode was registered and
  still shows the -21.6 ps miss on that path. The S=4 run after the change
  meets the period.
- Slack before placement excludes paths from the reset synchronizer, whose net
  is not yet buffered. The loader's `llr_tready` and the APB `apb_pready` use
  the synchronized reset as data (410 endpoints), so they will carry the reset
  tree's delay after placement.
- The cell count (926,757 at S=16) is high. The SISO window buffers, alpha
  stacks and hard-decision buffers are flops below 4,096 bits each, and about
  27,000 of those flops could move into register-file macros.
