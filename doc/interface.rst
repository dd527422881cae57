Interface
=========

The engine has one clock, one active-low reset, an APB4 slave for descriptors,
completions and status, an AXI4-Stream input for channel LLRs, an AXI4-Stream
output for hard decisions, and a level interrupt. Firmware pushes one
descriptor per code block, the upstream rate-recovery block streams one LLR
packet per descriptor, and the engine returns one hard-decision packet and one
completion per decoded job, in submission order.

Ports
-----

Widths use ``LLR_WIDTH`` (``LW``, default 6) and ``TAG_WIDTH`` (8). The top
level ``htd_turbo_decoder`` has no module parameters. ``LLR_WIDTH`` and the
other build parameters are set by defines at build time (see "Build
parameters" in the microarchitecture notes).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 384 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released internally through a two-flop
       synchronizer
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - High outside reset, so every access completes in its first access cycle
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, see below
   * - ``llr_tvalid``, ``llr_tready``
     - in, out
     - 1
     - Input handshake
   * - ``llr_tdata``
     - in
     - 32 x LW
     - 32 LLRs, LLR ``j`` in bits ``[j*LW +: LW]``, two's complement
   * - ``llr_tuser``
     - in
     - 9
     - ``{sop, tag}``, bit 8 marks the first beat of a packet and bits 7:0
       carry the job tag on every beat
   * - ``llr_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``hard_tvalid``, ``hard_tready``
     - out, in
     - 1
     - Output handshake
   * - ``hard_tdata``
     - out
     - 64
     - 64 hard bits, bit ``b`` of beat ``n`` is bit ``64n + b`` of the block
   * - ``hard_tuser``
     - out
     - 9
     - ``{sop, tag}``, bit 8 marks the first beat of a packet and bits 7:0
       carry the job tag on every beat
   * - ``hard_tlast``
     - out
     - 1
     - Last beat of a packet
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(STATUS & IRQ_ENABLE)``

LLR convention
--------------

LLRs are ``ln P(0)/P(1)``, so a positive value favours bit 0. The value
``-2^(LW-1)`` is read as ``-(2^(LW-1) - 1)``. A hard bit is 0 when the
decoder's a-posteriori LLR is zero or positive.

Job flow
--------

Every descriptor push takes one of 16 job slots, which it keeps until its
completion has moved into the 16-entry completion FIFO. Jobs pass through the
phases queued, loading, loaded, decoding and output, and every job completes in
submission order with one of these statuses:

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - OK
     - 0
     - Decoded, the hard-decision packet was sent
   * - REJECTED
     - 1
     - Illegal descriptor, no input consumed, no output
   * - INPUT_ERROR
     - 2
     - Its input packet was missing or malformed, no output
   * - ABORTED
     - 3
     - Aborted by firmware before its last-half decision, no output

A job's completion enters the FIFO in the cycle after the job finishes, and
its slot is free for a push from the cycle after the entry. It
enters later when an older completion has not entered yet or the FIFO holds 16
completions, and then in the first cycle that follows the entry of every older
completion and starts with fewer than 16 in the FIFO. One completion enters per
cycle, and a pop makes room from the cycle after its access cycle. When the
FIFO is full the completions wait in their slots, so a full FIFO eventually
fills the slots and makes further pushes fail. Nothing is dropped.

A job finishes in these cycles:

- REJECTED in the access cycle of its push.
- INPUT_ERROR in the cycle given under Input stream.
- OK, when the completion reports an odd number of halves, two cycles after the
  cycle in which the ``hard_tlast`` beat is taken (``hard_tvalid`` and
  ``hard_tready`` high). With an even number of halves the CRC of the output
  bits comes from a second pass over the hard-decision buffer, which can end
  later. The job then finishes two cycles after the later of the two, and the
  end of the second pass is not shown at any port.
- ABORTED, for a loading job or for a queued job that the loader has reached,
  two cycles after the access cycle of the abort write, or one cycle after it
  when the write meets an input error that the loader has placed in that cycle
  (see Where requests meet). A queued job that the loader reaches later
  finishes in the cycle after the loader's step for it (see Input stream). An
  aborted job that was loaded or decoding finishes when the decoder and the
  output unit let it, which no port shows.

Where no port shows the finish, the entry is seen from the cycle after it in
``LEVEL``, ``STATUS.COMP_AVAILABLE`` and ``irq`` (see Registers).

Descriptor validation
---------------------

A push is rejected, and the job completes REJECTED in order without consuming
input, when any of these holds:

- K is not in the LTE set: 40 to 512 in steps of 8, 528 to 1024 in steps of 16,
  1056 to 2048 in steps of 32, 2112 to 6144 in steps of 64
- f1 is even, or f2 is odd
- f1 or f2 is not below K
- the tag is reserved, because a job with that tag was aborted while queued
  (see Where requests meet)

The engine does not check that the polynomial is a permutation. A descriptor
whose polynomial is not a permutation decodes to wrong bits but cannot hang the
engine or affect another job.

Tags should be unique among jobs that have not completed. Where they are not,
a packet and an abort each act on the oldest eligible job with the tag.

Input stream
------------

Each job's packet holds three planes and a tail beat, ``3*ceil(K/32) + 1``
beats in all (577 at K=6144):

1. systematic LLRs in natural order
2. parity LLRs of code 1 in natural order
3. parity LLRs of code 2 in interleaver order ``j`` (the order code 2 encodes)
4. one tail beat holding LLRs 0 to 11 as ``x_K, z_K, x_K+1, z_K+1, x_K+2,
   z_K+2`` of code 1 followed by the same six of code 2

LLR ``j`` of beat ``n`` of a plane is element ``32n + j``. Elements at or past K
and tail-beat LLRs 12 to 31 are ignored. Every beat carries the job tag, the
first beat has ``sop`` set and no other does, and only the tail beat has
``llr_tlast``.

The upstream block sends exactly one packet for every descriptor that is not
rejected, in push order, aborted jobs included. The loader takes the jobs in
push order and is done with each in one cycle, its step for that job (see
below). The oldest job that the loader has not stepped yet and that is neither
finished nor aborted is the expected job, and the later such jobs are the
waiting jobs. A packet belongs to the oldest job not yet stepped that has its
tag and was not rejected. The packet is stale when that job was aborted, or
when its tag is reserved (see Where requests meet), and a stale packet is
dropped.

The loader takes beats into a two-entry input buffer. Outside reset,
``llr_tready`` is high in a cycle exactly when fewer than two beats are in the
buffer at its start. A beat is in the buffer from
the cycle after the one in which it is taken up to the cycle in which it
leaves, both included. ``llr_tready`` depends on nothing else, so it is high
with an empty buffer whether or not a job is expected. A beat with ``sop`` set
is placed at once when its packet is stale, and otherwise only while an
expected job exists and a channel buffer side is free. Until then it waits at
the head of the buffer, so at most two beats of a packet that arrives before
its descriptor are taken and ``llr_tready`` then stays low. The packet is held
rather than lost. A held beat is judged again in every cycle. When it is
placed, the first rule that holds applies:

- a stale packet is dropped up to its ``llr_tlast`` and sets
  ``STATUS.UNKNOWN_PACKET`` in the cycle after the placement. When its tag is
  reserved, the drop ends that reservation. Otherwise the aborted job that the
  packet belongs to is marked as having had its stale packet.
- a tag equal to the expected job's tag loads that job
- a tag equal to a waiting job's tag fails the expected job, and every
  further job until the matching one, one job per cycle, while the beat is
  held. The placement is the loader's step for the expected job, and each job
  after it up to the matching one takes a step of its own in the cycles that
  follow, rejected and aborted jobs included. A job that the loader fails in
  its step completes INPUT_ERROR in the cycle after that step. The beat is
  placed into the matching job in the cycle after the step for the last job
  before it. If an abort of the matching job has its access cycle X in one
  of these steps, the jobs not stepped by cycle X are not failed, and the
  beat is dropped in cycle X + 1 as the stale packet of the matching job.
- a tag that matches no job drops the packet up to its ``llr_tlast`` and sets
  ``STATUS.UNKNOWN_PACKET`` in the cycle after the placement

A packet of the wrong length completes its job with INPUT_ERROR and frees the
side. That covers ``llr_tlast`` before the tail beat, ``llr_tlast`` missing on
the tail beat (the tail beat shows the error, and the rest is dropped up to
the next ``llr_tlast``), a tag change inside the packet (the rest is dropped
up to ``llr_tlast``), and a ``sop`` beat inside the packet, which is not
consumed and starts a new placement. A ``sop`` beat also ends any drop in
progress and starts a new placement. A beat without ``sop`` outside any packet
is accepted, placed in the cycle in which it reaches the head and dropped,
and ``STATUS.UNKNOWN_PACKET`` is set in the cycle after. A loaded job is
decoded only after its whole packet, tail included, has arrived.

The loader accepts one beat per cycle while it loads or drops.

Beats leave the input buffer in order. A beat taken in cycle N
(``llr_tvalid`` and ``llr_tready`` high) reaches the head of the buffer in
cycle N + 1, or in the cycle after the beat before it leaves if that is later.
While a packet loads or is dropped, the beat at the head is placed in the cycle
in which it reaches the head, and the load or drop ends with the placement of
its ``llr_tlast`` beat. A ``sop`` beat at the head is placed in the first
cycle, from the one in which it reaches the head, in which no load or drop is
in progress and, unless its packet is stale, the expected job exists and a
side is free. A packet that follows
another one without a gap is therefore placed in cycle N + 1. The conditions
change as follows:

- A descriptor pushed in access cycle P is the expected job from cycle P + 1.
- The loader is done with each job in one cycle, its step for that job. For a
  loaded or failed job this is the cycle in which its last beat or the beat
  that shows the error is placed. A job rejected at push is passed over, and a
  job aborted while queued is failed, each in a step of its own in which no
  beat is placed into a job. A stale packet can be dropped in that cycle. The
  aborted job completes ABORTED in the cycle after that step. The loader reaches a queued job in the cycle after its step for
  the job before it.
- A ``sop`` beat that cuts a packet or ends a drop is placed one cycle after it
  reaches the head at the earliest.
- A side is freed by the decoder, so the cycle of a beat that waits for a side
  is not given by any port.

A packet of the wrong length fails its job with INPUT_ERROR in the cycle after
the one in which the beat that shows the error is placed. The loader goes on
in the cycle of that placement as the error requires (the drop, the freed side
and the new placement of a ``sop`` beat), whatever status the job completes
with (see Where requests meet). The rest of a packet dropped after its input
error does not set ``STATUS.UNKNOWN_PACKET``.

Output stream
-------------

A decoded job sends ``ceil(K/64)`` beats. Bits at and past K in the last beat
are zero. ``hard_tuser`` carries ``sop`` on the first beat and the tag on every
beat, and ``hard_tlast`` marks the last beat. A receiver that sees ``sop``
while a packet is unfinished must discard the unfinished packet, which is what
happens after a reset of the engine in mid-output. Jobs that complete with any
status other than OK send nothing. Without backpressure the unit aims at one
beat per cycle.

Decoding, early stop and completion fields
------------------------------------------

A job runs at most ``2*(iter_m1 + 1)`` half-iterations. The decoder, the
early-stop rules and the reported counts are specified in the microarchitecture
notes, sections "Numerics", "Early stop and iteration count" and "CRC". The
completion of an OK job reports the number of halves executed, the stop reason
(1 limit, 2 CRC, 3 agreement) and whether the CRC of the output bits passed,
whatever the early-stop enables are. Jobs with any other status report zero
halves except an aborted job, which reports the halves it completed, and they
report CRC fail and stop reason 0.

Abort
-----

A write to ``ABORT`` with a tag acts on the oldest job with that tag whose
status is still open, so a job that was rejected, finished with INPUT_ERROR,
aborted or decided is not matched, even while its completion waits behind
older jobs. What the abort does depends on the state of that job:

- A queued job completes ABORTED in order, and its tag is reserved unless its
  stale packet was dropped first (see Where requests meet).
- A loading job has the rest of its packet dropped without setting
  ``STATUS.UNKNOWN_PACKET`` and completes ABORTED.
- A loaded job completes ABORTED without decoding, and its side is freed.
- A decoding job stops issuing reads, its in-flight data are discarded, and it
  completes ABORTED with the halves completed so far. The next job starts
  only when its pipeline is empty.

A half counts as completed once all of its extrinsic write-backs have been
performed, which includes a half whose last write-back is performed while the
abort takes effect. A last-half decision or an input error of a job in the
same cycle as the abort write wins, and the abort then looks for another job.
The cycle of an input error is the cycle in which the job completes
INPUT_ERROR (see Input stream).
An abort that matches no job does nothing else and sets
``STATUS.ABORT_NO_MATCH`` in its access cycle.

Reset
-----

``rst_n`` is asynchronous. The internal reset is asserted as soon as ``rst_n``
falls, without waiting for a clock edge, and it is released on the second
rising clock edge after ``rst_n`` rises. A fall of ``rst_n`` before that edge
starts the reset again. A low pulse of any length resets the engine, including
one shorter than a clock cycle with no rising edge inside it. The internal
reset clears every control register.

From the fall of ``rst_n`` until the release, ``apb_pready``, ``llr_tready``,
``hard_tvalid``, ``hard_tlast`` and ``irq`` are low and ``hard_tuser`` is zero,
so no port accepts or offers a transfer. ``hard_tdata`` is not reset and keeps
its value. An access in the first cycle after the release is served normally,
and its setup phase may fall in the last cycle of the reset. An access whose
access phase is under way when ``rst_n`` falls, or begins during the reset, is
held by the low ``apb_pready`` and completes in the first cycle after the
release. It is served there like any access of that cycle, with the address of
its setup phase, and sees every register at its reset value.

After reset the job slots, the input buffer, the completion FIFO and the
reserved tags are empty, and every register holds the value of the Reset
column under Registers. Jobs in flight are lost without a completion. A packet
cut by the reset is dropped from its next beat on, because the beats that
follow carry no ``sop``.

Registers
---------

Registers are 32 bits wide. Bits outside the fields given in the table are
reserved. They read as zero and writes to them are ignored, in every register
and every command, so a ``DESC_PUSH`` with bit 11 or bits 31:15 set pushes the
same descriptor as one with them clear.

Writes honour ``apb_pstrb`` per byte on the staging and enable registers and
on ``STATUS``, so a ``STATUS`` write clears the sticky bits written as 1 only
when ``apb_pstrb[0]`` is set. A write to ``DESC_PUSH``, ``ABORT`` or
``STAT_CLEAR`` takes effect only with all four strobes set. ``apb_pslverr`` is
returned, with no side effect, for an access to an unmapped address, a write
to a read-only register, a command write with partial strobes, a push with all
four strobes while all 16 slots are taken (which also sets
``STATUS.SLOT_FULL`` in its access cycle) and a read of ``COMPLETION`` while
the FIFO is empty (which also sets ``STATUS.COMP_EMPTY`` in its access cycle).
Reads of write-only registers return zero.

``apb_prdata`` is zero in every cycle except the access cycle of a read that
returns no error, in which it carries the register. ``apb_pslverr`` is low in
every cycle except the access cycle of an access that returns an error. A write
and a read that returns ``apb_pslverr`` therefore see ``apb_prdata`` at zero.
While the internal reset is asserted, both signals carry no meaning during an
access phase, because ``apb_pready`` is low.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x48544443``
     - Identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - Build constant, ``0x10062010`` in the default build
     - [4:0] NUM_SISO, [15:8] WINDOW_LEN, [19:16] LLR_WIDTH, [28:24] slots (16)
   * - 0x008
     - ``STATUS``
     - RW1C
     - 0
     - [0] SLOT_FULL, [1] COMP_EMPTY, [2] UNKNOWN_PACKET, [3] ABORT_NO_MATCH
       (sticky), [8] COMP_AVAILABLE (read-only level, FIFO not empty)
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [3:0] and [8], enables for the ``STATUS`` bits at the same positions
   * - 0x010
     - ``DESC_K``
     - RW
     - 0
     - [12:0] K
   * - 0x014
     - ``DESC_F``
     - RW
     - 0
     - [12:0] f1, [28:16] f2
   * - 0x018
     - ``DESC_CRC``
     - RW
     - 0
     - [23:0] CRC polynomial without the ``x^24`` term
   * - 0x01C
     - ``DESC_PUSH``
     - WO
     - None
     - [7:0] tag, [10:8] iterations minus one, [12] CRC stop enable,
       [13] agreement stop enable, [14] scaling off. The write pushes a
       descriptor built from this value and the staging registers.
   * - 0x020
     - ``LEVEL``
     - RO
     - 0
     - [4:0] slots in use, [12:8] completions in the FIFO
   * - 0x024
     - ``COMPLETION``
     - RO
     - Empty
     - The read pops the oldest completion: [7:0] tag, [9:8] status,
       [14:10] halves, [15] CRC pass, [17:16] stop reason
   * - 0x028
     - ``ABORT``
     - WO
     - None
     - [7:0] tag
   * - 0x040
     - ``STAT_JOBS_OK``
     - RO
     - 0
     - Completions with status OK
   * - 0x044
     - ``STAT_JOBS_REJECTED``
     - RO
     - 0
     - Completions with status REJECTED
   * - 0x048
     - ``STAT_JOBS_ABORTED``
     - RO
     - 0
     - Completions with status ABORTED
   * - 0x04C
     - ``STAT_JOBS_INPUT_ERROR``
     - RO
     - 0
     - Completions with status INPUT_ERROR
   * - 0x050
     - ``STAT_CRC_PASS``
     - RO
     - 0
     - OK completions with CRC pass
   * - 0x054
     - ``STAT_HALVES``
     - RO
     - 0
     - Half-iterations executed
   * - 0x058
     - ``STAT_SISO_BUSY``
     - RO
     - 0
     - Cycles in which a SISO recursion holds a valid step
   * - 0x05C
     - ``STAT_CYCLES``
     - RO
     - 0
     - Cycles since reset or clear
   * - 0x060
     - ``STAT_CLEAR``
     - WO
     - None
     - [0] clears every statistics counter

A read returns the register as it stands at the start of its access cycle,
so it shows the events of every earlier cycle and none of its own. An event of
cycle C, such as a sticky bit set in an access cycle, is shown from cycle
C + 1. ``irq`` follows ``STATUS`` and ``IRQ_ENABLE`` in the same way.

Statistics counters wrap at 2^32. Job counters count in the cycle in which the
completion enters the FIFO. A completion that enters in cycle C is therefore
shown by ``LEVEL``, ``STATUS.COMP_AVAILABLE`` and, with its enable set, by
``irq`` from cycle C + 1.

``STAT_HALVES`` counts the halves that completions report in their halves
field, each once, and no others. A half is counted after it ends and before
the completion of its job enters the FIFO, in a cycle that no port shows. A
half cut by an abort is therefore counted only when it counts as completed
(see Abort).

``STAT_CYCLES`` counts every cycle from the first cycle after the release of
the internal reset, in which a read returns zero. After a ``STAT_CLEAR`` write
in access cycle C, a read in access cycle X returns X - C - 1.

The register header ``include/htd_regs.h`` carries the same offsets and
fields.

Where requests meet
-------------------

- When an abort write and the last-half decision of the same job fall in one
  cycle, the decision wins.
- When an abort write and the input error of the same job fall in one cycle,
  the input error wins.
- An abort write whose access cycle is the cycle of the placement that shows
  an input error of the job (one cycle before the input error) completes the
  job ABORTED in the cycle in which it would have completed INPUT_ERROR, the
  cycle after the access cycle. This holds for every kind of input error.
  When the job had placed no beat, because the beat of that placement
  belonged to a later job, its tag is reserved from that cycle, as for a
  queued job aborted a cycle earlier. A beat placed into the job in that
  cycle counts, so a one-beat packet never reserves its tag. In both cases
  the loader drops, frees and places exactly as it does for the input error.
- A completion pop and a new completion in one cycle both take effect.
- A push in the cycle in which a slot is freed sees the slots as they were at
  the start of the cycle.
- When a CRC stop and an agreement stop hold after the same half, the stop
  reason is CRC.
- When a ``STAT_CLEAR`` write and a counted event fall in one cycle, every
  counter reads zero after the clear, so that event is not counted. For a job
  counter the event is the entry of the completion into the FIFO.
- When a packet beat and an abort of the same job fall in one cycle, the beat
  is part of the loading job, which then completes ABORTED.
- When a ``sop`` beat inside the packet of a loading job reaches the head of
  the input buffer in cycle H (see Input stream), the cut is placed in cycle H
  and is the job's input error in cycle H + 1. Without a beat waiting ahead of
  it, a ``sop`` beat taken in cycle N reaches the head in cycle N + 1. An
  abort write of that job whose access cycle is H + 1 meets that input error,
  which wins. The job completes INPUT_ERROR, and the abort acts on the oldest
  other open job with the tag or sets ``STATUS.ABORT_NO_MATCH``. An abort
  write whose access cycle is H or earlier completes the job ABORTED. Neither
  case sets
  ``STATUS.UNKNOWN_PACKET``, and in both the ``sop`` beat is not consumed by
  the cut job but is placed again from cycle H + 1, the cycle in which the cut
  job completes.
- A reservation and the end of the reservation of another tag in one cycle
  both take effect.
- When a reservation and the end of the reservation of the same tag fall in
  one cycle, the tag stays reserved. A reservation and the end of every
  reservation never fall in one cycle, because they follow from different
  steps of the loader.
- When a sticky ``STATUS`` bit is set in the cycle of a ``STATUS`` write that
  clears it, the bit stays set, so the event is not lost.
- A push in the cycle in which its tag becomes reserved sees it reserved. A
  push in the cycle in which the reservation of its tag ends still sees it
  reserved.
- A loaded job whose abort write has its access cycle in the cycle before
  the job's start may still start. It is then flushed in the cycle after its
  start, before any extrinsic write-back, and completes ABORTED with zero
  halves, as a loaded job aborted earlier does. No port shows the difference.

A job aborted while queued has not started loading, but its packet is still
sent. We drop that stale packet, so that it cannot load into a later job with
the same tag and never waits at the head for a job. Until the loader's step
for the aborted job, the job itself claims the packet (see Input stream). At
that step the tag is reserved, unless the stale packet was dropped before or
is dropped in the same cycle. The job completes ABORTED in the cycle after the
step, and the tag is reserved from that cycle, so before firmware can read the
completion. From then on a push with the tag is rejected, and a ``sop`` beat
with the tag starts a stale packet. Each reservation ends on its own, in one
of two ways:

- a ``sop`` beat with its tag is placed, and its packet is dropped as stale.
  This ends the reservation of that tag only, in the cycle that sets
  ``STATUS.UNKNOWN_PACKET`` (the cycle after the placement).
- the first beat of a packet is placed into the expected job, which ends
  every reservation in the cycle after the placement, because all of them
  belong to older jobs, whose packets come first. This holds also for a packet
  of one beat, whose job completes INPUT_ERROR.

A push sees the end of a reservation from the cycle after the one in which it
ends. When two queued jobs with different tags are aborted, the drop of one
stale packet leaves the other tag reserved until its own stale packet is
dropped or a later job's packet starts loading. The engine cannot tell a stale
packet from a later packet with the same tag. If the upstream block does not
send the packet of an aborted job, the next packet with that tag is dropped in
its place, and when none comes the tag stays reserved until a later job's
packet starts loading.

Observation points
------------------

Verification may observe the write-back request at the input of the extrinsic
memory (``u_ext_mem.perm_ext_wr``, type ``ext_write_t``), which is performed
unless ``u_ext_mem.ctrl_dp_flush`` is high in the same cycle, together with the
job and half configuration broadcasts (``u_iter_ctrl.ctrl_job_cfg``,
``u_iter_ctrl.ctrl_half_cfg``, ``u_iter_ctrl.ctrl_half_start``). Entry ``b`` of
``data_even`` at ``row_even`` belongs to natural position ``b*M + 2*row_even``,
and entry ``b`` of ``data_odd`` at ``row_odd`` to ``b*M + 2*row_odd + 1``.
