Verification
============

The turbo decoder is checked against the bit-exact C++ reference model in
``dv/model`` at two levels. Unit testbenches under ``dv/units`` drive single
units, and the top-level testbench in ``dv/tb`` drives the ports of
``htd_turbo_decoder`` from C++ with the assertion checkers of ``rtl/checkers``
bound in. We measure line and branch coverage of the RTL and a set of cover
points on the top-level test list, which ``make -C dv/tb test`` runs.

Top-level testbench
-------------------

Every test builds its jobs with the model and then checks the engine against
it. These checks apply to every test:

- each completion matches the model in tag, status, half count, stop reason
  and CRC result, in submission order
- each hard-decision packet has the right tag, length and zero padding, and
  its bits match the model
- every extrinsic write-back (``u_ext_mem.perm_ext_wr``) of every half matches
  the model, and each position is written once per half
- ``ctrl_job_cfg`` and ``ctrl_half_cfg`` change only with their start strobes
  and hold the expected values
- the ports are quiet during reset, and an output beat is held stable while
  ``hard_tready`` is low
- every job completes and ``LEVEL`` reads zero at the end
- every ``STAT_SISO_BUSY`` read lies within the testbench's own count of SISO
  busy cycles over the same window (see below)

A test runs with ``+seed=1`` unless the list gives a seed. The list is
``dv/tb/tests.txt``. A test prints its first 25 errors, or as many as
``+max_errors`` allows.

Every run, top-level or unit, starts from random initial state
(``+verilator+rand+reset+2``) with a seed derived from the test name and its
``+seed``, which the runner prints, and ``rst_n`` falls from high at time zero
before the first rising clock edge. The two reset synchronizer stages start
released, because Verilator clears a flop only on an edge of its reset, so the
internal reset falls with ``rst_n``.

Placement cycles
~~~~~~~~~~~~~~~~

The race tests take the cycle in which each input beat is placed from the
cycles in which the beats are taken, by the rules of the input stream. A
beat reaches the head of the input buffer in the cycle after it is taken, or
in the cycle after the beat ahead of it leaves, and while a packet loads or
is dropped it is placed there. A ``sop`` beat is placed on reaching the head
when no load or drop is in progress and, unless its packet is stale, the
expected job exists and a side is free. It is placed one cycle later when it
cuts a packet or ends a drop. The tests plan their aborts and pushes from a
beat taken early in a load, assuming one beat per cycle from there, and report
an error when the measured placement differs from the plan.

SISO busy count
~~~~~~~~~~~~~~~

A monitor bound to ``htd_perm_net`` reports the issued steps (``agu_issue``),
the SISO inputs (``perm_siso_rd``) and outputs (``siso_out``) and
``ctrl_dp_flush``. Every input must follow an issued step, and every half must
end with as many outputs as inputs.

The forward recursion takes one step per cycle as its inputs arrive, and the
backward recursion of a window starts once the window is complete, so the busy
cycles of a half form one run. The run starts at or after the half's first
SISO input and ends at or before its last SISO output. It holds at least the
half's steps plus the steps of its last window, whose backward pass can only
follow the last forward step. The specification does not fix the SISO
pipeline, so the testbench bounds the count instead of predicting it:

- the lower bound adds, per half, the run's minimum length less the cycles of
  the half outside the window
- the upper bound adds the cycles from the first input to the last output of
  each half that fall inside the window

A window starts at reset release or at a ``STAT_CLEAR`` write and ends at the
``STAT_SISO_BUSY`` read. Its edges are taken two cycles wide to each side,
because the cycle in which the clear and the read act is not specified to the
cycle. A flushed half counts only towards the upper bound. At K=6144 in the
default build (``uc1_throughput`` in ``make test-long``) the two bounds are 14
cycles apart per half, which is the tolerance of the check.

Idle SISO array while a job waits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``siso_idle_*`` tests count the cycles in which the SISO array is idle
while a loaded job waits to start. The array is idle outside the runs of the
busy count above, from the last SISO output of one half to the first SISO
input of the next. A job is loaded from the second cycle after its tail beat
is taken, and its waiting cycles are counted from its load or from the last
SISO output of the job ahead, whichever is later. Idle cycles in which the
next job still loads are reported apart.

We bound the start of every job from the schedule of the microarchitecture
notes. A job starts as a half does, so its first SISO input follows the last
of these events by at most the half latency, which is the largest delay from a
decision to the next half's first SISO input within a job of the same run:

- the decision of the job ahead, one cycle after its last write-back
- 64 cycles after the take, which covers the CRC setup of at most 41
  one-cycle multiplications and the hand-over around it. The take is the
  later of the job's load and the start of the job ahead.
- the cycle after the finish of the job two places ahead, which holds the
  hard-decision buffer that the job gets. Its finish is two cycles after its
  last beat when it reports an odd number of halves. With an even number the
  second pass hides it, and the cycle of the completion read is used instead.

The tests print each wait longer than a job switch with its cause, and the
total by cause. The length of a buffer wait follows from the output and the
second pass of the job that holds the buffer, which the notes do not time, so
only these start bounds are asserted.

Test list
---------

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``reg_id_config``
     - ``ID``, ``CONFIG`` and reset values, zero reads of write-only
       registers, unaligned addresses
   * - ``reg_strobes``
     - Byte strobes on the staging and enable registers
   * - ``reg_pslverr``
     - Error responses for unmapped addresses, read-only writes, partial
       command strobes and an empty ``COMPLETION`` pop, with no side effect
   * - ``reg_level_full``
     - ``LEVEL`` while 16 slots fill, ``SLOT_FULL``, a full completion FIFO
       and completions waiting in their slots
   * - ``reg_status_w1c``
     - Every sticky ``STATUS`` bit set and cleared one at a time, and
       ``COMP_AVAILABLE`` ignoring writes
   * - ``reg_status_clear_at_set``
     - A one-beat packet for no waiting job sets ``UNKNOWN_PACKET`` in U, the
       cycle after its placement. A ``STATUS`` read swept from U - 3 to
       U + 3 shows the bit from U + 1. A ``STATUS`` write clearing the bit,
       swept over the same cycles, leaves it set up to a write in U.
   * - ``reg_status_strobes``
     - A ``STATUS`` write with each of the 16 strobe patterns, all four
       sticky bits set before it and all or some of them written as 1. The
       bits written as 1 clear only with ``apb_pstrb[0]``, no write returns
       ``pslverr``, and ``irq`` follows with every sticky bit enabled.
   * - ``reg_irq``
     - ``irq`` for each ``STATUS`` cause, masked and enabled
   * - ``reg_stats``
     - Every statistics counter against the testbench count, and
       ``STAT_CLEAR``
   * - ``reg_stats_on_entry``
     - Job counters count when a completion enters the FIFO, before it is
       read, and ``apb_pready`` stays high outside reset
   * - ``reg_fifo_full_decoded``
     - Sixteen jobs, decoded, rejected and with an input error, finish behind
       a full completion FIFO. ``LEVEL`` shows 16 slots and 16 completions, a
       further push fails, and aborts of their tags set ``ABORT_NO_MATCH``.
       Each pop moves one completion into the FIFO, and only then do the job
       counters and ``STAT_CRC_PASS`` count it. A job that reports an even
       number of halves moves in only after its CRC second pass, which at
       S=4 can end after the drain reaches it, so its entry is awaited for
       up to a job's cycle bound.
   * - ``push_at_free_read``
     - A push in every cycle from four before to three after the cycle in
       which the head completion enters the FIFO and frees its slot. The
       head job's only output beat is held and then released, so the entry
       falls three cycles after the beat. The jobs behind it have finished,
       or the youngest decodes, so the freed slot is the next one the loader
       and the controller read. With 16 slots taken the push is refused with
       ``pslverr`` and ``SLOT_FULL`` up to the entry cycle and accepted from
       the next. With 15 taken every push is accepted. The pushed job decodes
       exactly.
   * - ``comp_full_at_take``
     - Sixteen completions fill the FIFO and a decoded job waits in its slot.
       A single pop is swept from three cycles before the tail beat of a job
       loaded behind a decoding one to 40 cycles after the decision ahead,
       and on an idle engine to 40 cycles after the job's start. ``LEVEL``
       read two cycles after the pop shows 16 completions and one slot
       fewer, and every completion is then read in order.
   * - ``reg_readonly_writes``
     - Writes of all ones and all zeros to every read-only register, with
       every readable register read before and after each write. The
       statistics are non-zero from jobs of every status, and a completion
       waits in the FIFO behind a queued job.
   * - ``stat_clear_at_completion``
     - A ``STAT_CLEAR`` write swept from three cycles before to two cycles
       after the cycle in which a decoded job's completion enters the FIFO,
       for a job of one half and one of two halves, from reset with the same
       job every time
   * - ``stat_cycles_clear``
     - ``STAT_CLEAR`` writes of 0x0, 0x2 and 0xFFFFFFFE change no counter.
       After a write of 0x1 or 0xFFFFFFFF in access cycle C every counter
       reads zero, and a ``STAT_CYCLES`` read in access cycle X returns
       exactly X - C - 1.
   * - ``irq_status_cycles``
     - ``irq`` checked in every cycle around each ``STATUS`` event and each
       write to ``STATUS`` or ``IRQ_ENABLE``. An empty pop, an abort of no
       job and a push to full slots raise it from the cycle after their
       access cycle, a stray beat taken in N from N + 3, and a REJECTED push
       in P from P + 2. A clear, a change of the enables and the pop of the
       last completion act from the cycle after their access cycle, and
       enables at positions of no ``STATUS`` bit keep ``irq`` low.
   * - ``comp_entry_per_cycle``
     - A one-half job's only beat is held while seven finished jobs of every
       other status wait behind it. The head enters the FIFO in E, three
       cycles after the beat, and each later job one cycle after the one
       ahead. ``LEVEL`` read in one cycle from E - 2 to E + 9 per trial, a
       job counter read after it and ``LEVEL`` after a pop that falls in the
       cycle of another entry match that order exactly.
   * - ``reg_unaligned_access``
     - Every register read at its three unaligned addresses, writes to the
       staging and enable registers, ``STATUS``, ``ABORT``, ``STAT_CLEAR``
       and ``DESC_PUSH`` at unaligned addresses, and a pop at 0x027. The
       job pushed at 0x01D decodes exactly, and error accesses keep their
       ``pslverr``.
   * - ``reg_reserved_bits``
     - Every readable register is read in all 32 bits, the staging and enable
       registers after writes of all ones, of their reserved bits alone and of
       random data. Staging, push and abort words carry random reserved bits,
       always with bit 13 of K, f1 and f2 and bits 11 and 15 of the push set,
       and each job must complete as its clean descriptor does in the model.
       Sixteen such jobs fill the slots and the FIFO. Every ``COMPLETION``
       word is compared in all 32 bits, for every status, and a ``STATUS``
       write of reserved bits alone clears nothing.
   * - ``apb_data_every_cycle``
     - A random mix of 4000 accesses runs beside decoded, rejected, aborted
       and failed jobs, stray beats, back-pressure on both streams, a push to
       full slots and two resets. In every cycle ``apb_prdata`` must be zero
       outside the access cycle of a read without ``pslverr``, and
       ``apb_pslverr`` low outside the access cycle of an erroring access,
       also in reset. Each access gets the ``pslverr`` of its kind, and reads
       of the constant, staging and enable registers return their value with
       the reserved bits zero.
   * - ``stat_halves_reported``
     - Eight rounds, each started with a clear on an idle engine, of decoded
       jobs, jobs aborted in the middle of a half or at its last write-backs,
       and rejected, failed and queued-aborted jobs, with the completions left
       in the FIFO. Each ``STAT_HALVES`` read must lie between the halves
       reported by the completions that a ``LEVEL`` read just before it found
       in the FIFO and the halves whose last write-back came before it. Once
       every job has entered, the read must equal the sum of the reported
       halves, so a half cut by an abort is never counted.

Decoding
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``smoke``
     - One K=40 and one K=6144 job
   * - ``uc1_throughput``
     - Twelve K=6144 jobs back to back. In the default build the completion
       spacing is at most 2900 cycles, the SISO busy ratio at least 0.85, the
       period from one half start to the next at most 232 cycles and the gap
       between halves at most 39 cycles. The ratio is taken from the
       testbench's lower bound of the busy count.
   * - ``uc2_bitexact``
     - K=1024 and K=6144 around the waterfall with early stop on and off
   * - ``inv_own_input``
     - The half-0 extrinsic of a position does not depend on its own
       systematic LLR
   * - ``inv_one_iteration``
     - Noiseless blocks stop after one half by CRC and after two by agreement
   * - ``inv_llr_doubling``
     - Doubled LLRs give doubled extrinsics when nothing saturates and scaling
       is off
   * - ``corner_k40_p1``
     - K=40 and K=48 decode with P=1
   * - ``corner_all_zero``
     - All-zero input decodes to zeros with each stop rule
   * - ``corner_tail_saturated``
     - Tail LLRs at the largest and most negative codes
   * - ``corner_p_change``
     - P changes from job to job
   * - ``corner_k544``
     - Segments whose last window holds only one or two radix-4 steps
   * - ``bound_two_step_window``
     - The generated worst case of the build's ``(S, W)`` from
       ``dv/tests/cases``, a block whose segments end in a window of one
       radix-4 step, six iterations with early stop off. The model must reach
       the boundary and backward spreads that the case records.
   * - ``acq_short_windows``
     - Every K of the build whose segments end in a window of one to four
       radix-4 steps (``M mod W`` of 2 to 8), with noisy input and three or
       four iterations at the limit
   * - ``acq_p_sweep``
     - One stream of 24 jobs in which P changes between every two
       neighbours, first the smallest and largest K of every P, K=40 and K=48
       at P=1, and one window per lane, then random sizes. Back-to-back
       neighbours must change P in both directions.
   * - ``p_change_back_to_back``
     - K=6144 and K=40 alternate in one packet stream without a gap, then the
       smallest and largest K of each P follow each other so that every
       ordered pair of P values meets, with early stop off and on. P follows
       the rule of the microarchitecture notes, kept in the test apart from
       the model. With early stop off, every change of P is taken while the
       job ahead decodes.
   * - ``siso_idle_p_change``
     - The stream of ``p_change_back_to_back`` at the same seed, with the
       start of every job within the bounds of "Idle SISO array while a job
       waits" and the idle cycles printed by cause
   * - ``siso_idle_short_after_long``
     - One K=6144 job and then 20 K=40 jobs in one packet stream, early stop
       on, with the same bounds. When the first K=40 job runs one half, the
       next one waits for the buffer of the long job. With
       ``+long_iter_m1=0`` the long job ends on an interleaved half, so its
       second pass holds the buffer.
   * - ``corner_noiseless_6iter``
     - Six iterations on noiseless input
   * - ``pair_long_short``
     - A short job with agreement stop right after a long one
   * - ``pair_crc_polys``
     - Both CRC polynomials, jobs that end on an interleaved half, and data
       protected by the other polynomial
   * - ``corner_most_negative``
     - The code ``-2^(LW-1)`` in the systematic and parity planes

Early stop
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``stop_crc``
     - CRC stop happens and is reported on a natural half with CRC pass
   * - ``stop_agree``
     - Agreement stop happens after at least two halves
   * - ``stop_both``
     - Both rules enabled at three signal-to-noise ratios
   * - ``stop_crc_fail``
     - No CRC stop on data without a valid CRC
   * - ``stop_no_bubble``
     - The gap between jobs is at most the gap between halves plus 8 cycles
   * - ``stop_same_half``
     - CRC and agreement true after the same half report the CRC stop
   * - ``stop_crc_custom_poly``
     - Four random polynomials other than CRC24A and CRC24B on random data,
       with blocks that pass their polynomial, blocks that fail it, blocks
       that end at the limit on an interleaved half and blocks built for
       another polynomial

Mixed traffic and robustness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``mixed_random``
     - Forty random jobs with rejected descriptors, random K, iterations, stop
       rules, scaling and polynomial, input gaps and output backpressure
   * - ``mixed_rejected``
     - Each validation rule, rejected pushes in a row, and a legal pair that
       is not a permutation
   * - ``mixed_rejected_sweep``
     - Every 13-bit K outside the LTE set, and for every legal K an f1 or f2
       at or above K, an even f1 and an odd f2. Legal pairs ``(K-1, K-2)``
       at the edge sizes of each step are accepted, and decoded jobs between
       the rejected pushes decode exactly.
   * - ``mixed_iterations``
     - Every iteration count from 1 to 8 at the limit and with early stop
   * - ``robust_backpressure``
     - Heavy input gaps and output backpressure
   * - ``output_beat_stall``
     - One beat refused for 400 to 6000 cycles (the last, the first and a
       middle one), also while the next job waits for output. ``LEVEL`` is
       read throughout and never shows more completions than packets
       received, and each completion is read only after its last beat.
   * - ``mixed_all_sizes``
     - Every one of the 188 sizes with every P of the build
   * - ``input_full_rate``
     - One beat per cycle while a packet loads and while one is dropped
   * - ``tag_duplicate``
     - Two live jobs with one tag, packets and aborts act on the older
   * - ``soak_random``
     - A hundred random jobs from one seed with random descriptors, stream
       gaps and back-pressure, register reads and clears, interrupts and
       aborts at every stage of a job, with the sticky bits, ``LEVEL``, the
       job counters and ``STAT_HALVES`` checked on every read and a stall
       watchdog

Abort and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``abort_queued``
     - Abort of a queued job
   * - ``abort_loading``
     - Abort while the packet loads. The rest of the packet is dropped
       without ``UNKNOWN_PACKET``, and the later jobs decode exactly.
   * - ``abort_loading_stream``
     - Abort at seven points of a packet that streams without gaps, each
       after the third beat is taken, so the job is loading or loaded.
       ``UNKNOWN_PACKET`` stays clear after every abort.
   * - ``abort_loaded``
     - Abort of a loaded job waiting to decode
   * - ``abort_decoding``
     - Abort in the middle of half 3, reported with three halves
   * - ``abort_half_boundary``
     - Abort written as half 1 ends, reported with two halves
   * - ``abort_output``
     - Abort after the last-half decision sets ``ABORT_NO_MATCH``
   * - ``abort_no_match``
     - Abort of an unknown tag sets ``ABORT_NO_MATCH``
   * - ``abort_at_decision``
     - Abort written from two cycles before to four cycles after the last-half
       decision, which falls one cycle after the last write-back. The job
       completes ABORTED up to the cycle before the decision, and from the
       decision cycle on it completes OK with ``ABORT_NO_MATCH``.
   * - ``abort_at_decision_same_tag``
     - The same with a second job of the tag, which completes ABORTED from the
       decision cycle on, with ``ABORT_NO_MATCH`` clear throughout
   * - ``abort_at_last_write``
     - Abort written one cycle before and in the cycle of the last
       write-back of a K=40 job's final half, so it reaches the controller in
       the cycle of the write-back or one cycle later. Each write must land
       in its cycle, and the job completes ABORTED with both halves counted.
   * - ``abort_at_input_error``
     - Abort written from two cycles before to four cycles after the cycle N
       that takes a later job's ``sop`` beat, with one and with two queued
       jobs skipped, aimed at the last of them. The beat is placed in N + 1,
       which fails the first skipped job in N + 2 and the second in N + 3.
       An abort before its job's input error completes it ABORTED, and from
       that cycle on the job completes INPUT_ERROR with ``ABORT_NO_MATCH``.
       ``irq`` rises two cycles after the first skipped job finishes. A
       single job taken by the abort finishes two cycles after the write, or
       in N + 2 for a write in the placement cycle.
   * - ``abort_at_sop_cut``
     - Abort written from three cycles before to three cycles after the
       cycle N that takes the ``sop`` beat cutting a loading packet, with and
       without a later job of the same tag. The cut is placed in N + 1 and
       is the input error in N + 2. The job completes ABORTED up to a write
       in N + 1. From N + 2 on it completes INPUT_ERROR, and the abort sets
       ``ABORT_NO_MATCH`` or aborts the later job, whose stale packet is
       dropped with ``UNKNOWN_PACKET``. The new packet loads its job.
   * - ``abort_sweep_input_error``
     - Abort of a loading K=512 job swept from five cycles before to five
       after the placement D of the beat that shows its input error, for an
       early ``llr_tlast``, a tail beat without ``llr_tlast``, a tag change
       and a ``sop`` beat inside the packet, alone and with a queued twin of
       the same tag. Up to D the job completes ABORTED, in the cycle two
       after the write or in D + 1 for a write in D. From D + 1 it completes
       INPUT_ERROR in D + 1, and the abort sets ``ABORT_NO_MATCH`` or aborts
       the twin. With the twin, a push of the tag lands three cycles after
       the next job's last beat is placed, and it is rejected exactly when
       the twin was aborted. With no twin, a push two cycles after the later
       of D and the write is accepted. ``UNKNOWN_PACKET`` is set only by the twin's stale
       packet and by the packet of a rejected push. The finish is checked on
       ``irq`` and the next jobs decode exactly.
   * - ``abort_sweep_later_tag``
     - A later job's packet passes over two or three queued jobs, and an
       abort of each of them in turn is swept from five cycles before to
       five after the placement that shows its input error. With the ``sop``
       beat placed in D, job j fails in D + 1 + j and the beat is placed
       into the later job in D + n. An abort up to D + j completes job j
       ABORTED and reserves its tag until the cycle after that placement.
       The first job aborted before D - 1 finishes two cycles after the
       write and is not passed over, so the rest comes a cycle earlier. A
       push of the tag one or two cycles after the placement is rejected
       only in the first of them and only when the job was aborted.
   * - ``later_tag_with_rejected``
     - A tag is reserved by a queued abort, and a later job's ``sop`` beat is
       placed in D while the expected job J1, a job J2 rejected at push or
       aborted while queued, and the matching job J3 wait. J1 completes
       INPUT_ERROR in D + 1, checked on ``irq``, J2 takes its own step in
       D + 1 and the beat goes into J3 in D + 2, so every reservation ends in
       D + 3. A push of the older tag swept from D - 2 to D + 6 is rejected
       up to D + 3. A push of the aborted J2's tag over the same cycles is
       rejected in D + 2 and D + 3, because J2 completes in D + 2. An abort
       of J3 is swept from D - 2 to D + 4. Written before D, it makes the
       packet J3's stale packet, which is dropped in D with
       ``UNKNOWN_PACKET`` while J1 keeps waiting. Written in D or D + 1, it
       stops the skip, and the held beat is dropped in the cycle after the
       write. Written from D + 2 on, it meets the beat placed into J3, which
       completes ABORTED as a loading job. The take of the third beat shows
       when the ``sop`` beat left the head. J3's tag is never reserved, J3
       and the later jobs decode exactly, and every tag is accepted again
       after the trial.
   * - ``sop_cut_abort_next``
     - The ``sop`` beat of the next job J2 cuts the packet of loading J1 and
       reaches the head in H, and J1 completes INPUT_ERROR in H + 1, checked
       on ``irq``. An abort of J2 is swept from H - 3 to H + 4. Up to H, the
       beat placed in H + 1, the loader's step for J2, is J2's stale packet.
       It is dropped with ``UNKNOWN_PACKET``, and J2 completes ABORTED in
       H + 2 without a reservation, so a push of J2's tag from H + 2 to
       H + 4 is accepted. From H + 1 on the beat is part of loading J2, which
       completes ABORTED two cycles after the write without
       ``UNKNOWN_PACKET`` or a reservation. J3 decodes exactly, and J2's tag
       is accepted after the trial.
   * - ``abort_closed_job``
     - Aborts of a rejected job and second aborts of an aborted job, while
       their completions wait behind an older job. Each sets
       ``ABORT_NO_MATCH``, or takes a later open job of the tag, and the
       completions and job counters are unchanged.
   * - ``abort_next_at_take``
     - Abort of a job loaded behind a decoding one, swept over every cycle
       from three before its tail beat to 40 after the decision ahead, in
       both orders of K=40 and K=1024, and on an idle engine to 40 cycles
       after the job's start. Every abort follows the third beat of the
       job's packet, so the job is loading or later. The job completes
       ABORTED without ``ABORT_NO_MATCH`` or ``UNKNOWN_PACKET``, and the jobs
       before and after it decode exactly.
   * - ``acq_abort_flush``
     - Aborts in every cycle of half 2 and around the end of half 3 of a job
       whose lanes hold two full windows and a last window of one to three
       radix-4 steps (K=1056 in the default build). Each victim is followed
       by a job of the same K and a random job, which decode exactly.
   * - ``tag_reuse_after_abort``
     - Tag reservation after a queued abort, cleared both ways
   * - ``tag_reserve_stale_sweep``
     - A job aborted while queued behind a loading K=512 job is completed by
       the loader in S, two cycles after the last beat ahead is placed. Its
       stale packet follows with no gap, and is then dropped in the loader's
       step for the job, which reserves nothing. With a gap of 12 cycles the
       tag is reserved from S to the cycle after the stale ``sop`` beat is
       placed. A push of the tag is swept from five cycles before S to five
       after the end of the reservation and is rejected exactly while the
       tag is reserved. The stale packet is dropped with ``UNKNOWN_PACKET``
       even when an accepted push of the tag waits, and every pushed job
       decodes its own packet.
   * - ``tag_reserve_one_beat``
     - Two tags reserved by queued aborts, then a one-beat packet for the
       expected job, placed in D. The job completes INPUT_ERROR in D + 1,
       checked on ``irq``. A push of either tag swept from D - 5 to D + 6 is
       rejected up to D + 1 and accepted from D + 2, and the other tag is
       accepted afterwards. With an abort of the expected job in D, the job
       completes ABORTED in D + 1 without ``ABORT_NO_MATCH``, and a push of
       its own tag in D + 2 or D + 3 is accepted, because the beat was placed
       into it.
   * - ``tag_reuse_two_aborts``
     - Two queued jobs with different tags aborted and both tags reused, with
       both stale packets first, with each stale packet followed by the new
       job of its tag in both tag orders, and with the new packets first after
       a later job's packet. A tag stays reserved until its own stale packet
       is dropped, and no stale packet is placed.
   * - ``stale_after_abort``
     - A tag reserved by a queued abort with no other job in the engine. Its
       stale packet, sent after the completion is read, is placed in D with
       no expected job and dropped, and ``UNKNOWN_PACKET`` is set in D + 1.
       A push of the tag in D + 1 is rejected, one in D + 3 is accepted and
       decodes its own packet, and every beat is taken one per cycle.
   * - ``stale_ahead_of_older``
     - Queued jobs X and Y with Y aborted, and Y's stale packet sent ahead of
       X's. The stale packet is dropped at once and X loads right after it.
       Y completes ABORTED after X's step without a reservation, so a push of
       Y's tag in the cycle of that completion is accepted.
   * - ``stale_arrival_sweep``
     - The expected job is aborted in A, its tag is pushed in A + 2, and its
       packet reaches the head in H, from A - 3 to A + 8, ahead of the new
       job's packet. Up to H = A the packet loads the aborted job. In A + 1
       it is dropped in the loader's step for the job, which reserves
       nothing, so the push is accepted. From A + 2 on the push is rejected,
       the packet is dropped as stale and a push in H + 2 is accepted. A
       dropped packet sets ``UNKNOWN_PACKET`` in H + 1, and the new job
       decodes its own packet.
   * - ``stale_drop_push_sweep``
     - A reserved tag whose stale packet is placed in D with no job in the
       engine. A push of the tag swept from D - 3 to D + 3 is rejected up to
       D + 1 and accepted from D + 2, and the input is never held.
   * - ``stale_held_skip``
     - J3's ``sop`` beat is placed in D and passes over J1 and J2, and an
       abort of J3 is swept from D - 2 to D + 3. Written before D, it makes
       the beat J3's stale packet, dropped in D while J1 and J2 keep waiting.
       Written in D or D + 1, it stops the skip, so only the jobs stepped by
       then fail, and the beat is dropped in the cycle after the write.
       Written later, it aborts J3 while loading. The beat takes,
       ``UNKNOWN_PACKET`` and ``LEVEL`` show each case, and J3's tag is never
       reserved.
   * - ``stale_one_beat``
     - A stale packet of one beat, ``sop`` and ``llr_tlast`` together, for a
       reserved tag with no job in the engine and for a job aborted while
       queued behind a live job. Each sets ``UNKNOWN_PACKET``, leaves no
       reservation, and a later job with the tag decodes its own packet.
   * - ``reset_mid_traffic``
     - Reset while one job decodes, the next one's packet is partly loaded
       with beats pending, and two jobs wait behind them. The test fails
       unless that holds at the reset. Every register then reads its reset
       value, the write-only ones read zero, a ``COMPLETION`` read finds the
       FIFO empty, and a new stream decodes exactly.
   * - ``reset_first_cycle``
     - Access in the first cycle after reset, input waiting through reset
   * - ``reset_clears_state``
     - Reset with a full ring and half an output packet sent, every register
       at its reset value, a reserved tag accepted again
   * - ``reset_at_take``
     - ``rst_n`` asserted in a cycle swept from two before the tail beat of a
       job loaded behind a decoding one to eight after the decision ahead.
       The first access after the internal reset release is served in its
       first cycle, and a new stream of three jobs decodes exactly.
   * - ``reset_first_beat``
     - A beat waiting through reset is taken in the first cycle after the
       internal reset ends
   * - ``reset_alone_first_access``
     - Resets of an idle engine, with and without register state, a waiting
       completion and a reserved tag set before them. The pulses are 1, 2 and
       4 edges long, shorter than a cycle, or fall again one edge after
       ``rst_n`` rises. Each is followed by one access in the first cycle
       after the internal reset release, one of 33 kinds (a read of every
       register and of an unmapped address, a write to every writable
       register, a push, an abort, a clear and error writes). Every register
       then reads its reset value or the effect of that access, and
       ``STAT_CYCLES`` counts exactly from that cycle.
   * - ``reset_traffic_first_access``
     - The same 33 kinds of first access after resets of 1 to 4 edges in a
       stream of decoded, rejected, aborted and failed jobs, at a random
       cycle early in the stream, during the output packet of a K=6144 job,
       and with completions left unread. New jobs then decode exactly.
   * - ``reset_port_levels``
     - ``rst_n`` falls while ``apb_pready``, ``llr_tready`` and ``irq`` are
       high and an output beat is held, the only beat of a K=40 packet or a
       middle or the last beat of a K=1024 packet. The pulses are 0 to 3
       edges long, and three of the six fall again before the release. At
       the fall before any clock edge, after every edge and at every change
       of ``rst_n``, ``apb_pready``, ``llr_tready``, ``hard_tvalid``,
       ``hard_tlast``, ``irq``, ``hard_tuser``, ``apb_prdata`` and
       ``apb_pslverr`` must be zero and ``hard_tdata`` must keep its value.
       ``apb_pready`` and ``llr_tready`` must be high in the first cycle after
       the second rising edge that follows the last rise of ``rst_n``, and
       not before.
   * - ``reset_held_access``
     - Nineteen kinds of access (reads, writes, commands and error accesses)
       are driven by the test's own APB master and held through a reset.
       ``rst_n`` falls in the access phase or in the setup phase, or both
       phases start in reset, under pulses of 0 to 4 edges and a second
       pulse before the release. Each access must be served in the first
       cycle after the release, a read must return the reset value, and every
       register then shows its reset value or the effect of that access.

Input framing
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``frame_early_tlast``
     - ``llr_tlast`` before the tail beat
   * - ``frame_missing_tlast``
     - No ``llr_tlast`` on the tail beat
   * - ``frame_tag_change``
     - Tag change inside a packet
   * - ``frame_sop_inside``
     - A ``sop`` beat inside a packet starts the next packet
   * - ``frame_unknown_tag``
     - Packet for no waiting job, ``UNKNOWN_PACKET``
   * - ``frame_unknown_one_beat``
     - A one-beat packet for no waiting job
   * - ``frame_sop_ends_drop``
     - A ``sop`` beat ends a drop after a stray packet, a missing
       ``llr_tlast`` and a tag change
   * - ``frame_later_job``
     - Packet for a later job completes the earlier ones with INPUT_ERROR
   * - ``frame_before_desc``
     - Packet ahead of its descriptor is held after two beats
   * - ``frame_rejected_desc``
     - Packet of a rejected descriptor is dropped
   * - ``frame_reset_mid_packet``
     - Rest of a packet cut by reset is dropped
   * - ``place_after_push``
     - A short packet waits for its descriptor, and the push in P makes the
       job expected in P + 1. A one-beat packet fails the job in P + 2, a
       two-beat packet in P + 3, and a packet of another tag sets
       ``UNKNOWN_PACKET`` in P + 2, all checked on ``irq``. A push rejected
       ahead of the legal one leaves the beat waiting.
   * - ``llr_tready_occupancy``
     - ``llr_tready`` in every cycle of a packet held ahead of its
       descriptor (whole or a single beat), stray beats, a ``sop`` beat that
       cuts a loading packet, a ``sop`` beat that ends a drop, two packets
       back to back and a reset with two beats held, with and without input
       gaps. The test derives the cycle in which each taken beat leaves the
       input buffer from the input stream rules, and ``llr_tready`` must be
       high exactly when fewer than two beats are in the buffer at the start
       of the cycle. After the reset it must be high from the first cycle,
       and the held packet then loads in full.

Features and their tests
------------------------

The table maps each feature of the block to the section of the specification
that defines it and to the top-level tests that check it. A test is listed
only where its code asserts the behaviour, in the test body or through the
checks that apply to every test (the common checks above). Tests that only
drive a feature are left out. Tests in ``dv/tb/tests_long.txt`` run outside
CI and are marked (long).

.. list-table::
   :header-rows: 1

   * - Feature
     - Defined in
     - Tests
     - What the tests check
   * - K from 40 to 6144, all 188 sizes, QPP pair from the descriptor
     - The code, QPP address generation (microarchitecture), Descriptor
       validation (interface)
     - ``mixed_all_sizes``, ``smoke``, ``corner_k544``, ``uc2_bitexact``,
       ``mixed_random``
     - Every legal K decodes to the model's hard bits and extrinsics in every
       half with a random permutation pair, and K=1024 and K=6144 also with
       the pairs of the LTE table. ``ctrl_job_cfg`` carries K, f1 and f2.
   * - Run-time parallelism P
     - Parallelism and memory layout (microarchitecture)
     - ``corner_k40_p1``, ``corner_p_change``, ``acq_p_sweep``,
       ``mixed_all_sizes``, ``p_change_back_to_back``
     - P and the segment length of every job equal the model's choice. K=40
       and K=48 run with P=1, and ``mixed_all_sizes`` reaches every P of the
       build. Jobs that follow each other without a gap change P in both
       directions, and every ordered pair of P values meets while the job
       ahead decodes.
   * - Radix-4 Max-Log-MAP with windows, boundary metrics, saturation and
       0.75 scaling
     - Numerics, Half-iteration schedule (microarchitecture)
     - Every decoding test, in particular ``uc2_bitexact``, ``corner_k544``
       and ``bound_two_step_window``
     - Every write-back of every half matches the model in extrinsic, hard bit
       and systematic LLR, and each position is written once per half.
   * - Backward acquisition before every window's backward pass
     - Numerics, Half-iteration schedule (microarchitecture)
     - ``acq_short_windows``, ``acq_p_sweep``, ``acq_abort_flush``,
       ``corner_k544``, ``corner_k40_p1``, ``bound_two_step_window``
     - Every half matches the model, also for every K of the build whose
       last window holds at most four radix-4 steps, for P=1, one window per
       lane and idle lanes, across changes of P, and in the jobs that follow
       an abort in any cycle of a half. These jobs run at the iteration limit,
       so halves 2 on start their acquisitions from stored vectors, and a
       vector stored by another job or after a flush shows as a mismatch.
   * - Scaling off
     - Registers (interface), Numerics (microarchitecture)
     - ``inv_llr_doubling``, ``mixed_random``
     - Extrinsics without scaling match the model, and doubled LLRs give
       doubled extrinsics.
   * - LLR convention
     - LLR convention (interface), Numerics (microarchitecture)
     - ``corner_most_negative``, ``corner_tail_saturated``,
       ``corner_all_zero``
     - The code ``-2^(LW-1)`` in every plane and in the tail decodes as
       ``-(2^(LW-1) - 1)``. All-zero input decodes to zeros.
   * - Packet layout
     - Input stream (interface)
     - Every decoding test
     - The testbench fills the ignored elements past K and tail-beat LLRs 12
       to 31 with random values in every packet, and the results still match
       the model.
   * - Framing errors
     - Input stream (interface)
     - ``frame_early_tlast``, ``frame_missing_tlast``, ``frame_tag_change``,
       ``frame_sop_inside``, ``frame_sop_ends_drop``, ``frame_later_job``,
       ``frame_unknown_tag``, ``frame_unknown_one_beat``,
       ``frame_rejected_desc``, ``reg_status_w1c``,
       ``abort_sweep_input_error``
     - Malformed packets complete INPUT_ERROR with zero halves and no output.
       Packets for no waiting job and beats outside a packet set
       ``UNKNOWN_PACKET``. A ``sop`` beat ends a drop, and every later job
       decodes exactly.
   * - Input back-pressure and rate
     - Input stream (interface)
     - ``frame_before_desc``, ``input_full_rate``, ``uc1_throughput``,
       ``place_after_push``, ``llr_tready_occupancy``
     - At most two beats are taken ahead of the descriptor, and the held
       ``sop`` beat is placed in the cycle after the push that makes its job
       expected, never after a rejected push. ``llr_tready`` is high in a
       cycle exactly when fewer than two beats are in the input buffer at its
       start, and the buffer is empty after reset. Loading and dropping take one
       beat per cycle from the third beat of a packet on. A K=6144 packet
       loads while the previous job decodes, which the completion spacing
       requires.
   * - Output stream and back-pressure
     - Output stream (interface)
     - Every decoding test, in particular ``robust_backpressure``,
       ``output_beat_stall``, ``mixed_random`` and ``uc2_bitexact``, and the
       ``dv/units/ext_output`` testbench
     - ``ceil(K/64)`` beats with ``sop``, tag and ``hard_tlast``, zero bits
       past K, and a beat held stable while ``hard_tready`` is low. A job
       completes only after its last beat was accepted, also when that beat
       is held after the CRC result is in. The unit testbench holds the
       first, a middle or the last beat with the CRC result arriving before,
       during and after the stall, and checks that the finish follows the
       last accepted beat and that no beat is lost or repeated.
   * - Job ring and completion FIFO
     - Job flow (interface)
     - ``reg_level_full``, ``reg_fifo_full_decoded``, ``push_at_free_read``,
       ``comp_full_at_take``, ``comp_entry_per_cycle``, ``mixed_random``,
       every test
     - Completions arrive in submission order. ``LEVEL`` counts 16 slots and
       16 completions, a push to full slots gets ``pslverr`` and sets
       ``SLOT_FULL``, and completions wait in their slots while the FIFO is
       full, also those of decoded jobs, with their fields intact. A freed
       slot takes a push from the cycle after its completion enters the
       FIFO, and a pop lets a waiting completion enter in the next cycle, also
       around the take of a loaded job. Finished completions behind an open
       one enter one per cycle after it, and a pop in the cycle of an entry
       leaves both in effect.
   * - Descriptor validation
     - Descriptor validation (interface)
     - ``mixed_rejected``, ``mixed_rejected_sweep``, ``mixed_random``,
       ``frame_rejected_desc``
     - Each rule gives REJECTED in order with zero halves, no decode and no
       output, and no input is consumed. Every illegal K is rejected, and f1
       and f2 are accepted exactly up to K-1. A legal pair that is not a
       permutation completes and leaves later jobs exact.
   * - Iteration limit of 1 to 8
     - Early stop and iteration count (microarchitecture)
     - ``mixed_iterations``
     - Without early stop every job runs ``2*(iter_m1 + 1)`` halves with stop
       reason 1.
   * - CRC stop with either polynomial
     - Early stop and iteration count, CRC (microarchitecture)
     - ``stop_crc``, ``stop_crc_fail``, ``pair_crc_polys``,
       ``inv_one_iteration``, ``corner_all_zero``
     - A CRC stop happens only after a natural half that passes, and never on
       data without a valid CRC. The CRC result of every OK job equals a
       serial CRC of its output bits, also after an interleaved last half.
       A CRC pass on the first half stops the job.
   * - CRC with any 24-bit polynomial
     - CRC, Early stop and iteration count (microarchitecture), Registers
       (interface)
     - ``stop_crc_custom_poly``
     - With random polynomials on random data, the CRC stop half and the CRC
       result match the model, blocks decoded exactly pass or fail as they
       were built, also after an interleaved last half.
   * - Agreement stop
     - Early stop and iteration count (microarchitecture)
     - ``stop_agree``, ``inv_one_iteration``, ``pair_long_short``
     - Agreement stops after at least two halves, with the model's half count.
   * - Both stop rules after the same half
     - Early stop and iteration count (microarchitecture), Where requests
       meet (interface)
     - ``stop_same_half``
     - On blocks where the model finds both rules true after one half, the
       stop reason is CRC.
   * - Next job without a bubble
     - Half-iteration schedule (microarchitecture)
     - ``stop_no_bubble``, ``uc1_throughput``, ``siso_idle_p_change``,
       ``siso_idle_short_after_long``
     - The gap between jobs is at most the gap between halves plus 8 cycles,
       and the gap between halves is at most 39 cycles at W=32. Every job
       starts within the half latency of the last of the decision ahead, its
       CRC setup and the release of its hard-decision buffer.
   * - Sustained throughput
     - Half-iteration schedule (microarchitecture)
     - ``uc1_throughput`` (12 blocks, 200 in long)
     - Completion spacing at most 2900 cycles, half period at most 232
       cycles (192 issue cycles and 40 more) and SISO busy ratio at least
       0.85 in the default build.
   * - Abort
     - Abort, Where requests meet (interface)
     - ``abort_queued``, ``abort_loading``, ``abort_loading_stream``,
       ``abort_loaded``, ``abort_decoding``, ``abort_half_boundary``,
       ``abort_output``, ``abort_no_match``, ``abort_at_sop_cut``,
       ``abort_sweep_input_error``, ``abort_sweep_later_tag``,
       ``later_tag_with_rejected``, ``sop_cut_abort_next``,
       ``abort_at_last_write``, ``abort_next_at_take``, ``acq_abort_flush``
     - ABORTED in order with the halves completed, CRC fail and stop reason
       0, and no output. A half whose last write-back meets the abort counts
       as completed, and a loaded job aborted in any cycle around its take
       completes ABORTED without ``ABORT_NO_MATCH``. The rest of a loading packet is dropped, also when
       beats stream in the cycle of the abort. An abort after the last-half
       decision or of an unknown tag sets ``ABORT_NO_MATCH``. An abort near
       the ``sop`` beat that cuts a loading packet gives ABORTED up to the
       cycle of the beat and INPUT_ERROR after it. A queued job whose abort
       the loader sees before a beat is placed into it is failed in its own
       step and reserves its tag unless its stale packet is dropped by then,
       and a beat placed in the cycle of the abort write is part of the
       loading job. Later jobs decode exactly,
       also after an abort in any cycle of a half.
   * - Abort of a closed job
     - Abort (interface)
     - ``abort_closed_job``
     - A rejected job and an aborted job are not matched while their
       completions wait behind an older job. The abort sets
       ``ABORT_NO_MATCH`` or takes the next open job of the tag, and every job
       completes with the status of its descriptor or of its first abort.
   * - Abort against the last-half decision and an input error
     - Abort, Where requests meet (interface), Half and job switch
       (microarchitecture)
     - ``abort_at_decision``, ``abort_at_decision_same_tag``,
       ``abort_at_input_error``, ``abort_at_sop_cut``,
       ``abort_sweep_input_error``, ``abort_sweep_later_tag``
     - The decision wins from its own cycle on, one cycle after the last
       write-back, and the abort then takes the next job of the tag or sets
       ``ABORT_NO_MATCH``. A later job's packet fails the skipped jobs one per
       cycle from the cycle after the placement of its ``sop`` beat. An abort
       in the cycle of the placement that shows a job's input error still
       completes it ABORTED, and reserves its tag when the job placed no
       beat. An abort in the cycle of the input error loses to it. Every
       kind of input error is swept five cycles either side.
   * - Tags and tag reservation
     - Job flow, Descriptor validation, Where requests meet (interface)
     - ``tag_reuse_after_abort``, ``tag_reuse_two_aborts``, ``tag_duplicate``,
       ``tag_reserve_stale_sweep``, ``tag_reserve_one_beat``,
       ``abort_sweep_input_error``, ``abort_sweep_later_tag``,
       ``later_tag_with_rejected``, ``sop_cut_abort_next``,
       ``stale_after_abort``, ``stale_ahead_of_older``,
       ``stale_arrival_sweep``, ``stale_drop_push_sweep``,
       ``stale_held_skip``, ``stale_one_beat``, every test
     - Completions and output packets carry their job's tag. A tag aborted
       while queued is rejected until its stale packet is dropped or a later
       job's packet loads. With two live jobs on one tag, packets and aborts
       act on the older. Pushes swept across the reservation see it from the
       cycle in which the aborted job finishes to the cycle after the
       placement that ends it, also when that placement is a one-beat
       packet. A job rejected at push or aborted while queued takes a step
       of its own when a later job's packet passes over it, which moves the
       end of every reservation a cycle later. A stale packet is dropped as
       soon as its ``sop`` beat reaches the head, with or without an expected
       job. A packet dropped before or in the loader's step for its aborted
       job leaves no reservation, and an abort of the matching job during a
       pass-over stops it.
   * - Register access
     - Registers (interface)
     - ``reg_id_config``, ``reg_strobes``, ``reg_pslverr``,
       ``reg_status_w1c``, ``reg_status_strobes``,
       ``reg_status_clear_at_set``, ``mixed_all_sizes``,
       ``reg_stats_on_entry``, ``reg_unaligned_access``,
       ``reg_reserved_bits``, ``apb_data_every_cycle``
     - ``ID`` and ``CONFIG`` values, byte strobes, zero reads of write-only
       registers, ignored address bits 1:0 on reads, writes and commands,
       every ``pslverr`` case with no
       effect on ``STATUS``, ``LEVEL`` or the statistics, write-one-to-clear
       only with ``apb_pstrb[0]``, a sticky bit set in the cycle of its clear
       kept set, and ``apb_pready`` high in every cycle outside reset.
       Reserved bits read as zero in every register and ``COMPLETION`` word,
       and writes to them change no register and no pushed descriptor or
       abort. ``apb_prdata`` is zero and ``apb_pslverr`` low in every cycle
       outside the access cycles that carry them.
   * - Read-only registers
     - Registers (interface)
     - ``reg_readonly_writes``, ``reg_pslverr``
     - A write to a read-only register returns ``pslverr`` and leaves ``ID``,
       ``CONFIG``, ``STATUS``, ``LEVEL``, the enables, the staging registers,
       a waiting completion and every statistics counter as they were, with
       the counters at the testbench count and ``STAT_CYCLES`` advancing with
       the clock.
   * - Interrupt
     - Registers (interface)
     - ``reg_irq``, ``irq_status_cycles``, ``mixed_random`` with
       ``+poll=irq`` (long)
     - ``irq`` follows each ``STATUS`` bit masked and enabled, clears with
       the bit, and follows ``COMP_AVAILABLE``, each from the cycle after the
       event, write or pop. It is low during reset in every test.
   * - Statistics
     - Registers (interface)
     - ``reg_stats``, ``reg_stats_on_entry``, ``reg_fifo_full_decoded``,
       ``uc1_throughput``, ``stat_cycles_clear``, ``comp_entry_per_cycle``,
       ``stat_halves_reported``
     - Every counter against the testbench count, job counters already
       counted while the completion waits in the FIFO and not yet while it
       waits in its slot, ``STAT_CLEAR`` only with bit 0 set,
       ``STAT_CYCLES`` exactly from the clear and against the elapsed cycles,
       and ``STAT_SISO_BUSY`` within the testbench bounds. ``STAT_HALVES``
       holds exactly the halves that the completions report, counted by the
       time a completion enters the FIFO, never before the half ends and
       never for a half cut by an abort.
   * - ``STAT_CLEAR`` against a counted completion
     - Registers, Where requests meet (interface)
     - ``stat_clear_at_completion``
     - The completion enters the FIFO in cycle C, three cycles after the
       ``hard_tlast`` beat for the one-half job, and ``irq`` rises in C + 1.
       Reads of ``STAT_JOBS_OK`` show the count from access cycle C + 1. A
       clear up to C - 1 leaves the job counted in ``STAT_JOBS_OK`` and
       ``STAT_CRC_PASS``, and a clear from C on leaves every job counter at
       zero.
   * - Reset
     - Reset (interface)
     - ``reset_mid_traffic``, ``reset_clears_state``, ``reset_first_cycle``,
       ``reset_first_beat``, ``frame_reset_mid_packet``, ``reset_at_take``,
       ``reset_alone_first_access``, ``reset_traffic_first_access``,
       ``reset_port_levels``, ``reset_held_access``,
       ``llr_tready_occupancy``
     - Ports quiet in reset, every register at its reset value, jobs in
       flight lost, the tag reservation gone, an unfinished output packet
       followed by a new ``sop``, and the rest of a cut packet dropped. An APB
       access and an input beat are served in the first cycle after the
       internal reset ends, also after a reset in any cycle around a take,
       and a new stream then decodes exactly. Every kind of access, writes
       and commands included, takes effect in that first cycle after a reset
       alone, after one shorter than a cycle or asserted again during the
       release, and after one in traffic, and ``STAT_CYCLES`` counts from
       that cycle. The ports fall silent at the fall of ``rst_n`` before any
       clock edge, stay silent through a second fall before the release, and
       ``hard_tdata`` keeps its value. An access held through a reset is
       served in the first cycle after the release and sees the reset
       values, and the input buffer is empty after reset.
   * - Invariants
     - Numerics (microarchitecture)
     - ``inv_own_input``, ``inv_one_iteration``, ``inv_llr_doubling``
     - The half-0 extrinsic of a position does not change with its own
       systematic LLR. Noiseless saturated blocks stop after one half by CRC
       and after two by agreement. Doubled LLRs double every extrinsic.
   * - Build parameters
     - Build parameters (microarchitecture)
     - ``reg_id_config`` and the list of ``dv/tb/tests_params.txt``
     - ``CONFIG`` reports the build, and the common checks hold at (4, 16, 5)
       and (8, 64, 8).

Some behaviour has no top-level test that checks it:

- Statistics counters are not run to their wrap at 2^32.
- The same-cycle rules of "Where requests meet" in the interface
  specification are forced in the registers unit testbench
  (``dv/units/regs``). At the top level the tests reach the CRC and agreement
  stop after one half, a beat with an abort in one cycle, an abort in the
  cycle of a last-half decision, of an input error, of the placement that
  shows an input error or of the cut of a packet by a ``sop`` beat, a push
  in the cycle in which a reservation starts or ends, and a ``STATUS`` clear
  in the cycle that sets ``UNKNOWN_PACKET`` (``abort_at_decision``,
  ``abort_at_input_error``, ``abort_at_sop_cut``,
  ``abort_sweep_input_error``, ``abort_sweep_later_tag``,
  ``later_tag_with_rejected``, ``sop_cut_abort_next``,
  ``tag_reserve_stale_sweep``, ``tag_reserve_one_beat``,
  ``stale_arrival_sweep``, ``stale_drop_push_sweep``,
  ``reg_status_clear_at_set``).
- The tests that pin an abort or a push against a placement place the
  ``sop`` beat with an empty input buffer and a free channel buffer side,
  where it is placed in the cycle after it is taken. A ``sop`` beat that
  waits for a side is placed when the decoder frees one, which no port
  shows, so no test pins an abort against that placement.
- The finish of a job that an abort takes at the placement showing its
  input error, or later in a pass over queued jobs, is not shown at a port
  when an older completion is still waiting. The sweeps check it on ``irq``
  for the first job to finish only, and the later ones through their
  statuses, the order of the completions and the pushes of their tags.
- The two-half job of ``stat_clear_at_completion`` finishes after the CRC
  second pass, which no port shows, so its entry into the FIFO is taken from
  ``irq`` alone. The finish of a job aborted while loaded or decoding is not
  tied to a port either, and no test sweeps a clear across its entry.
- The held accesses keep ``apb_paddr`` stable through the reset, as APB
  requires, so no test shows which address the engine would use if a master
  changed it.
- A ``sop`` beat that waits for a channel buffer side leaves the input
  buffer in a cycle that no port shows. ``llr_tready_occupancy`` therefore
  starts every case with both sides free, and no test pins ``llr_tready``
  while a beat waits for a side.
- ``STAT_HALVES`` counts a half in a cycle that no port shows, so reads
  during traffic are checked against bounds, and the exact sum only once
  every job has entered the FIFO.
- The own-input invariant is checked at the top level in half 0 only, where
  the a priori sum does not saturate.
- The fixed-point loss against floating-point Max-Log-MAP is measured on the
  model by ``make perf``, not on the RTL.
- The acquisitions are not observed at the top level, only their effect on
  the extrinsics. ``acq_abort_flush`` writes its aborts in consecutive
  cycles, so that some abort meets every acquisition of the half, also one of
  a single step, whatever the pipeline delays are.
- At W=16 no K runs one window per lane, because ``M`` is at least 32, so
  ``acq_p_sweep`` reaches that case at W=32 and W=64 only.
- CI runs the full top-level list at the default build only. At (4, 16, 5)
  and (8, 64, 8) it runs the subset of ``dv/tb/tests_params.txt``
  (``make test-params``), and at (4, 32, 6) and (8, 64, 8) the decode tests
  of ``dv/tb/tests_macros.txt`` on the macro build's RAM wrappers and
  behavioural macro models (``make test-macros``). The full list was run
  outside CI at the eight further builds of the README with
  ``make test-top NUM_SISO=.. WINDOW_LEN=.. LLR_WIDTH=..``.

Metric bounds in the model
--------------------------

The reference model tracks the largest candidate spread of every compare and
the spread of every backward vector before the boundary limit, and
``decode_fixed`` throws when one exceeds its bound (``dv/model/README.md``).
``make -C dv/model test`` runs these checks of the bounds:

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_boundary_limit``
     - Without acquisition, at S=4, W=16, K=136, a stored vector of spread
       ``5*DELTA`` is injected at the first window of lane 2. The two-step
       window of lane 1 is then stored as ``min(b - min(b), 3*DELTA)``, its
       pre-limit spread is tracked, the compare fed by the injected vector is
       counted as a violation, and the next half stays within the bounds.
   * - ``test_acquisition_store``
     - At S=4, W=16, K=136 and K=168 (last windows of one and five radix-4
       steps), every stored ``BA`` and ``B0`` vector equals
       ``min(b - min(b), 3*DELTA)`` of the unlimited vector, and the largest
       pre-limit spread among them is the tracked boundary spread. A ``BA``
       vector of spread ``5*DELTA``, and a ``B0`` vector where a one-step last
       window reads it, makes the acquisition compares report a violation.
       Half 2 stays within the bounds.
   * - ``test_bound_sweep``
     - All 188 K at every ``(S, W)`` with S in 4, 8, 16 and W in 16, 32, 64 at
       LLR_WIDTH 6, and at (4, 16, 5) and (8, 64, 8). Each K gets a noisy
       block (Eb/N0 drawn from -1 to 3 dB, half of them with the LLR scale
       raised fourfold to saturate) and a saturated noiseless block, each
       decoded for six iterations with early stop off, 4,136 decodes in all,
       of which 68 K and build pairs have a two-step last window. Every
       compare must stay within its bound. The sweep's acquisitions start
       590,556 times from zero, 2,887,940 times from ``BA``, 64,840 times
       from ``B0`` and 12,024 times from the tail metrics, and each count
       must be above zero. It took 57 s on one core.
   * - ``test_bound_cases``
     - The nine case files of ``dv/tests/cases`` each hold a two-step last
       window for their build, reach the boundary and backward spreads they
       record, and change as many outputs with the limit turned off as they
       record.

The case files are written by ``dv/model/casegen/bound_window_case.cpp``
(``make -C dv/model cases``), one for each ``(S, W)`` with a K whose segment
length ``M`` satisfies ``M mod W = 2``. The cases for (4, 16) and (8, 64) use
LLR_WIDTH 5 and 8 and the others 6. Starting from saturated noiseless blocks
and from noisy blocks with a raised LLR scale, a hill climb of 6,000 full
six-iteration decodes sets the systematic and parity LLRs from eight steps
before the end of a middle lane to twelve steps into the next lane, in both
sequence orders. It maximizes the spread of the next lane's ``B0`` vector,
which starts the acquisition over that lane's two-step window, and then the
spread of that acquisition's first compare a half later. For a build without
a case at its own width the top-level test rescales the LLRs of the same
``(S, W)`` so that saturated values stay saturated, and it does not compare
the recorded spreads.

The largest spreads were the same in the sweep and in the generated cases,
except the backward spread at LLR_WIDTH 8, which reached 1143 in its case:

.. list-table::
   :header-rows: 1

   * - LLR_WIDTH
     - DELTA
     - Forward
     - Start from IMPOSSIBLE
     - Backward
     - Stored vector before the limit
   * - 5
     - 46
     - 138 (bound 230)
     - 148 (bound 255)
     - 152 (bound 230)
     - 92
   * - 6
     - 94
     - 282 (bound 470)
     - 292 (bound 511)
     - 312 (bound 470)
     - 188
   * - 8
     - 382
     - 1143 (bound 1910)
     - 1154 (bound 2047)
     - 1270 (bound 1910)
     - 762

No stored vector spread past ``2*DELTA`` (762 at LLR_WIDTH 8, where the a
priori sum reaches only 254 because extrinsics are saturated to 127), so the
``3*DELTA`` limit changed no output in any sweep block or case. With
acquisition the limit cannot change an output for any input. Every stored
vector lies at least three trellis steps into a backward recursion, after an
acquisition or after the tail unit, where the spread is at most ``3*DELTA``.
The first acquisition compare fed by ``B0`` over a two-step window reached
138, 282 and 1143 at LLR_WIDTH 5, 6 and 8. These are the largest values
found by the search and the sweep, not proved bounds.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/coverage/htd_cover_points.sv``, bound into ``htd_turbo_decoder`` by
``dv/coverage/htd_cover_binds.sv``. They use the top ports and the unit
interface signals, and the acquisition points read the SISO sequencer's
acquisition state through hierarchical names. A completion counts when firmware pops it from
``COMPLETION`` without an error, and the iterations of an OK job are its
halves divided by two, rounded up.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``cp_status_ok``, ``cp_status_rejected``, ``cp_status_input_error``,
       ``cp_status_aborted``
     - A completion with that status is popped
   * - ``cp_stop_limit``, ``cp_stop_crc``, ``cp_stop_agree``
     - An OK completion with that stop reason is popped
   * - ``cp_iterations_1`` to ``cp_iterations_8``
     - An OK completion with that many iterations is popped
   * - ``cp_parallel_1`` to ``cp_parallel_16``
     - ``ctrl_job_start`` with that P (points above ``NUM_SISO`` are not
       built)
   * - ``cp_start_beside_output``
     - ``ctrl_job_start`` while the other hard-decision buffer is in output
   * - ``cp_second_pass_queued``
     - A second-pass request (``ctrl_crc_final_second_pass``) while the other
       buffer's second pass has no result on ``crc_out_valid`` yet
   * - ``cp_abort_decoding``
     - ``ctrl_dp_flush``
   * - ``cp_ring_full``
     - the job ring's tail pointer is 16 slots ahead of its head pointer
   * - ``cp_completion_fifo_full``
     - A ``LEVEL`` read shows 16 completions
   * - ``cp_output_backpressure``
     - ``hard_tvalid`` high and ``hard_tready`` low
   * - ``cp_input_held``
     - ``llr_tvalid`` high and ``llr_tready`` low
   * - ``cp_agree_true``, ``cp_agree_false``
     - ``ext_ctrl_half_done`` after half 0 with ``ext_ctrl_agree`` high or low
   * - ``cp_short_last_window``
     - ``ctrl_job_start`` with a last window shorter than ``WINDOW_LEN``
   * - ``cp_acq_from_stored``
     - An acquisition loads a stored ``BA`` vector (halves 2 and later)
   * - ``cp_acq_from_zero``
     - An acquisition loads all zero (halves 0 and 1)
   * - ``cp_acq_from_tail``
     - An acquisition that ends at a lane end loads its start, the tail
       metrics in lane ``P-1`` or ``B0`` of the lane above
   * - ``cp_acq_held``
     - An acquisition waits in the queue while the window of the one before
       waits for the backward recursion
   * - ``cp_acq_flush``
     - ``ctrl_dp_flush`` while an acquisition runs or waits

Coverage measurement
--------------------

``make coverage`` builds the top-level testbench into ``build/coverage``
with the flags of ``dv/tb/Makefile`` plus ``--coverage-line
--coverage-user`` and the Verilator configuration file
``dv/coverage/htd_coverage.vlt``. Toggle coverage is off. Each test of
``dv/tb/tests.txt`` runs in its own directory and writes its own
``coverage.dat``. The runs are merged with ``verilator_coverage --write``,
and every figure is taken from ``verilator_coverage`` itself
(``--report summary``, ``--report hier``, ``--annotate`` and ``--rank``).
``dv/coverage/htd_coverage.py`` only runs the tool, reads the rows it prints
and compares them with the targets. The results are in
``build/coverage/report``:

- ``summary.txt`` holds the design unit summary, the totals, the exclusions
  and the cover point hits
- ``hierarchy.txt`` holds the summary per instance
- ``rank.txt`` holds the points each test covers
- ``uncovered.txt`` lists the lines that the annotation marks as missed
  (``%``) or partly hit (``~``)
- ``annotated`` holds the annotated sources
- ``merged.dat`` is the merged data

The testbench does not write coverage itself, and it deletes its simulation
context right after calling ``final()``. The cover-point module therefore
writes the data from a ``final`` block through the DPI function
``htd_cover_write`` in ``dv/coverage/htd_cover_write.cpp``.

Verilator reports line points (statement blocks, case items and ``if`` arms)
and branch points (both arms of every ``if`` and ``?:``). A figure is points
hit over points counted, and each parameter set of a module counts on its
own, as in ``verilator_coverage --report summary``. The configuration file
turns coverage off in the checkers, the monitors and the cover module, so
the line and branch figures cover the files of ``rtl/htd.f`` only. The cover
module keeps its ``cover property`` points, which ``coverage_off`` leaves in
place.

The target fails when:

- the ``line`` or ``branch`` row of ``--report summary`` is below 90 % or
  counts no points
- the ``user`` row (the cover points) is below 100 % or counts no points
- ``verilator_coverage`` fails, or a summary row is missing or cannot be read
- a test fails and is not in ``dv/tb/known_failures.txt``
- a test leaves no ``coverage.dat``, or one in which ``--rank`` finds no
  covered point
- a file of ``rtl/htd.f`` has no line or branch point and is not listed in
  ``NO_POINTS`` of ``dv/coverage/Makefile``, or a listed file has points
- the source text of an exclusion is no longer on its first line

Exclusions are ``coverage_off -file ... -lines first-last`` entries in
``dv/coverage/htd_coverage.vlt``. Each has its reason in the comment above
it and the source text of its first line at the end of the line. Verilator
removes every point of the range. An exclusion whose source text is no
longer on its first line fails the run, so a shifted line number is caught.

The measurement has these limits:

- Verilator does not count an ``if`` arm that ends in ``return``. The
  saturation arms of ``apri_sum`` in ``htd_siso`` and ``extrinsic`` in
  ``htd_siso_llr`` therefore show as uncovered although the total call count
  is higher than the count of the fall-through path.
- Package functions carry no points, so ``htd_pkg::select_log2p`` is seen
  only through the ``cp_parallel_*`` points.
- ``htd_nii_store`` holds only a RAM instance and ``htd_turbo_decoder`` only
  instances and assignments, so they have no points. ``htd_llr_loader`` has a
  single line point, the register of ``loader_siso_tail``.
- ``htd_ram_macro_1r1w`` and ``htd_ram_macro_1rw`` are built only with
  ``HTD_ASAP7_MACROS`` and are not measured.
- The unit testbench runs are not merged.

Results
-------

The figures below were measured by ``make coverage`` in the default build
(S=16, W=32, LLR_WIDTH=6) over the 113 tests of ``dv/tb/tests.txt``, as
``verilator_coverage`` prints them. Files not listed are at 100 % line and
branch coverage.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Branch
   * - ``htd_iter_ctrl.sv``
     - 23/23 (100 %)
     - 41/42 (97.6 %)
   * - ``htd_siso.sv``
     - 15/16 (93.8 %)
     - 35/36 (97.2 %)
   * - ``htd_siso_llr.sv``
     - 16/17 (94.1 %)
     - 13/14 (92.9 %)
   * - Total
     - 467/469 (99.6 %)
     - 617/620 (99.5 %)

Three line points are excluded, the ``default`` arms of the state machines in
``htd_crc_second_pass``, ``htd_iter_ctrl`` and ``htd_output``. Every one of
the 35 cover points was hit. The least hit were ``cp_iterations_7`` (10),
``cp_iterations_5`` (29), ``cp_acq_flush`` (35) and
``cp_second_pass_queued`` (40).

Each uncovered point is a path that the current timing never takes, or an arm
that the tool does not count.

.. list-table::
   :header-rows: 1

   * - Location
     - Condition not reached
     - Reason
   * - ``htd_iter_ctrl.sv`` 236
     - ``ext_ctrl_half_done`` while the CRC result of a natural half is still
       pending
     - Not reached in any test. The CRC result never came later than the
       half-done pulse.
   * - ``htd_siso.sv`` 75 to 78, ``htd_siso_llr.sv`` 79 to 82
     - Saturation arms that end in ``return``
     - Not counted by Verilator

Formal proofs
-------------

``make formal`` runs the ``formal`` target of every folder under
``dv/formal``. A failed or undecided proof, and a cover that is not reached,
fail the target.

.. list-table::
   :header-rows: 1

   * - Folder
     - Method
     - Result
   * - ``perm_net``
     - SymbiYosys, bounded model check of 34 cycles, then cover
     - At K=64 and P=4, for every odd ``f1`` and even ``f2``, every issue has
       distinct banks and the QPP positions, every lane reads its own
       positions, and every bank gets back the entry it gave. The cover
       reaches the last write-back of a complete interleaved half at cycle
       26, and after a flush in the middle of an interleaved half at cycle 33.
   * - ``queue``
     - SymbiYosys, k-induction of depth 6, then cover
     - No job is lost or duplicated by the job ring, on its own and through
       the completion FIFO
   * - ``metric_bound``
     - z3, linear integer arithmetic
     - Candidate spread of the state metric compares, as given under
       "State metric width" in ``doc/microarchitecture.rst``, for
       ``LLR_WIDTH`` 5 to 8

Cycles count from reset. The network harness starts the job at cycle 2, the
AGU is ready at cycle 9, and a half started then has its last write-back at
cycle 26. The flush case needs more. The harness flushes an interleaved half
with four of its eight steps issued, starts the next half one cycle later, and
sees its last write-back at cycle 33, so a depth of 30 would miss it. The model check
asserts that ``agu_ctrl_ready``, the issue valid and the write-back ``last``
follow counters driven only by the harness's control inputs. The cover traces
were found with ``f1`` and ``f2`` free, and these assertions make the same
input sequence reach both points for every pair.

The ``metric_bound`` queries are written into the build folder by
``dv/formal/metric_bound/metric_bound.py``. Each asserts that one compare
exceeds a bound, and z3 must answer unsat. There are 19 per width. For both
recursions they cover the first and the second compare of a window from a
vector within ``3*DELTA`` of its minimum, from all zero, from the tail metrics
(backward) and from the known state of lane 0 (forward). They also cover the
``3*DELTA`` spread three steps after any vector, the compare that follows it,
and the three compares of the tail unit. Six more queries at the default width
show that the first two compares from a ``3*DELTA`` start never exceed 439 and
that the first compare reaches it (z3 answers sat), so the encoding is not
vacuous.

Deliberate test bugs
--------------------

We check that the tests can fail by planting one-line bugs (mutants) in a copy
of the design. ``dv/mutants/mutants.tsv`` holds 30 of them, 15 in control logic
and 15 in the datapath, each with the test that is expected to catch it.
``dv/mutants/mutants.py draw`` picked the lines at random with a fixed seed from
the files of each unit, and each line takes the first operator of a fixed list
that applies to it (``==`` to ``!=``, ``&&`` to ``||``, ``1'b1`` to ``1'b0``
and so on). The rows are deliberate test bugs and never exist as a switch in
the design.

``make mutants`` copies ``rtl``, ``dv`` and ``include`` for every row, applies
the row to the copy, builds the catching test and runs it. A ``unit:<name>``
test is the unit testbench in one configuration, and a ``top:<test>`` test is
one top-level test at the default build and seed 1. The run fails on any mutant
that is not killed, waived or shown equivalent.

- A mutant is killed when its test fails. A stop by the testbench's cycle
  watchdog counts as a failure.
- A mutant that does not build, whose line is gone, or whose test runs longer
  than 30 minutes is not judged.
- At most two survivors may be waived in ``dv/mutants/waivers.txt``, each with
  its reason.
- A survivor listed in ``dv/mutants/equivalent.txt`` has an eqy proof from
  ``python3 dv/mutants/mutants.py prove <id>`` at NUM_SISO=4, WINDOW_LEN=16.
  The proof runs SymbiYosys k-induction (smtbmc with yices, depth 10) on each
  partition. eqy's sat strategy is not used, because it passed a planted
  non-equivalent fault on a register of ``htd_siso_array`` (its base case is
  unsatisfiable in a partition that holds a gate flip-flop). With the sby
  strategy that fault and three others, in ``htd_siso_array`` and
  ``htd_crc_gf_mul``, fail as they must. M26, M28 and M32 were proved again
  this way on this RTL, in 769 s, 752 s and 4 s on two cores.

When the RTL changes, a row whose line only moved or whose signal was only
renamed keeps its id with the new line and text. A row whose logic is gone is
removed with ``mutants.py drop``, and ``mutants.py draw-more`` draws its
replacement in the same unit. The ids M08, M13 and M23 were removed in this way
when the table was first run, because they did not build or their line was
gone.

The figures below are from ``make mutants`` with ``MUTANT_JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Result
     - Mutants
   * - Killed
     - 27
   * - Waived
     - 0
   * - Equivalent
     - 3 (M26, M28, M32)
   * - Survived
     - 0
   * - Not judged
     - 0

Coding performance
------------------

The fixed-point model is compared with floating-point Max-Log-MAP on the same
noisy blocks by ``model_perf`` (``dv/model/perf``). The reference,
``decode_float``, decodes the whole block with the same half schedule,
extrinsic scaling by 0.75 and CRC stop, and has no windows, lanes or
saturation. Both decoders run six iterations over BPSK and AWGN at K=1024
(f1=31, f2=64) and K=6144 (f1=263, f2=480), and a frame error is any wrong bit
among the K. The specification allows a loss of at most 0.15 dB at a frame
error rate (FER) of 1e-2.

Measurement
~~~~~~~~~~~

Every block draws its data and noise from its own generator, seeded from the
run seed, K, the Eb/N0 point and the block index. Blocks are decoded by
``--threads`` workers and counted in block order, so a seed gives the same
counts with any thread count. The floating-point decoder and every variant of a
run see the same blocks.

Eb/N0 steps by 0.05 dB. At every point each decoder runs until it has 100
frame errors or reaches the block limit, and its sweep ends after its first
point below 1e-2. The crossing is interpolated with log FER linear in dB
between the last point at or above 1e-2 and the first point below it. The loss
is the fixed-point crossing minus the floating-point crossing of the same run.
No point behind the loss tables reached the block limit.

A run exits with status 1 after its report, and writes one ``FAIL`` line on
stderr for each of these:

* a curve, floating-point or fixed-point, that does not cross 1e-2 between
  ``--start`` and ``--stop``,
* a crossing whose bracket points hold fewer frame errors than
  ``--min-errors``, which happens when a point reaches ``--blocks``,
* a loss above ``--max-loss`` (0.15 dB unless given),
* any modulo or range violation of a variant,
* any block of a variant with a metric spread above its bound, which the
  model reports by throwing ``BoundViolation``.

The limit applies to every variant, so a run of variants that are expected to
lose more, such as those of the attribution table below, is given a larger
``--max-loss``.

Requirement check
~~~~~~~~~~~~~~~~~

``make perf-check`` checks the requirement with the RTL numerics at the
default quantizer scale (4). It runs ``model_perf`` four times, at each K with
``--seed 1`` and ``--seed 2``, with the arguments written into
``dv/model/Makefile``:

.. list-table::
   :header-rows: 1

   * - K
     - Arguments
   * - 1024
     - ``--min-errors 100 --blocks 40000 --max-loss 0.15 --k 1024 --start 0.8 --stop 1.5``
   * - 6144
     - ``--min-errors 100 --blocks 40000 --max-loss 0.15 --k 6144 --start 0.6 --stop 1.2``

Every run is made, and the target fails when any of them fails.
``PERF_THREADS`` (2 unless given) sets ``--threads`` and does not change the
counts. CI runs the target. The full check took 7 min 33 s with two threads
on a shared machine and passed with the figures below. No run counted
a modulo, range or bound violation.

.. list-table::
   :header-rows: 1

   * - K
     - Seed
     - Floating-point crossing (dB)
     - Fixed-point crossing (dB)
     - Loss (dB)
   * - 1024
     - 1
     - 0.922
     - 1.007
     - 0.084
   * - 1024
     - 2
     - 0.921
     - 0.998
     - 0.077
   * - 6144
     - 1
     - 0.669
     - 0.733
     - 0.065
   * - 6144
     - 2
     - 0.670
     - 0.734
     - 0.065

Every bracket point of both decoders held 100 frame errors.

Variant runs
~~~~~~~~~~~~

The ``perf`` target builds ``model_perf`` and runs it with ``PERF_ARGS`` when
that is set. The losses below come from these runs, once with ``--seed 1`` and
once with ``--seed 2``::

   make perf PERF_ARGS="--threads 3 --min-errors 100 --blocks 40000 --k 1024 --start 0.8 --stop 1.5 --seed 1 VARIANTS"
   make perf PERF_ARGS="--threads 3 --min-errors 100 --blocks 40000 --k 6144 --start 0.6 --stop 1.2 --seed 1 VARIANTS"

``VARIANTS`` is a list of ``--variant NAME`` each followed by the options of
its row, for example ``--variant rtl --variant acq16 --acquisition-len 16``. All
variants of one run share one floating-point curve. ``model_perf --help``
lists the options. ``--scale`` sets the scale of the channel quantizer
(``quantize``), and every other variant option sets fields of ``Config`` or
``NumericsOptions`` in ``htd_model.h``, whose defaults give the RTL numerics.

Losses
~~~~~~

Losses are in dB, for seed 1 and seed 2, and the difference between the two
is the seed spread.

.. list-table::
   :header-rows: 1

   * - Variant
     - Options
     - K=1024
     - K=6144
   * - RTL numerics (``ACQ_LEN`` 8)
     - none
     - 0.084, 0.077
     - 0.065, 0.065
   * - Acquisition over 16 steps
     - ``--acquisition-len 16``
     - 0.056, 0.057
     - 0.031, 0.035

The RTL numerics lose at most 0.084 dB, within the 0.15 dB limit at both
sizes and with both seeds, and ``make perf-check`` gives the same counts for
their row. No run counted a modulo or range violation.

Attribution without acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows below were measured on the numerics without acquisition, which the
RTL used before ``ACQ_LEN`` was added. Each row is reproduced by
``--no-acquisition`` followed by its options, except the two rows of the
removed option ``--acquire-every-half``. Rows marked (30) were measured with
seed 1 only and ``--min-errors 30``, in one run per size (``--start 0.7
--stop 1.6`` at K=1024, ``--start 0.6 --stop 1.3`` at K=6144) with the
numerics without acquisition as a reference row. They show direction rather
than a figure to compare with the limit. In those runs the numerics without
acquisition lost 0.152 dB at K=1024 and 0.186 dB at K=6144. "Same counts"
means the variant had the error and block counts of that reference row at
every point of the run.

.. list-table::
   :header-rows: 1

   * - Variant
     - Options after ``--no-acquisition``
     - K=1024
     - K=6144
   * - No acquisition
     - none
     - 0.167, 0.147
     - 0.180, 0.188
   * - Quantizer scale 2.5
     - ``--scale 2.5``
     - 0.188 (30)
     - not run
   * - Quantizer scale 3
     - ``--scale 3``
     - 0.190 (30)
     - 0.197 (30)
   * - Quantizer scale 3.5
     - ``--scale 3.5``
     - 0.179 (30)
     - 0.191 (30)
   * - Quantizer scale 4.5
     - ``--scale 4.5``
     - 0.160 (30)
     - 0.186 (30)
   * - Quantizer scale 5
     - ``--scale 5``
     - 0.179 (30)
     - 0.200 (30)
   * - Quantizer scale 6
     - ``--scale 6``
     - 0.153 (30)
     - 0.192 (30)
   * - One window per lane
     - ``--window 6144``
     - 0.103, 0.104
     - 0.039, 0.036
   * - One lane
     - ``--siso 1``
     - 0.109, 0.101
     - 0.171, 0.175
   * - One lane and one window
     - ``--siso 1 --window 6144``
     - 0.009, 0.010
     - 0.025 (30)
   * - No a priori saturation
     - ``--no-apri-sat``
     - same counts (30)
     - same counts (30)
   * - No extrinsic saturation
     - ``--no-ext-sat``
     - same counts (30)
     - same counts (30)
   * - Wide metrics
     - ``--wide-metrics``
     - same counts (30)
     - same counts (30)
   * - Exact 0.75 scaling
     - ``--ext-frac-bits 8``
     - 0.168 (30)
     - 0.181 (30)
   * - 0.75 scaling rounded half away from zero
     - ``--rounding half-away``
     - 0.161 (30)
     - not run
   * - 0.75 scaling rounded down
     - ``--rounding floor``
     - 0.175 (30)
     - not run
   * - 0.75 scaling rounded toward zero
     - ``--rounding to-zero``
     - 0.155 (30)
     - not run
   * - Extrinsic from the unsaturated sum
     - ``--ext-from-sum``
     - same counts (30)
     - not run
   * - Tail start far beyond any path
     - ``--tail-exact``
     - same counts (30)
     - same counts (30)
   * - Exact first-half boundary values
     - ``--first-exact``
     - 0.121, 0.128
     - 0.148, 0.146
   * - First-half acquisition
     - ``--first-acquire 16``
     - 0.129, 0.123
     - 0.148, 0.147
   * - Acquisition in every half (option removed)
     - ``--first-acquire 16 --acquire-every-half``
     - 0.052, 0.056
     - 0.034, 0.029
   * - Same without the lane start (option removed)
     - ``--first-acquire 16 --acquire-every-half --no-first-lane-start``
     - 0.056, 0.057
     - 0.031, 0.035

Without acquisition the decoder loses 0.157 dB at K=1024 (seed spread
0.020 dB) and 0.184 dB at K=6144 (spread 0.008 dB), above the limit at both
sizes. A rerun of the first row with seed 1 gave 0.167 dB at K=1024 and
0.180 dB at K=6144 again.

Quantization itself costs little. With one lane and one window the
fixed-point decoder is within 0.01 dB of the reference at K=1024, and within
0.025 dB at K=6144 in the 30-error run, so the 6-bit channel LLRs, the 8-bit
extrinsics and the 10-bit metrics are not what limits it. Removing the a priori
saturation, the extrinsic saturation, the finite ``IMPOSSIBLE`` or the finite
tail start left the counts unchanged. The model keeps exact metrics, so wide
metrics only change ``IMPOSSIBLE``. The compare tie rule changes no metric
value and has no row. No quantizer scale did better than 4 beyond the scatter
of a 30-error run. Exact 0.75 scaling at both sizes and the other roundings at
K=1024 did no better than ``(3*Le + 2) >>> 2`` either.

The loss comes from the boundary metrics. The zero values of halves 0 and 1
cost 0.03 to 0.04 dB at both sizes, which is what exact first-half values
recover. The rest comes from later halves, which start every window from
metrics of the previous half of the same code. These lag the current a priori
values by one iteration. At K=6144 a lane holds 12 windows, and one window per
lane removes 0.14 dB of the 0.18 dB. At K=1024 a lane holds two windows, and
lanes and windows share the loss. Even exact first-half values leave
0.146 dB and 0.148 dB at K=6144, so no choice of first-half values gives
margin there.

Boundary acquisition
~~~~~~~~~~~~~~~~~~~~

The RTL numerics start the backward recursion of every window, except the
last window of lane ``P-1``, from an acquisition over the first ``ACQ_LEN``
steps after the window end (``doc/microarchitecture.rst``, "Boundary
metrics"). Its start is all zero in halves 0 and 1 and a normalized and
limited vector stored by the previous half of the same code from half 2 on.
We measured ``ACQ_LEN`` 8 and 16 with both seeds at both sizes (first table
above).

- We build ``ACQ_LEN`` = 8. The rule was to build 8 if it stays at or below
  0.12 dB at both sizes and with both seeds, which leaves the seed spread, up
  to 0.02 dB, as margin below the limit. Its largest loss is 0.084 dB
  (K=1024, seed 1).
- 16 steps gain another 0.02 to 0.03 dB at K=1024 and 0.03 dB at K=6144. In
  the RTL schedule the backward pass of a window starts ``ACQ_LEN - 1``
  cycles later than without acquisition, so 16 steps would cost eight more
  cycles per half than 8 steps.
- The removed research option ``--acquire-every-half`` gave 0.052, 0.056 dB
  and 0.034, 0.029 dB with 16 steps. It differed from the RTL numerics in two
  ways. The acquisition before a short last window ran over that window and
  then on into lane ``p+1``, and the vectors it stored at ``w*W + 16`` were
  neither normalized nor limited. At 16 steps the RTL numerics come within
  0.006 dB of it at both sizes and with both seeds.
- ``--first-exact`` and ``--first-acquire`` only replace the zero boundary
  values of halves 0 and 1, so they remain for the numerics without
  acquisition and need ``--no-acquisition``. With acquisition, halves 0 and 1
  start every acquisition from zero (or from the tail metrics) and the lane
  starts stay zero.
