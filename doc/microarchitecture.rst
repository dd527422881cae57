Microarchitecture
=================

The engine decodes one code block at a time with ``P`` of its ``NUM_SISO``
(``S``) SISO units working in lockstep on ``P`` segments of the block. Each
SISO runs a radix-4 sliding-window Max-Log-MAP recursion, so every lane
consumes two trellis steps per cycle. Channel LLRs are loaded into one side of
a ping-pong channel buffer while the other side is decoded. Extrinsics live in
natural order in even and odd banked RAMs, and a QPP address generator with a
pipelined crossbar lets all lanes read and write one row of those RAMs per
cycle without bank conflicts.

The algorithm follows the chapter "Channel Coding Basics", sections 3.3.4
(Max-Log-MAP approximation), 3.4 (convolutional codes, transition table of
Fig. 3.3), 3.4.2 (Max-Log-MAP decoding of convolutional codes) and 3.5 (SISO
decoder and extrinsic information).

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Submodules
     - Job
   * - ``htd_turbo_decoder``
     - ``htd_reset_sync``
     - Top level, reset synchronizer with the port in-service flags, unit
       wiring
   * - ``htd_regs``
     - ``htd_job_ring``, ``htd_fifo``
     - APB4 slave, register file, completion FIFO, interrupt, statistics, and
       the 16-slot job ring with push validation, stored job geometry, abort
       resolution, retire, tag reservations and registered read ports
   * - ``htd_llr_loader``
     - ``htd_fifo``, ``htd_llr_place``, ``htd_llr_walker``, ``htd_llr_rows``,
       ``htd_chan_buf``
     - AXI4-Stream input, placement by tag, framing checks, side ownership and
       job hand-over, realignment into lane rows, ping-pong channel buffer,
       tail registers, channel read port
   * - ``htd_iter_ctrl``
     -
     - Job hand-over, job setup, half-iteration sequencing, early stop, abort
       during decode, hard-decision buffer allocation
   * - ``htd_qpp_agu``
     -
     - Row and per-lane bank for every radix-4 step, natural or QPP order
   * - ``htd_perm_net``
     - ``htd_xbar``
     - Read crossbars (even, odd), write-back routing store, write crossbars
   * - ``htd_siso_array``
     - ``htd_siso_seq``, ``htd_siso`` (with ``htd_siso_acs`` and
       ``htd_siso_llr``), ``htd_nii_store``, ``htd_tail_metric``
     - ``S`` radix-4 SISOs with their common sequencer, boundary metric store,
       tail metric unit
   * - ``htd_ext_mem``
     -
     - Extrinsic RAMs, hard-decision buffers with job records, agreement
       check
   * - ``htd_crc``
     - ``htd_crc_setup``, ``htd_crc_lane``, ``htd_crc_second_pass``,
       ``htd_crc_gf_mul``, ``htd_crc_mul_x``
     - Segment CRCs, combination, early-stop check, second pass
   * - ``htd_output``
     - ``htd_fifo``
     - AXI4-Stream output, completion of decoded jobs

Shared packages are ``htd_pkg``, ``htd_regs_pkg``, ``htd_siso_pkg`` and
``htd_ram_tile_pkg``. The RAMs sit behind the wrappers ``htd_ram_1rw`` and
``htd_ram_1r1w``, which in the macro build (``HTD_ASAP7_MACROS``) place the
larger arrays in ASAP7 macros through ``htd_ram_macro_1rw`` and
``htd_ram_macro_1r1w``. Assertions sit in ``*_checker`` modules under
``rtl/checkers`` and are bound to the units by the ``*_bind.sv`` files beside
them, which ``rtl/htd_checkers.f`` lists.

Build parameters
----------------

The build parameters are set by the defines ``HTD_NUM_SISO``,
``HTD_WINDOW_LEN`` and ``HTD_LLR_WIDTH`` and read by every module through
``htd_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
   * - ``NUM_SISO`` (S)
     - 4, 8, 16
     - 16
   * - ``WINDOW_LEN`` (W, trellis steps)
     - 16, 32, 64
     - 32
   * - ``LLR_WIDTH``
     - 5 to 8
     - 6

Derived sizes: the largest segment is ``SEG_MAX = 6144 / S``, the largest bank
depth ``ROWS_MAX = SEG_MAX / 2``, and state metrics are ``LLR_WIDTH + 4`` bits
wide.

The code
--------

Each constituent encoder is the 8-state recursive systematic encoder whose
transition table is Fig. 3.3 of "Channel Coding Basics" (section 3.4). The
table is feedback ``1 + D^2 + D^3`` and feed-forward ``1 + D + D^3``. The
chapter's text labels the octal polynomials the other way round, and we follow
the table, which is the LTE code.

A state is the three-bit number ``s = 4*d1 + 2*d2 + d3`` written as in the
table, where ``d1`` holds the most recent register value. For input ``u``:

- feedback ``a = u ^ d2 ^ d3``
- next state ``(a << 2) | (s >> 1)``
- systematic output ``u``, parity output ``a ^ d1 ^ d3``

The trellis is terminated by three tail steps with ``u = d2 ^ d3``, giving the
tail pairs ``(x_K, z_K)``, ``(x_K+1, z_K+1)``, ``(x_K+2, z_K+2)`` of each
constituent code.

The interleaver is ``pi(i) = (f1*i + f2*i^2) mod K``. Code 2 encodes
``c[pi(0)], c[pi(1)], ...``.

Parallelism and memory layout
-----------------------------

``P`` is the largest power of two not above ``S`` for which ``K/P`` is even
and at least 32 (``htd_pkg::select_log2p``). K=40 and K=48 run with P=1. The
segment length is ``M = K/P`` and lane ``p`` decodes positions ``p*M`` to
``p*M + M - 1`` of its code's sequence (natural order for code 1, interleaver
index ``j`` for code 2). Over the legal K set ``M`` never exceeds
``SEG_MAX``.

Positions are split by parity into even and odd banks. Position ``p*M + 2a``
lives in even bank ``p`` at row ``a``, position ``p*M + 2a + 1`` in odd bank
``p`` at row ``a``. Lane ``p`` handles positions ``p*M + 2t`` and
``p*M + 2t + 1`` in radix-4 step ``t``, for ``t = 0 .. L-1`` with ``L = M/2``.

SISO local stores
-----------------

Each SISO holds a window buffer (the a priori sums, channel LLRs and old hard
bits of a radix-4 step, 40 bits at LLR_WIDTH=6) and an alpha stack (eight
10-bit forward metrics), each ``3*W/2`` rows deep, one bank of ``W/2`` rows for
each of three windows in turn (see Backward acquisition below). Both sit behind
``htd_ram_1r1w`` with ``PREFER_MACRO`` set, so the macro build maps them to
one-read one-write register files whenever they have 32 rows or more. The read
and write behaviour is that of the flop array (registered read, old contents on
a read of the address written in the same cycle), so the schedule does not
change. Beside them, the ``next`` and ``head`` buffers of the acquisition hold
``ACQ_STEPS`` radix-4 steps each in flops.

We moved them out of flops after the S=16 synthesis (``make synth``) showed
that they held 61,440 of the design's 128,430 flops: 3,840 of the 5,546 flops
of every lane at W=32. ASAP7 has no enable flop, so each stored bit costs a flop,
a hold multiplexer and its share of a 32:1 read multiplexer. One 32x46
register file is 6.08 um by 16.8 um (102 um^2), while the 1,280 flops of a
window buffer alone take 373 um^2 before their multiplexers. With the change
the S=16 build had 603,366 cells and 66,103 flops instead of 929,001 and
128,430, and 48 more macros, with positive setup slack at the slow corner.
Those figures are from the stores of two windows, before the acquisition. The
third bank moves the stores at W=32 from 32-row to 64-row register files, which
the tiling prefers to two 32-row tiles per column.

.. list-table::
   :header-rows: 1

   * - W
     - Window buffer
     - Alpha stack
     - Macros per lane
   * - 16
     - flops (24 rows)
     - flops (24 rows)
     - 0
   * - 32
     - one 64x64 (48 rows used)
     - two 64x64 (48 rows used)
     - 3
   * - 64
     - one 128x64 (96 rows used)
     - two 128x64 (96 rows used, above 4,096 bits in every build)
     - 3

At W=16 a store would fill less than half of the smallest register file, so it
stays in flops. At LLR_WIDTH=8 the window buffer is 52 bits wide and the tiling
in ``htd_ram_tile_pkg`` picks the cheapest set of tiles.

QPP address generation
----------------------

Write ``pi(x) = q*M + r`` with ``r < M``. For lane ``p``,
``pi(p*M + x) = r + M*((q + c_p(x)) mod P)`` with
``c_p(x) = p*(f1 + f2*p*M + 2*f2*x) mod P``. Every lane therefore reads the
same row (``r/2`` for even ``x``, ``(r-1)/2`` for odd ``x``), and lane ``p``
reads bank ``(q + c_p(x)) mod P``. Because ``f1`` is odd and ``f2`` even,
``c_p - c_p'`` is ``(p - p')`` times an odd number modulo ``P``, so the banks of
the ``P`` lanes are always distinct.

The even sequence ``x = 0, 2, 4, ...`` and the odd sequence ``x = 1, 3, ...``
each follow a second-order recurrence: ``pi(x+2) = pi(x) + d(x)`` and
``d(x+2) = d(x) + 8*f2``, all modulo K, with ``pi(0) = 0``,
``d(0) = 2*f1 + 4*f2``, ``pi(1) = f1 + f2`` and ``d(1) = 2*f1 + 8*f2``. Both
additions run every cycle in the mixed radix ``(q, r)``: the ``r`` parts are
added with one compare-and-subtract of ``M``, the carry goes into the ``q``
parts, and ``q`` wraps modulo ``P`` by masking. ``c_p`` advances by
``4*f2*p mod P`` per step. The ``(q, r)`` split of the per-job constants is
done at job setup by conditional subtraction, with no divider or multiplier.

In the natural half the generator issues row ``t`` to both parities and bank
``p`` to lane ``p``. Lanes ``p >= P`` always get bank ``p``, so every issue
is a permutation of ``0 .. S-1``.

Half-iteration schedule
-----------------------

A job runs halves ``h = 0, 1, 2, ...``. Even halves decode code 1 in natural
order, odd halves code 2 in QPP order. In every half:

1. The AGU issues one radix-4 step per cycle for ``t = 0 .. L-1``, with no gap.
2. The extrinsic RAMs are read at the issued rows (not in half 0) and the read
   crossbar delivers ``{sys, ext, hard}`` of both positions to every lane.
   The loader delivers the lane's parity pair of the half's code, and in half 0
   also the systematic pair. Both arrive ``READ_LATENCY`` (3) cycles after the
   issue.
3. Each SISO runs the forward recursion over window ``w`` as its inputs arrive.
   Once the first ``ACQ_STEPS`` radix-4 steps of window ``w+1`` have arrived,
   the acquisition recursion runs over them in descending order, and the
   backward recursion with the LLR computation then runs over window ``w`` in
   descending step order, starting from the acquired metrics.
4. Outputs ``{sys, ext, hard}`` of both positions go back through the write
   crossbar to the rows and banks they were read from. The routing is kept in
   a store indexed by the low bits of the step number, not recomputed.
5. Every output also writes the hard bit into the job's hard-decision buffer.
   Natural halves feed the hard bits to the segment CRCs.

Backward acquisition
~~~~~~~~~~~~~~~~~~~~

Every lane has a third radix-4 recursion, the acquisition, which produces the
start vector of each window's backward pass (see Boundary metrics below for the
values). It is a backward recursion with its own ACS and no soft output. Its
inputs come from two small flop buffers of ``ACQ_STEPS`` entries in every lane,
each entry holding the a priori sums and parity LLRs of one radix-4 step:

- ``next`` takes the first ``ACQ_STEPS`` steps of every window as they arrive
  and feeds the acquisition of the window before,
- ``head`` takes the lane's first ``ACQ_STEPS`` steps and holds them for the
  half. Lane ``p`` reads lane ``p+1``'s ``head`` for the acquisition of its
  last window. Lane ``S-1`` has no neighbour and reads zeros, which it never
  uses.

The acquisitions of a lane are started by two events of the arriving step
stream, which is the same for all lanes:

- The step at offset ``n-1`` of window ``v >= 1`` arrives, where ``n`` is
  ``ACQ_STEPS``, or ``n`` is the offset plus one when that step ends the half
  first. This queues the acquisition of window ``v-1`` over ``n`` steps of
  ``next``.
- The half's last step arrives. This queues the acquisition of the lane's last
  window over the neighbour's ``head``. The last lane of the block computes
  it and discards it, because its last window starts from the tail metrics.

Acquisitions run in the order they were queued, the first event before the
second when both come in one cycle. Each takes one cycle for its branch costs,
in which its state register is loaded with the start vector, and one cycle per
step. An acquisition waits until the window of the acquisition before it has
loaded its result into the backward recursion. Without that hold, a lane with
three or more windows and a last window of one to three radix-4 steps (K=1056
at S=16, W=32) would overwrite the result of its second-to-last window while
that window still waits for the backward recursion. The hold costs no cycle,
because the last window's backward pass must wait for the pass of the window
before it anyway.

The backward pass of a window starts when its acquisition has finished and the
backward recursion is free. Its first step loads the acquired vector, or the
tail metrics for the last window of lane ``P-1``.

Timing at W=32. Let window ``w``'s top step arrive in cycle ``c``. Window
``w+1``'s step 3 arrives in ``c+4``, its branch costs are registered in
``c+5``, the four acquisition steps run in ``c+6`` to ``c+9``, and the backward
pass of window ``w`` reads its top step in ``c+8`` and loads the acquired
vector in ``c+10``. Without acquisition the pass would read in ``c+1``, so every
backward pass, and with it the end of the half, moves by
``2*ACQ_STEPS - 1 = 7`` cycles. The last window's acquisition runs from
``head`` while the window before it is in its backward pass, so it adds
nothing.

The window buffer and the alpha stack hold three windows (``3*W/2`` rows),
addressed by the window count modulo 3 and the step offset. The backward pass
of window ``w`` ends ``2*ACQ_STEPS - 2`` cycles after window ``w+2`` has
started to arrive, so with two banks window ``w+2``'s first steps would
overwrite window ``w``'s last unread entries.

Half and job switch
~~~~~~~~~~~~~~~~~~~

A half starts only after the previous half's last write has reached the
extrinsic RAM, and after the early-stop decision for that half is known. The
controller decides in the cycle the last write is reported and issues the next
half, or the next job's first half, in the same cycle. The gap between the last
issue of one half and the first issue of the next is then the last window's
acquisition delay and backward pass plus the read, SISO and write pipelines.
Without acquisition this came to 32 cycles at W=32. The acquisition adds
``2*ACQ_STEPS - 1 = 7`` cycles, so the gap is 39 cycles and a half of K=6144
at P=16 takes 192 + 39 = 231 cycles. Twelve halves then take 2772 cycles, and
the SISO recursions hold a valid step in 192 + 16 + 7 = 215 of them (93%),
because the forward recursion runs for the 192 issue cycles and the backward
recursion for the last window's 16 steps after the acquisition delay of 7
cycles. The acquisition recursion is not counted as busy. ``uc1_throughput``
measures the same half period and completion spacing (``make test-long``).

The write-back routing store holds ``4*W/2`` steps. Step ``t``'s routing is
written one cycle after its issue and read at its write-back, at most
``W + 2*ACQ_STEPS + 7`` cycles later for the bottom step of a window, while
step ``t + 2*W`` overwrites it ``2*W`` cycles after the write. That leaves one
cycle at W=16 and more at the longer windows. The perm_net checker asserts
that every write-back finds its own step in the store.

Numerics
--------

This section is normative for the reference model, which must match it bit for
bit.

Inputs
   Channel LLRs have the convention ``ln P(0)/P(1)``. The loader saturates each
   LLR to the symmetric range ``+-CHAN_MAX``, ``CHAN_MAX = 2^(LLR_WIDTH-1) - 1``
   (31 by default), so the code ``-2^(LLR_WIDTH-1)`` reads as ``-CHAN_MAX``.

A priori sum
   For every position the decoder forms ``A = sat(sys + La)`` with saturation
   to ``+-(2^LLR_WIDTH - 1)`` (63 by default). ``La`` is zero in half 0 and the
   stored 8-bit extrinsic afterwards.

Branch metric
   Metrics are costs and the recursions take minima. A radix-2 branch with
   systematic bit ``u`` and parity bit ``c`` costs ``u*A + c*par``, where
   ``par`` is the parity LLR of the half's code. A radix-4 branch costs the sum
   of its two radix-2 branches.

Recursions
   ``alpha[k+1](s') = min(alpha[k](s) + gamma[k](s, u))`` over the branches into
   ``s'``, and ``beta[k](s) = min(beta[k+1](s') + gamma[k](s, u))`` over the
   branches out of ``s``. The RTL advances both by two steps per cycle with
   one level of four-way compare, which gives the same values as two radix-2
   steps.

State metric width
   Metrics are held modulo ``2^(LLR_WIDTH+4)``, are not normalized inside a
   recursion, and are compared by the sign of their modular difference. This compare picks
   the true minimum when the four candidates of a radix-4 compare differ by
   less than ``2^(LLR_WIDTH+3)``. If that holds at every compare, each
   recursion computes its unbounded values from its start vector, modulo
   ``2^(LLR_WIDTH+4)``. The branch costs of one radix-2 step differ by at most
   ``DELTA = (2^LLR_WIDTH - 1) + CHAN_MAX`` (94 by default).

   We keep every candidate spread within ``5*DELTA`` (470 by default), which
   is below ``2^(LLR_WIDTH+3)`` at every width.

   - Every state can be reached from every other in three trellis steps, so
     three steps after any start the state metrics differ by at most
     ``3*DELTA``. From the third compare of a window on, the candidates differ
     by at most ``3*DELTA + 2*DELTA``.
   - The first two compares of a window depend on its start vector. This is a
     stored backward vector (limited to ``3*DELTA`` above its minimum), the
     previous lane's final forward metrics (within ``3*DELTA`` by the point
     above), all zero, the tail metrics, or the known state on lane 0. Adding
     ``2*DELTA`` per compare would give ``7*DELTA`` at the second compare, but
     all branches of a step share its two costs, and the largest spread from a
     ``3*DELTA`` start is 439 at the default width.

   ``make formal`` proves these bounds with z3 (``dv/formal/metric_bound``)
   for ``LLR_WIDTH`` 5 to 8 and both recursions. It checks the first and the
   second compare from every kind of start, the three-step bound, and the
   compares of the tail unit. Windows are even and 2 to ``W`` trellis steps
   long, so every window, including the last window of a lane and the window
   that starts from the tail metrics, is covered by these checks.

Impossible state
   Where a start or end state is known, the other states start at
   ``IMPOSSIBLE = 2^(LLR_WIDTH+3) - 1 - 4*DELTA`` (135 by default) and the
   known state at 0. Adding ``2*DELTA`` per compare to this start gives
   ``IMPOSSIBLE + 4*DELTA = 2^(LLR_WIDTH+3) - 1`` at the second compare, which
   sets the value. The proof shows that the forward start of lane 0 stays
   within ``IMPOSSIBLE + 2*DELTA`` at its first compare and within
   ``5*DELTA`` at its second, and that the three radix-2 compares of the tail
   unit stay below ``2^(LLR_WIDTH+3)``.

Boundary metrics
   Lane 0 starts every half with ``alpha[0] = [0, IMPOSSIBLE, ...]``. Lane
   ``p > 0`` starts with lane ``p-1``'s final forward metrics (step ``M``) from
   the previous half of the same code, or all zero in halves 0 and 1. The
   forward recursion runs through all windows of a lane without restarting.
   Window ``w`` covers radix-4 steps ``w*W/2`` to ``min((w+1)*W/2, L) - 1``.
   The last window is shorter when ``W`` does not divide ``M``.

   The backward recursion of the last window of lane ``P-1`` starts from the
   tail metrics. Every other window starts from the result of an acquisition,
   a backward recursion with the same branch metrics and compares over ``n``
   radix-4 steps that follow the window end, taken in descending order:

   - the first ``n = min(ACQ_STEPS, len(w+1))`` steps of window ``w+1`` of the
     same lane, when ``w`` is not the lane's last window, where ``len`` counts
     radix-4 steps,
   - the first ``n = ACQ_STEPS`` steps of window 0 of lane ``p+1``, for the
     last window of lane ``p < P-1``.

   ``ACQ_STEPS`` is 4 (``ACQ_LEN`` = 8 trellis steps). Window 0 of every lane
   has at least 8 radix-4 steps, so only a lane's last window can be
   ``ACQ_STEPS`` steps or shorter. The acquisition starts at the end of its
   range from:

   - all zero, in halves 0 and 1, for every range that does not end at the end
     of the block,
   - the tail metrics, when the range ends at the end of the block (the last
     window of lane ``P-1`` is ``ACQ_STEPS`` steps or shorter, in any half),
   - otherwise the vector stored by the previous half of the same code at that
     point: ``BA(p, w+1)`` when the range ends inside window ``w+1``,
     ``B0(p+1)`` when it ends at the end of lane ``p``, and ``BA(p+1, 0)`` for
     the last window of lane ``p < P-1``.

   Each half stores, for every lane ``p``:

   - ``BA(p, v)``, the backward metrics at radix-4 step ``v*W/2 + ACQ_STEPS``,
     for every window ``v`` longer than ``ACQ_STEPS`` steps. They are taken
     from the window's own backward pass once the steps at offsets
     ``W/2 - 1`` down to ``ACQ_STEPS`` have been processed.
   - ``B0(p)``, the backward metrics at step 0 of the lane, at the end of the
     backward pass of window 0.

   ``BA(p, 0)`` and ``B0(p)`` are read by lane ``p-1`` at the end of a half,
   after lane ``p`` has rewritten them early in the same half, so both are
   double-buffered by the parity of ``h >> 1``. ``BA(p, v)`` for ``v >= 1`` is
   read by the acquisition of window ``v-1`` before window ``v``'s own backward
   pass rewrites it.

   Every stored backward vector is normalized and limited before it is written
   to the boundary metric store. With ``m`` the smallest metric of the vector,
   found by modular compare, state ``s`` is stored as
   ``min((beta(s) - m) mod 2^(LLR_WIDTH+4), 3*DELTA)``, so stored values lie in
   ``0 .. 3*DELTA`` (282 by default). An acquisition followed by its window's
   backward pass is one backward recursion from a stored vector, all zero or
   the tail metrics, so its first and second compares are covered by the
   start checks of the metric bound above, also when the acquisition has a
   single step. The outputs depend only on metric differences, so the
   normalization changes no output, and the limit changes outputs only where a
   stored vector spreads past ``3*DELTA``. Forward lane-end metrics and tail
   metrics are not limited.

   Without the acquisition, each window started directly from the vector the
   previous half stored at its end, which lags the current a priori values by
   one iteration. The coding loss against floating-point Max-Log-MAP was then
   0.15 to 0.19 dB at FER 1e-2 (``make perf``). ``doc/verification.rst`` gives
   the loss with ``ACQ_LEN`` of 8 and 16 trellis steps. We build 8, which
   meets the limit at both sizes with margin and adds 7 cycles per half. With
   16 the plain schedule above adds 15 cycles per half (239 against the 232
   that 192 cycles plus 40 of overhead allow), and at W=16 an acquisition would
   cover a whole window, so no ``BA`` vector would exist and the ``next``
   buffer would be rewritten before it is read.

Tail metrics
   The tail unit runs three radix-2 backward steps from
   ``beta[K+3] = [0, IMPOSSIBLE, ...]`` over the code's three tail pairs, with
   branch cost ``u*x + c*z`` from the raw tail LLRs. Every state keeps both of
   its branches, as in the decoding steps, although the encoder's tail input is
   forced. The result is the end metric of lane ``P-1``.

Soft output
   For step ``k``, ``Lambda = min over u=1 branches - min over u=0 branches`` of
   ``alpha[k](s) + gamma[k](s, u) + beta[k+1](s')``. The RTL forms both outputs
   of a radix-4 step from ``alpha[2t]``, ``beta[2t+2]`` and the 32 radix-4
   branches, after subtracting the state-0 metrics of ``alpha`` and ``beta``,
   in ``LLR_WIDTH + 6`` bit signed arithmetic that never wraps.

Hard decision
   The bit is 0 when ``Lambda >= 0`` and 1 when ``Lambda < 0``. All-zero input
   therefore decodes to all zeros.

Extrinsic
   ``Le = Lambda - A``, which is the chapter's ``Le = Lambda - lambda - La``
   wherever ``A`` is not saturated and never contains the unit's own input.
   Unless the descriptor disables scaling, ``Le`` is scaled by 0.75 as
   ``(3*Le + 2) >>> 2`` (round half up). The result is saturated to ``+-127``
   and stored with ``sys`` and the hard bit.

Compare ties
   The four-way compare selects the lowest-numbered candidate among equal
   minima. Candidate order is ``(u0, u1) = 00, 01, 10, 11`` for the forward
   recursion (``u0`` the earlier step) and the same for the backward recursion.
   Ties do not change any metric value.

Early stop and iteration count
------------------------------

After half ``h`` the controller decides in this order:

1. CRC stop, when the descriptor enables it, ``h`` is even and the combined CRC
   of the half's hard bits is zero.
2. Agreement stop, when the descriptor enables it, ``h >= 1`` and every hard bit
   equals the previous half's bit at the same position.
3. Limit, when ``h + 1 = 2*(iter_m1 + 1)``.

The reported half count is ``h + 1``. The reported CRC result is for the hard
bits that are output, which are those of the last half. When the last half is
odd the CRC unit recomputes the CRC from the hard-decision buffer in a second
pass.

CRC
---

The K decoded bits ``c[0] .. c[K-1]`` form ``c(x) = sum c[i] x^(K-1-i)``, and
the CRC passes when ``c(x) mod g(x) = 0`` with ``g(x) = x^24 + poly``. Lane
``p``'s segment remainder ``R_p`` is taken over its own ``M`` bits in the same
way, and ``c(x) mod g = sum R_p * x^(M*(P-1-p)) mod g``.

The SISO emits a lane's bits window by window, in descending step order within
a window, so a plain shift-register CRC over that order would be wrong. Each
lane weights its bits by ``x^(M*(P-1-p)) mod g``. Within a window the weight
rises by ``x^2`` per output and restarts at the lane weight at each window
start, and the segment register advances by ``x^2`` per output, so at a window
end it has moved by exactly the window's length in bits. The block remainder is
the XOR of the lanes. Job setup computes ``x^M`` by square-and-multiply and the
lane weights by repeated multiplication, with a one-cycle GF(2) multiplier.

The second pass reads the hard-decision buffer one word per 32 rows and runs a
plain Horner recursion per lane, two bits per cycle, in natural order. It holds
its own constants, taken from the buffer's job record, and serves up to two
requests in order.

Unit interfaces
---------------

All units share ``clk`` and the synchronized active-low reset ``rst_n``. Names
follow ``source_destination_meaning``. ``ctrl_*`` broadcasts come from
``htd_iter_ctrl``, ``ring_*`` from the job ring in ``htd_regs``,
``agu_issue`` from ``htd_qpp_agu`` and ``siso_out`` from ``htd_siso_array``.
Struct types are in ``htd_pkg``.

Job ring (``htd_job_ring`` in ``htd_regs``)
   Every pushed descriptor takes a slot of a 16-slot ring and keeps it until its
   completion moves to the completion FIFO, so completions leave in submission
   order whatever unit finishes a job. The push stores the job's geometry
   (``geom_t``: log2 P, ``M`` and the last radix-4 step, from ``job_geometry``
   of the staged K) with the descriptor, and no unit derives P from K after
   that. The ring exports ``ring_loader_slot_tag[16]``,
   ``ring_loader_slot_done[16]``, ``ring_slot_abort[16]`` (also read by the
   controller) and ``ring_loader_tail`` (5-bit pointer with wrap bit), all
   from flops, and serves the slot entries through registered read ports.
   The controller and the output unit finish a slot with
   ``*_ring_finish_valid`` and ``*_ring_finish`` (``finish_t``), the loader
   with its event register (below), and several units may finish different
   slots in one cycle. A rejected descriptor is finished at push.
   ``htd_iter_ctrl`` marks a slot decided with ``ctrl_ring_decide_valid`` and
   ``ctrl_ring_decide_slot``. They are driven in the cycle of the decision,
   from the controller's flops, the half results of the extrinsic memory and
   the CRC unit, and the slot's abort flag.

   An abort marks the oldest slot with the tag, counted from the head, that is
   still open: not done, not decided and not already abort-marked. A slot that
   is decided or finished in the access cycle of the abort write is not open
   either, so the abort then looks for another job. For the loader the
   finishing slot is the one in its event register. A slot is therefore never
   both abort-marked and decided, and an abort-marked slot always completes
   ABORTED. The checkers assert both, and they assert the abort's target
   against their own search from the head.

Ring read ports
   The loader and the controller name a slot from one of their flops, and the
   ring loads the entry of that slot into a register in every cycle.

   .. list-table::
      :header-rows: 1

      * - Port
        - Type
        - Direction
        - Meaning
      * - ``loader_ring_read_slot``
        - ``slot_t``
        - in
        - Slot the loader expects input for
      * - ``ring_loader_cur``
        - ``load_entry_t``
        - out
        - Tag, log2 P and ``M`` of the slot named in the previous cycle
      * - ``ring_loader_next``
        - ``load_entry_t``
        - out
        - The same for the slot above it, with a 4-bit wrap
      * - ``loader_ring_job_slot``
        - ``slot_t``
        - in
        - Slot of the job offered to the controller (``loader_ctrl_job_slot``)
      * - ``ring_ctrl_next``
        - ``slot_entry_t``
        - out
        - Descriptor and geometry of the slot named in the previous cycle

   The loader names the slot of its expected job, the oldest job still waiting
   for input. A loader port takes the push data when a push writes its slot in
   the same cycle. It then holds what a plain read would return one cycle
   later, and a job pushed in cycle P can be read from P+1. The expected
   pointer moves by at most one slot per cycle. In the cycle after a move the
   loader uses ``ring_loader_next``, and otherwise ``ring_loader_cur``, which
   in both cases is the entry of its current expected slot. The tag for the
   tag check and the reservation, ``log2p`` and ``seg_len`` all come from
   these registers. The owner of a packet is the oldest slot from the
   expected pointer to ``ring_loader_tail`` whose tag in
   ``ring_loader_slot_tag[16]`` equals the beat's and which is not done in
   ``ring_loader_slot_done``. A rotating priority pick from the pointer finds
   it, and ``ring_slot_abort`` tells whether the packet is the stale packet of
   a pending abort. The loader keeps one flop per slot that marks a pending
   abort whose stale packet it has dropped. The step for the slot clears it,
   winning over a set in the same cycle. ``ring_loader_reserved`` carries the
   ring's 256 reserved-tag flops with no logic after them, and the loader
   selects the bit of the head beat's tag and applies its own event register
   to it, so it sees a reservation or its end in the cycle after its
   decision. The controller port has no bypass, because a push never writes a
   live slot.

Loader events
   The loader reports to the ring through one register of type
   ``load_event_t`` (``loader_ring_event``), reset to zero, with no logic
   after it. The loader takes every decision in the cycle D in which it
   places the beat or reaches the job, and its own state moves on in D: the
   drop, the freed side, the step of the expected pointer, the new placement
   and the pop of the input buffer. The register holds what the ring must
   apply, and the ring applies it in D + 1.

   .. list-table::
      :header-rows: 1

      * - Field
        - Meaning
      * - ``finish_valid``, ``finish``
        - The expected job fails, INPUT_ERROR or ABORTED, with zero halves
      * - ``finish_queued``
        - The failed job had placed no beat. A beat placed in D counts, so a
          one-beat packet never sets it
      * - ``reserve_valid``, ``reserve_tag``
        - A queued job that the loader found aborted reserves its tag, unless
          its stale packet was dropped first. The tag is the failed job's tag
          with every finish
      * - ``free_valid``, ``free_tag``
        - A sop beat with a reserved tag was dropped as a stale packet, which
          ends that tag's reservation
      * - ``free_all``
        - The first beat of the expected job was placed, which ends every
          reservation
      * - ``unknown_packet``
        - Sets ``STATUS.UNKNOWN_PACKET`` in ``htd_regs``

   The ring applies a finish to the slot's result and done flag, skips that
   slot in the abort search of the same cycle, and applies the reservations
   with a reservation winning over the end of the same tag's reservation.
   The end of every reservation never comes with a reservation, because the
   two follow from different steps of the loader. A reservation and the end
   of one reservation can come together, when a stale packet is dropped in
   the step for an aborted job. The push check ORs the reservation applied in
   the push cycle into the reserved-tag flops, so a push sees a reservation in
   the same cycle as the loader.

   An abort written in D sets the slot's abort flag at the end of D, too late
   for the loader's decision, so the loader may still report INPUT_ERROR for
   that job. When the ring applies an INPUT_ERROR finish to an abort-marked
   slot, the job completes ABORTED instead, and when ``finish_queued`` is set
   it also reserves ``reserve_tag``. This is the result the loader would have
   reported had it seen the abort a cycle earlier. Without it the abort would
   mark a job that then completes INPUT_ERROR, which breaks the rule that an
   abort-marked slot completes ABORTED, and a stale packet of a job passed
   over could load into a later job with the same tag. The loader behaves in
   the same way in both cases.

   The cycles that follow, with D the decision cycle:

   * A job fails in D + 1 and its completion enters the FIFO from D + 2.
   * An abort written in D or earlier completes the job ABORTED. One written
     in D + 1 finds the slot finishing, so the input error wins and the abort
     looks for another job.
   * The loader sees an abort flag in the cycle after the abort's access
     cycle, so a loading job or a queued job it has reached finishes ABORTED
     two cycles after the access cycle.
   * Passing over jobs for a later job's packet takes one loader step per
     job, rejected and aborted jobs included. Each job failed in its step
     finishes one cycle later, and the first beat is placed into the matching
     job in the cycle after the step for the last job before it.
   * ``STATUS.UNKNOWN_PACKET`` and the end of one or of every reservation
     take effect in D + 1.

Loader to controller
   ``loader_ctrl_job_valid``, ``loader_ctrl_job_slot``, ``loader_ctrl_job_side``
   and ``ctrl_loader_job_ready`` hand over loaded jobs in order. The controller
   returns a side with ``ctrl_loader_release_valid`` and
   ``ctrl_loader_release_side``. The valid and slot outputs are flops loaded
   from the next state of the loader's side flops, and the side output is the
   hand-over side flop itself, so the three change together and reset to no
   job on side 0. A side's slot is set when its load starts, so an offered
   job's slot is already shown in the cycle before, unless a take happened in
   that cycle. The controller never takes in two cycles in a row, so the ring
   can register ``ring_ctrl_next`` for ``loader_ctrl_job_slot`` a cycle ahead
   of the take.

   Every ``htd_llr_loader`` output leaves a flop except ``llr_tready``. It is
   decoded from the input FIFO's count flops and gated by the
   ``reset_loader_in_service`` flop, because a register would delay the first
   ready after reset by a cycle. The read slot ``loader_ring_read_slot`` is the
   expected pointer flop itself.

Job and half configuration
   ``ctrl_job_cfg`` (``job_cfg_t``) holds the decoding job and changes only with
   the one-cycle ``ctrl_job_start``. ``ctrl_half_cfg`` (``half_cfg_t``) changes
   only with ``ctrl_half_start``. The controller takes the next loaded job while
   the current one decodes. In the take cycle it captures ``ring_ctrl_next``
   with the loader's slot and side, and from the next cycle it presents the job
   on ``ctrl_next_cfg`` with a ``ctrl_next_setup`` pulse. ``ctrl_next_cfg``
   comes from flops only, with the buffer the job will get at its start. The
   capture relies on two facts, which the checkers assert:

   * ``loader_ctrl_job_slot`` holds its value in the cycle before a take, which
     makes ``ring_ctrl_next`` the entry of the slot taken.
   * The entry of a live slot never changes, because a push writes only a free
     slot.

   The abort flags of the next job and of the decoding job are selected from
   ``ring_slot_abort`` by the controller's own slot flops, and an abort is seen
   in the cycle after its write. The CRC unit prepares the next job's constants
   in the background and shows ``crc_ctrl_ready`` when they are done, and the
   next job starts only then. A job switch then costs no more than a half
   switch, as long as a hard-decision buffer is free. A job also waits for its
   buffer while an older job's output or CRC second pass still holds both,
   which happens when short jobs follow a long one
   (``siso_idle_short_after_long``).
   The AGU sets up its QPP constants in ``LANE_WIDTH + 4`` cycles after
   ``ctrl_job_start`` and shows ``agu_ctrl_ready``. This ends long before half
   0 does, so the controller never waits for it, and its checker asserts it at
   every interleaved half start.
   ``ctrl_dp_flush`` clears every valid bit and window state in the AGU, the
   loader's channel read port, the network, the SISOs, the extrinsic write
   path and agreement check, and the live CRC.

Read path
   ``agu_issue`` (``agu_issue_t``) is registered. ``htd_ext_mem`` reads the
   issued rows when ``valid`` is set and the half is not the first, and drives
   ``ext_perm_rd_even`` and ``ext_perm_rd_odd`` one cycle later.
   ``htd_perm_net`` drives ``perm_siso_rd`` (``lane_read_t``) three cycles after
   the issue. ``htd_llr_loader`` drives ``loader_siso_chan[S]``
   (``chan_pair_t``) for the same step in the same cycle, from the side in
   ``ctrl_job_cfg`` and the planes the half needs. ``loader_siso_tail[12]`` is
   a register loaded every cycle with the tail LLRs of that side, so it follows
   a change of side by one cycle. The side changes in the cycle of a new job's
   first ``ctrl_half_start``, and the tail unit takes its first step a cycle
   later, so it reads the new job's tail.

Write path
   ``siso_out`` (``siso_out_t``) carries a step's outputs of every lane, with
   ``last`` on the half's final output. ``htd_perm_net`` looks up the step's
   routing and drives ``perm_ext_wr`` (``ext_write_t``) three cycles later. ``htd_ext_mem`` writes the extrinsic RAMs and the hard bits of the
   job's buffer. ``ext_ctrl_last_write`` is high in the cycle in which it
   performs the write marked ``last``, and ``ext_ctrl_half_done`` pulses with
   ``ext_ctrl_agree`` one cycle later. The controller uses
   ``ext_ctrl_last_write`` only to count a half that completes in the cycle of
   an abort.

Hard-decision buffers
   Two buffers, each with a job record (``job_rec_t``) and a state
   (``hd_state_e``: free, decode, output). The controller allocates the next
   buffer with ``ctrl_ext_alloc_*`` at job start and closes it with
   ``ctrl_ext_close_*`` after the last half's writes or after an abort. The
   record of an aborted job counts every half whose last write was performed,
   including one performed in the abort cycle. The output unit takes buffers in
   order, and releases each with ``output_ext_release_*``. Even word ``a`` of a
   buffer holds, at bit ``lane*32 + i``, the hard bit of even row ``32*a + i``
   of that lane's bank, and odd words hold the odd rows in the same way. One
   read port serves the CRC second pass, which has priority, and the output
   unit, which gets ``ext_output_hd_gnt``. Read data follow the accepted request by one cycle.

CRC
   ``crc_ctrl_result_valid`` and ``crc_ctrl_pass`` report every natural half.
   ``ctrl_crc_final_valid`` with ``ctrl_crc_final_buf`` and
   ``ctrl_crc_final_second_pass`` tell the unit which result belongs to a
   closed buffer. ``crc_out_valid[2]`` and ``crc_out_pass[2]`` give the output
   unit the result per buffer, cleared by the buffer's release.
