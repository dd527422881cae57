# Reference model

The model is a plain C++17 library that reproduces the decoder bit for bit at
transaction level. Testbenches include `htd_model.h` and link
`build/model/libhtd_model.a`. One library serves every build because the build
parameters are passed at run time in `Config` (`num_siso`, `window_len`,
`llr_width`).

## Build

| Command | Result |
| --- | --- |
| `make -C dv/model` | `build/model/libhtd_model.a` |
| `make -C dv/model test` | builds and runs the self-tests, last line `N passed, N failed` |
| `make -C dv/model perf` | builds `build/model/model_perf`, and runs it with `PERF_ARGS` when set |
| `make -C dv/model perf-check` | runs the coding-loss sweeps at K=1024 and K=6144, seeds 1 and 2, and fails when a loss is above 0.15 dB, a bracket is thin or any violation is seen |
| `make -C dv/model cases` | rewrites the boundary-bound cases in `dv/tests/cases` |

`BUILD=<dir>` moves the output folder.

## Contents

- Code helpers: the constituent encoder of "Channel Coding Basics", Fig. 3.3,
  the turbo encoder with both tails, the QPP interleaver, the legal K set, the
  (f1, f2) legality check, the rule for P and the CRC-24.
- Channel: BPSK over AWGN with our own xoshiro256** generator and Box-Muller
  deviates, so that a seed gives the same block on every host.
- `maxlog_siso`: a floating-point Max-Log-MAP over any trellis given as a
  transition table, used for the chapter's examples and for `decode_float`.
- `decode_float`: a full-block turbo decoder with the same half schedule, stop
  rules and extrinsic scaling, but no windows, lanes or saturation.
- `SisoArrayModel::run_half` and `decode_fixed`: the bit-exact decoder of
  `doc/microarchitecture.rst`. `decode_fixed` runs every half through
  `run_half`, so the SISO unit testbench and the top-level testbench check
  against the same code.

## Conventions

- LLRs are `ln P(0)/P(1)`. BPSK maps 0 to +1 and 1 to -1, and the channel LLR
  is `2y/sigma^2`.
- Eb/N0 uses the true rate `K / (3K + 12)`, so the tail counts as rate loss.
- The quantizer computes `round(LLR * scale)` with halves rounded away from
  zero and saturates to `+-CHAN_MAX`. The default scale is 4 at
  `LLR_WIDTH = 6` and doubles with every extra bit (`default_llr_scale`).
  Scales from 1.5 to 8 were compared at K=1024 and K=6144, and 4 to 5 gave
  the lowest frame error rates near FER 1e-2.
- `ChannelBlock::par2` is in interleaver order. `tail[0..5]` hold
  `x_K z_K x_K+1 z_K+1 x_K+2 z_K+2` of code 1 and `tail[6..11]` the same for
  code 2.
- Stop reasons use the `stop_reason_e` encoding of `htd_pkg`.

## Fixed-point model

State metrics are exact 64-bit integers and are never normalized. The RTL keeps
them modulo `2^(LLR_WIDTH+4)`, which gives the same decisions as long as the
candidates of every radix-4 compare lie within `2^(LLR_WIDTH+3) - 1` of each
other. The model checks this on every forward and backward compare and counts
failures in `modulo_violations`. It also counts, in `range_violations`, any
state metric more than `2^(LLR_WIDTH+3)` from the state-0 metric of its step
and any soft-output sum outside `LLR_WIDTH + 6` bits. Tests expect both counts
to be zero. `wrap_metric` gives the stored RTL value of a metric, which matches
the RTL only if the RTL never normalizes.

Backward metric vectors written to the boundary store are the one exception.
Each is normalized to its minimum and limited, so state `s` is stored as
`min(b(s) - min(b), 3*DELTA)`. `BoundReport` keeps the largest candidate spread
of each kind of compare and counts those above their bounds:

| Field | Compares | Bound |
| --- | --- | --- |
| `forward` | forward radix-4 compares | `5*DELTA` |
| `start` | the first two forward steps of lane 0 and the tail unit, which start from `IMPOSSIBLE` | `IMPOSSIBLE + 4*DELTA` |
| `backward` | backward radix-4 compares, those of the acquisitions included | `5*DELTA` |
| `boundary` | spread of every stored backward vector (`BA`, `B0`, or the window starts without acquisition) before the limit | `5*DELTA` |

`TurboDecoderModel::decode` (and so `decode_fixed`) throws `BoundViolation`,
which carries the full result, when any count is not zero.
`SisoArrayModel::set_boundary_limit(false)` stores the vectors unchanged and
is meant for tests only.

Before the backward pass of every window except the last window of lane P-1,
the decoder runs an acquisition of `ACQ_LEN` trellis steps (`acquisition_len`,
8 by default) over the start of the next window, or over the start of lane
p+1 for a lane's last window. `doc/microarchitecture.rst` gives its range and
start vector. `NiiState` holds the boundary metrics of one code, all from the
latest half of that code:

| Field | Contents |
| --- | --- |
| `lane_end_alpha` | forward metrics at the end of every lane |
| `lane_beta` | `B0`, the backward metrics at step 0 of every lane |
| `acquire_beta` | `BA`, the backward metrics `ACQ_LEN` steps into every window longer than `ACQ_LEN` |
| `window_beta` | backward metrics at the start of every window, without acquisition only |

A half reads only the values of the previous half of its code, which the RTL
keeps by double-buffering the rows of `BA` of window 0 and of `B0`. Halves 0 and 1 reset the
state and read zero in place of every stored vector. With `acquisition` off,
every window's backward recursion starts from the stored metrics at its end,
as the decoder did before the acquisition was added.

The tail unit runs three backward steps over the full trellis (both branches
of every state) from `[0, IMPOSSIBLE, ...]`.

The output order within a half does not matter to the model. The RTL emits a
window in descending step order, and testbenches compare by position.

## Coding performance

`model_perf` runs the fixed-point and floating-point decoders on the same
noisy blocks and reports the Eb/N0 at which each reaches a frame error rate of
1e-2. Both decoders use the same iteration count, CRC stop and extrinsic
scaling. `model_perf --help` lists the options for block counts, the sweep,
threads and the numerics variants (`--variant NAME` followed by its options,
which set fields of `NumericsOptions`; the defaults are the RTL numerics).
`--acquisition-len A` sets the acquisition length and `--no-acquisition`
selects the numerics without acquisition. `--first-exact` and
`--first-acquire G` replace the zero boundary values of halves 0 and 1 and
need `--no-acquisition`.
`make perf PERF_ARGS="..."` builds the program and runs it. The measured
losses and the commands that produced them are in the coding performance
section of `doc/verification.rst`.
