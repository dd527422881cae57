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
| `make pnr-interfaces` | Timing of the assembled S=4 layout in OpenSTA |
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
| Throughput at 384 MHz from the cycle count | over 800 Mbit/s | 851 Mbit/s (6144 bits per 2772 cycles) | `make test-long` | no |
| Hard bits and every half's extrinsics against the model | bit-exact | bit-exact on every top-level test | `make test`, `make test-long` | `make test` only |
| Full top-level list (83 tests) at the default build | pass | 83 of 83 | `make test` | yes |
| Top-level list at the eight further builds below | pass | On this RTL, 78 of 78 at (16, 16, 7), (8, 32, 6), (16, 64, 5), (4, 32, 8), (16, 32, 8), (4, 16, 5) and (8, 64, 8) with the list as it stood before its packet-cut function and the two tests pinned to the cycle, and 77 of 78 at (4, 64, 6), where `reg_fifo_full_decoded` waited 64 cycles for the entry of a two-half job whose CRC second pass had not ended. With that wait corrected, the current list passes 78 of 78 at (4, 64, 6), (4, 32, 8) and (4, 16, 5) | `make test-top NUM_SISO=.. WINDOW_LEN=.. LLR_WIDTH=..` | no, a subset in `make test-params` |
| Randomized soak, 600 jobs with aborts at any cycle of a job, seeds 201 to 224 | pass | 24 of 24, 438,087 to 547,493 cycles a seed | `soak_random +jobs=600 +seed=N` on the `make test-top` binary | no |
| Fixed-point loss against floating-point Max-Log-MAP at FER 1e-2, K=1024, seeds 1 and 2 | at most 0.15 dB | 0.084 dB and 0.077 dB (quantizer scale 4, the model's default) | `make perf` | no |
| Same at K=6144 | at most 0.15 dB | 0.065 dB and 0.065 dB | `make perf` | no |
| Line and branch coverage of the RTL by the top-level list | 90% | 99.6% lines (459/461), 99.5% branches (605/608), 35 of 35 cover points, over the 83 tests | `make coverage` | yes |
| Deliberate one-line test bugs caught | 30, at most two waived | 26 killed, 1 waived (M03), 3 equivalent (M26, M28, M32). The eqy proofs of M26 and M32 hold for this RTL, and that of M28 ran on earlier RTL (`dv/mutants/equivalent.txt`) | `make mutants`, `python3 dv/mutants/mutants.py prove <id>` | `make mutants` only |
| Synthesis at S=16, slow corner, data pins before placement | 2604 ps | 669,331 cells, 71,763 flops, 191 macros, worst setup slack +153.0 ps, 3.9 GiB peak memory | `make synth` | no |
| Synthesis at S=4, same | 2604 ps | 279,490 cells, 33,912 flops, 37 macros, worst setup slack +125.4 ps | `make synth NUM_SISO=4` | no |
| Layout of the S=4 build, unit by unit | every net routed, no DRC, no negative setup, hold, recovery or removal slack at WC and BC, no slew or capacitance violation | 10 of 13 blocks met on the RTL and constraints of this release. `htd_llr_loader` missed setup at WC by 33.9 ps after global routing in its second attempt, the shared part of `htd_siso_array` was stopped in detailed routing, and the 24 x 128 RAM met only on the earlier constraints (Layout below) | `make pnr BLOCK=...`, `make pnr-report` | no |
| Connections between laid-out blocks | no negative setup or hold margin | worst setup margin -145.4 ps, on the 1,248 job ring connections from `htd_regs` into `htd_iter_ctrl`, all below zero. Of the 2,848 connections checked, the others have at least +235.4 ps of setup and +32.0 ps of hold margin, but 197 of them into the extrinsic RAMs were timed at a slew their driver does not give. The 7,228 connections of the blocks without a final layout are not checked | `make pnr-interfaces` (earlier check, `doc/implementation.rst`) | no |
| One decode test on the S=4 netlist with the ASAP7 cell models | matches the model | `smoke` (K=40 and K=6144, two iterations each) passes, hard bits and completions equal to the model's at the ports | `make gate-test NUM_SISO=4` | no |
| Netlist from unknown values in Icarus, control outputs after reset | known | all six known (0 in reset, then `apb_pready` and `llr_tready` 1, the others 0) | `make gate-reset NUM_SISO=4` | no |

Every figure in this table is from the RTL of this release. CI runs the
subset of `dv/tb/tests_params.txt` at (4, 16, 5) and (8, 64, 8)
(`make test-params`) and the decode tests on the macro models at (4, 32, 6)
and (8, 64, 8) (`make test-macros`). Lint covers the builds
(S, W, LLR_WIDTH) = (4, 16, 5), (8, 64, 8), (16, 16, 7), (4, 64, 6),
(8, 32, 6), (16, 64, 5), (4, 32, 8) and (16, 32, 8). Throughput limits apply
to the default build.

## Layout

The S=4 build is laid out unit by unit, with the SISO array split into one
`htd_siso` lane and its shared part, and the RAMs of `htd_ext_mem` on their
own. Every row marked "met" is from the RTL of this release and the
constraints of `syn/constraint.sdc`, unless it says otherwise. Areas,
routing, DRC, reset checks, peak memory, the constraints and notes on each
block are in `doc/implementation.rst`.

| Block | Cells | WC setup / hold (ps) | BC setup / hold (ps) | Result |
|---|---|---|---|---|
| `htd_reset_sync`, two ports | 25 | +1358.7 / +17.3 | +1469.4 / +6.0 | met |
| `htd_regs` | 14,624 | +16.6 / +34.3 | +285.6 / +23.1 | met |
| `htd_llr_loader` | 28,713 at synthesis | -33.9 / +1.9 after global routing | | setup missed at WC in the second attempt, not detail-routed |
| `htd_iter_ctrl` | 5,454 | +131.1 / +13.3 | +348.4 / +13.2 | met |
| `htd_qpp_agu` | 2,967 | +1007.7 / +9.2 | +1319.4 / +14.6 | met |
| `htd_perm_net` | 17,204 | +854.4 / +61.3 | +1216.7 / +39.3 | met |
| `htd_siso` | 38,812 | +55.6 / +101.4 | +822.6 / +23.4 | met |
| `htd_siso_array` without its lanes | 16,038 at synthesis | | | not finished, stopped in detailed routing |
| `htd_ext_mem` without its RAMs | 3,960 | +28.4 / +10.2 | +284.5 / +20.9 | met |
| `htd_ram_1r1w` 24 x 128 | 24,056 | +410.7 / +102.6 | +1025.0 / +30.9 | met on the earlier constraints, stopped in global routing on these |
| `htd_ram_1r1w` 768 x 60 | 2,001 | +756.2 / +72.2 | +1121.8 / +24.0 | met |
| `htd_crc` | 19,810 | +901.3 / +49.7 | +1244.5 / +36.3 | met |
| `htd_output` | 5,620 | +1093.7 / +10.6 | +1356.7 / +7.4 | met |

## Known issues

- The layout of the S=4 build is incomplete (table under Layout). 10 of its
  13 blocks met every criterion on the RTL and constraints of this release.
  `htd_llr_loader` missed setup at WC by 33.9 ps on its `loader_siso_tail`
  outputs after global routing in its second attempt. The shared part of
  `htd_siso_array` met after global routing and was stopped in detailed
  routing with 1,293 violations left. The 24 x 128 hard-decision RAM met only
  on the earlier constraints with zero minimum input delays.
- The job ring that `htd_regs` drives into `htd_iter_ctrl` misses setup
  between the two layouts by up to 145.4 ps (`make pnr-interfaces`). The ring
  outputs leave flops of `htd_regs` but arrive up to 406.4 ps after the edge
  at WC, and `htd_iter_ctrl` needs them within the 10% budget of 260.4 ps,
  because they feed the next-job configuration (below). Connections to the
  blocks without a final layout are not timed, the wire between blocks is
  taken as ideal and the clock as reaching every block at the same time, and
  197 connections into the extrinsic RAMs were timed at a slew that their
  driver does not give, so their hold margins are optimistic.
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
  was budgeted. The laid-out `htd_regs` does not meet that 10% (the job ring
  item above). Computing P, the segment length and the last step once at
  push and storing them with the slot, and registering the ring inputs in
  `htd_iter_ctrl`, would leave only a select from flops.
- The interface specification does not give in port events the placement of
  a `sop` beat that waits for a channel buffer side, nor the finish of a job
  aborted while loaded or decoding, so no test pins an abort or a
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
of the S=4 build does not meet every criterion. `htd_llr_loader` misses setup
at WC in its second attempt, the shared part of `htd_siso_array` has no
finished layout, the 24 x 128 RAM met only on the earlier constraints, and
`make pnr-interfaces` finds the job ring from `htd_regs` into `htd_iter_ctrl`
up to 145.4 ps short of setup (table under Layout, Known issues).
