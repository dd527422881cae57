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
with SymbiYosys, Verible, g++ and make.

```
make lint elab test
```

This is what CI runs. `make lint` runs Verilator `-Wall` and slang on the
design with and without its assertion checkers, `make elab` reads the design
into Yosys and fails on any latch, combinational loop, undriven or multiply
driven net, and `make test` runs the reference model's self-tests, the unit
testbenches and the top-level tests.

## Documents

- `doc/interface.rst`: ports, streams, job flow and registers
- `doc/microarchitecture.rst`: units, memories, schedule and numerics
- `doc/design_review.rst`: faults found in the plan and their fixes
- `include/htd_regs.h`: register header for firmware
