Design review
=============

Before design work, concrete cases were worked through the planned design,
and four more cases at the stream and completion boundaries were added later.
Every case below held for the design it was found in. Test names refer to the
top-level testbench (``dv/tb``) unless a unit testbench or a make target is
named.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Input packets placed by counting beats. A lost TLAST shifts every later
       packet onto the wrong job and the last job waits forever. A reset in
       mid-packet does the same.
     - Data corruption, hang
     - Every beat carries the tag and a start-of-packet bit. Packets are placed
       by tag, a packet for a later job fails the jobs before it, an unknown
       tag is dropped with a sticky error.
     - ``frame_early_tlast``, ``frame_missing_tlast``, ``frame_tag_change``,
       ``frame_sop_inside``, ``frame_unknown_tag``, ``frame_later_job``,
       ``frame_rejected_desc``, ``frame_reset_mid_packet``, loader unit
       testbench
   * - Abort without a target. An abort meant for a job stuck in output
       backpressure kills the healthy job in decode, and an abort while nothing
       decodes is lost or kills a later job.
     - Loss of a healthy job, hang
     - Abort carries a tag and acts on the oldest job with that tag before its
       last-half decision. A decision in the same cycle wins. No match sets a
       sticky bit.
     - ``abort_queued``, ``abort_loading``, ``abort_loaded``,
       ``abort_decoding``, ``abort_half_boundary``, ``abort_output``,
       ``abort_no_match``
   * - Second-pass CRC without owner or join. K=6144 with early stop off ends
       on an interleaved half, its output finishes before the CRC pass, and a
       following K=40 job needs the same pass registers.
     - Wrong CRC in the completion
     - The second pass takes its constants from the buffer's job record and
       queues a second request. Completion and buffer release wait for both
       the last beat and the CRC.
     - ``pair_long_short``, CRC unit testbench (queued second passes with
       different polynomials)
   * - Lane-boundary backward metric overwritten before use. At K=6144 the
       window-0 pass of a lane rewrites the value that the previous lane's last
       window reads about 160 cycles later, so its meaning changes with M.
     - Data corruption
     - Every window end takes the previous half's value of the same code. The
       window-0 row is double-buffered by half.
     - ``uc2_bitexact``, ``corner_k544``, SISO unit testbench against the
       model
   * - Iteration field unchecked. A 4-bit field admits 0 and 9 to 15, and 0
       outputs a stale buffer under the new tag.
     - Data corruption
     - A 3-bit field holds iterations minus one, so every value is legal.
     - ``mixed_iterations``
   * - Segment CRC in the SISO's bit order. A shift-register CRC over
       descending steps gives the wrong remainder even at K=64.
     - Wrong early stop and CRC result
     - Each lane weights its bits by its position power and the segment
       register advances by the window length, so the order does not matter.
     - CRC unit testbench against a serial CRC for K=40, 64, 544, 1008, 6144
       and W=16, 32, 64, ``stop_crc``
   * - State metrics too narrow. With the a-priori sum unsaturated a converged
       block gives a compare spread of 567, over the 512 that 10-bit modulo
       metrics allow.
     - Data corruption
     - The a-priori sum is saturated to the channel range doubled, the
       impossible-state value is bounded, and the LLR stage is wider. The
       spread is then at most 470.
     - Model modulo check on every compare, SISO checker assertion on the
       candidate spread, ``corner_noiseless_6iter``
   * - Extrinsic rule broken by that saturation. With the sum saturated,
       subtracting the raw inputs leaves part of the unit's own input in the
       extrinsic.
     - Data corruption
     - The extrinsic subtracts the saturated sum that the branch metric used.
     - ``inv_own_input`` (half 0), model invariant test with saturated sums,
       SISO unit testbench against the model with saturating a-priori sums
   * - Output and second pass read the live job setup, which a later job has
       already overwritten (K=6144, then K=1008, then K=4096).
     - Data corruption
     - Each hard-decision buffer carries a job record with tag, K, P, M,
       polynomial, halves and stop reason.
     - ``corner_p_change``, ``mixed_random``, ``robust_backpressure``
   * - QPP address step taken as constant. The even sequence at K=64, f1=3,
       f2=2 is 0, 14, 44, 26, not 0, 14, 28.
     - Data corruption
     - Second-order recurrence in the mixed radix for the even and odd
       sequences.
     - AGU and network unit testbench against direct evaluation of pi, formal
       proof at K=64 and P=4
   * - Layout budget. Flop-based buffers put the S=4 top far above what the
       machine can lay out.
     - Cannot be built
     - Large arrays sit in macros behind the RAM wrappers. The layout runs the
       S=4 build and the README says whether whole or by unit.
     - ``make synth`` cell counts
   * - The chapter's prose labels 13 octal as the forward polynomial while its
       Fig. 3.3 table is feedback 1+D^2+D^3 and feed-forward 1+D+D^3.
     - Wrong code
     - The table is followed everywhere.
     - Model encoder test against every row of Fig. 3.3, trellis table test
   * - An LLR packet arrives before its descriptor, because the stream and APB
       are not ordered, is dropped as unknown, and its job then waits forever.
     - Hang
     - A start-of-packet beat is held while no job waits for input.
     - ``frame_before_desc``, loader unit testbench
   * - A job is aborted before its packet arrives and its tag is reused. The
       stale packet then fails the jobs in between and loads into the new job.
     - Data corruption
     - The tag of a job aborted before its packet started is reserved, and
       descriptors with it are rejected, until that packet is dropped or a
       later job's packet starts.
     - ``tag_reuse_after_abort``
   * - The job record lacks the CRC polynomial, so a second pass running while
       the next job decodes uses the next job's polynomial.
     - Wrong CRC in the completion
     - The polynomial is part of the job record.
     - ``pair_crc_polys``
   * - After a reset in mid-output, a receiver that was not reset cannot tell
       the stale beats from the next packet with the same tag.
     - Data corruption at the receiver
     - The output TUSER carries a start-of-packet bit, and a receiver discards
       an unfinished packet when it sees it.
     - ``reset_mid_traffic``
   * - A lane's last window of two trellis steps (``M mod W = 2``, for example
       K=544 at 16 SISOs) stores backward metrics only two steps from the
       lane-boundary value. Their spread is not bounded by the three-step
       argument, so the next half's compares in the window before could pass
       the range of modulo metrics.
     - Data corruption
     - Every backward vector is normalized to its minimum and limited to
       ``3*DELTA`` before it is written to the boundary metric store. A z3
       proof bounds the first two compares of every window from every kind of
       start, and the three-step argument the rest.
     - ``make formal`` (``dv/formal/metric_bound``), model bound sweep over
       every legal K at every (S, W), ``bound_two_step_window`` at three
       builds, SISO checker on every compare and every store write, SISO unit
       testbench limit check
   * - Two jobs with different tags are aborted before their packets. The
       stale packet of one is dropped, which ends the reservation of the other
       tag as well, so the other tag is accepted again and its stale packet is
       placed into the new job, which returns the old block's bits.
     - Data corruption
     - Each reservation ends on its own. A dropped stale packet frees only its
       own tag, and a packet placed for the expected job frees every
       reservation, all of which belong to older jobs.
     - ``tag_reuse_two_aborts``, loader unit testbench
       (``two_tags_aborted_*``), register unit testbench
       (``reserved_tags_apart``)

SISO stores in register files
-----------------------------

Each SISO's window buffer and alpha stack moved from flops into one-read
one-write register-file macros. Before its RTL, the planned change was worked
through for the cases and open questions below.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Only the default build would run on the macro path, so a wrong address
       or bit mapping at another window length or LLR width would go unseen.
     - Data corruption
     - Decode tests run on the macro build's wrappers and behavioural macro
       models at two builds with 32-row and 64-row stores and LLR widths 6
       and 8.
     - ``make test-macros`` at (4, 32, 6) and (8, 64, 8)
   * - The planned macro counts hold only at W=32 and LLR_WIDTH=6.
     - Area
     - The counts per window length are given in the microarchitecture
       document.
     - ``make synth`` macro counts
   * - At W=16 a 16-row store fills less than half of the smallest 32-row
       register file.
     - Area
     - Only stores of 32 rows or more go to macros, so W=16 keeps its flops.
     - No run at W=16. The rule is a parameter check in ``htd_ram_1r1w``.
   * - Open question: may the next job's first window overwrite the stores
       while the previous job's last backward pass still reads them?
     - None found
     - The macros keep the flop array's behaviour (registered read, a read of
       the address written in the same cycle returns the old contents), so
       the schedule is unchanged and the bit-exact tests decide.
     - ``stop_no_bubble``, ``uc1_throughput``, ``make test-macros``
   * - Open question: is the write side driven from flops, so the macro setup
       time does not fall on the forward ACS loop?
     - Timing
     - The alpha stack is written from the alpha register, not from the ACS
       output.
     - ``make synth`` slack

Backward acquisition
--------------------

The backward acquisition of every half changes the SISO schedule, the window
stores and the boundary metric store. Before its RTL, the cases below were
worked cycle by cycle through the planned pipeline. The first five rows are
faults, and the others are cases found sound.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - K=1056 at S=16, W=32 (windows of 16, 16 and 1 radix-4 steps). The last
       window's acquisition starts while window 1 still waits for the backward
       recursion and overwrites window 1's acquired vector, so steps 16 to 31
       of every lane decode from a vector one step off in every half. The
       same holds for every K with a last window of one to three radix-4
       steps and three or more windows (K=136 at S=4, W=16).
     - Data corruption
     - An acquisition waits until the window of the acquisition before it has
       loaded its result. This costs no cycle.
     - ``acq_short_windows`` at the default build and in ``make test-params``,
       SISO checker assertion that the acquired vector is never overwritten
       while a window waits for it
   * - The planned busy share of 93% counts cycles in which only backward
       passes run. If busy meant a lane taking in a step, the share would be
       192/231 = 83%, below the 85% limit.
     - Wrong figure
     - None needed. The interface specification defines ``STAT_SISO_BUSY`` as
       the cycles in which a SISO recursion holds a valid step, forward or
       backward, and the testbench counts it that way. The acquisition
       recursion is not counted.
     - ``uc1_throughput``
   * - An acquisition of 16 trellis steps does not fit the schedule. At W=32 a
       half takes 239 cycles against 232. At W=16 it covers a whole window,
       so no stored vector at its end exists, ``next`` is rewritten before it
       is read, three store banks are too few and the acquisition needs 9
       cycles per 8-cycle window.
     - Cannot be built
     - The acquisition is 8 trellis steps long, which meets the coding-loss
       limit. The planned fallback to 16 was dropped.
     - ``make perf``, ``uc1_throughput``
   * - At P=S lane S-1 reads a neighbour ``head`` buffer and store column that
       do not exist.
     - Minor
     - Lane S-1's neighbour inputs are tied to zero. Its result is never used.
     - ``make lint``, ``acq_p_sweep``
   * - The stored vector ``BA`` was described as taken after the steps above
       offset ``ACQ_STEPS``, one step early.
     - Minor
     - It is the vector at offset ``ACQ_STEPS``, once the offsets ``W/2-1``
       down to ``ACQ_STEPS`` have been processed, in the model and the RTL.
     - SISO unit testbench and every top-level test against the model
   * - Short next window. K=544 at S=16, W=32 and K=528 and K=264 at S=8,
       W=64 (windows of 16 and 1, or 32 and 1, radix-4 steps). The first
       window's acquisition covers the single step from ``B0(p+1)`` or the
       tail metrics and loads in time.
     - None found
     - None needed
     - ``corner_k544``, ``acq_short_windows``
   * - W=16 with ``ACQ_STEPS`` = 4. ``next`` is read 7 cycles after the window
       starts, before the next window rewrites it at 8. A store bank is reused
       after 6 cycles of backward pass, within the 8 available. The
       acquisition takes 5 of every 8 cycles. Write-back routing lives 31 of
       the 32 cycles the store allows.
     - None found
     - None needed. The routing margin of one cycle is asserted by the
       network checker on every write-back.
     - ``make test-params`` at (4, 16, 5), ``acq_short_windows``,
       ``acq_p_sweep``
   * - P=1. K=40 at W=16 (windows 8, 8, 4), W=32 (16, 4) and W=64 (one window),
       and K=48. Each non-last window acquires over the next window from a
       stored ``BA`` or from the tail metrics. ``BA(0)`` and ``B0`` are written
       and never read.
     - None found
     - None needed
     - ``corner_k40_p1``, ``acq_p_sweep``
   * - A change of P between jobs (K=6144 with P=16, K=40 with P=1, K=1008
       with P=8). A job reads stored vectors only from half 2 on, and each was
       written by half h-2 of the same job, so no vector crosses jobs.
     - None found
     - None needed
     - ``corner_p_change``, ``acq_p_sweep``
   * - P < S. Lane P-1 takes the tail metrics for its last window and for an
       acquisition that ends at the block end, and never reads ``B0(P)``. Idle
       lanes write only their own store columns, which no active lane reads.
     - None found
     - None needed
     - ``acq_p_sweep``, ``mixed_random``
   * - An abort in the cycle an acquisition reads its start vector, in the
       cycle a stored vector is written, and while an acquisition runs. The
       flush clears every valid bit and the queue. A write in the flush cycle
       lands in rows that the next job rewrites in its halves 0 and 1 before
       it reads them.
     - None found
     - None needed
     - ``acq_abort_flush``, ``soak_random``
   * - Boundary store at K=6144 (P=16, W=32) and K=1024 (P=16, W=64). 12 reads
       and 13 writes per half at least four cycles apart, and every read
       returns half h-2's vector, from the other bank for ``BA(0)`` and
       ``B0``.
     - None found
     - None needed. The SISO checker asserts that no two store writes fall in
       one cycle.
     - ``uc1_throughput``, ``uc2_bitexact``, SISO unit testbench
   * - Cycle budget at K=6144, P=16, W=32. The gap is 39 cycles, a half
       takes 231 cycles (limit 232), and completions are 2772 cycles apart at
       six iterations (limit 2900).
     - None found
     - None needed
     - ``uc1_throughput`` (``make test``, ``make test-long``)
   * - Metric bound with acquisition starts, including an acquisition of one
       radix-4 step followed by the window's backward pass.
     - None found
     - None needed. The pair is one backward recursion from a stored vector,
       all zero or the tail metrics, which the z3 start checks cover.
     - ``make formal`` (metric bound), model bound sweep in ``make test``

Job ring read ports
-------------------

The job ring stopped exporting its 16 descriptors. The controller and the
loader read the slot they need through registered read ports that read ahead,
the geometry of a job (P, M and the last radix-4 step) is stored at push, and
the loader drives its handover and tail outputs from flops. Before the RTL,
the cases below were worked cycle by cycle through the plan of the change. The
first two rows are faults, and the others are cases found sound.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An abort write of tag t in the cycle in which a ``sop`` beat cuts the
       loading job with tag t. The ring flags reach the loader, the loader
       raises the input error, and the ring must drop that job from the
       abort's candidates and pick another one, all in one cycle. With the
       common port budget on both units the chain has no time of its own.
     - Timing
     - The placement events keep their cycle, because the specification fixes
       both outcomes in that cycle. ``syn/constraint.sdc`` gives the ring's
       placement event inputs a named budget that follows from the loader's
       output budget.
     - ``abort_at_sop_cut``, ``abort_at_input_error``, ``make synth``,
       ``make pnr-interfaces``
   * - Reset in the cycle of a take with the new handover valid flop outside
       the reset. A 1 after reset takes a job that does not exist.
     - Hang, data corruption
     - Every new control flop of the loader and the controller is reset. The
       data registers have no reset: the read ports of the ring, the
       controller's copy of the next entry (``next_entry_q``) and the loader's
       tail register (``loader_siso_tail``). Each is written before it is
       used.
     - ``reset_at_take``, ``make gate-reset``
   * - K=6144 at S=4. The geometry at push must cap P at the build's SISO
       count and size M and the last step for it.
     - None found
     - None needed. The package function takes the build's ``NUM_SISO``, and
       ``blk_len_t`` and ``step_t`` are sized for it.
     - ``p_change_back_to_back`` at the further builds, ring unit testbench
   * - Abort of the next job in its take cycle, and in the cycle before, in
       which the controller's read port registers its slot. The abort changes
       only the flag, which the controller selects from the ring's flag vector
       by its own slot flop, so it is seen in the cycle it is today.
     - None found
     - None needed
     - ``abort_next_at_take``
   * - The controller's read port addresses the slot before the take. The
       handover side flips only after a take, the ready is low in the cycle
       after a take, and a side's slot is written at its load start, at least
       seven cycles before the side is loaded. A live slot's descriptor never
       changes.
     - None found
     - None needed. The controller checker asserts the slot's stability and
       the ring checker the port's contents.
     - Bound checkers in every top-level test
   * - A push into a slot freed in the cycle in which the next slot is read,
       with the ring full and one short of full. A push in the retire cycle
       sees the full ring and is refused. A push in the cycle after writes the
       freed slot, which only the loader's port can address, and the bypass
       gives the entry in the cycle the job becomes expected.
     - None found
     - None needed
     - ``push_at_free_read``
   * - The loader's pointer advancing in consecutive cycles (rejected jobs,
       queued aborts and the input errors before a later job's packet), a push
       in the cycle the pointer reaches the tail or the cycle after, the wrap
       from slot 15 to slot 0, and the first cycles after reset.
     - None found
     - None needed. The next-slot register is written at every edge, and the
       loader uses it in the cycle after an advance.
     - ``frame_later_job``, ``frame_rejected_desc``, ``mixed_random``,
       loader unit testbench
   * - Back-to-back jobs whose P changes (K=40 after K=6144 and the reverse),
       and a completion FIFO held full in the cycle of a take. No per-job
       state is shared between the two jobs, and the take does not depend on
       the retire.
     - None found
     - None needed
     - ``p_change_back_to_back``, ``comp_full_at_take``
   * - The tail register. The configuration of a new job changes in the cycle
       of its first half start, and the tail unit computes its first step one
       cycle later, when the register already holds the new side's tail.
     - None found
     - None needed
     - ``uc1_throughput``, ``corner_p_change``
   * - Port cycles. The placement events stay decided in their cycle,
       ``llr_tready`` is unchanged and the geometry is written from the staging
       registers in the access cycle of the push, so no cycle of
       ``doc/interface.rst`` moves.
     - None found
     - None needed
     - Every top-level test pinned to the cycle

Loader events from flops
------------------------

The loader's events to the job ring (finish, tag reservation, end of one or
every reservation, unknown packet) were decided from the ring's flags of the
same cycle and applied by the ring in that cycle, which made a combinational
round trip through both units. The fix of the earlier section gave that chain
a budget of its own, and the loader's layout missed it. Now the loader keeps
every decision in its cycle, writes the events into one register, and the
ring applies them in the next cycle. An abort write in the cycle of a decided
input error completes the job ABORTED, and reserves its tag when the job had
placed no beat. Before the RTL, the plan of the change was worked cycle by
cycle against the requirements and the interface. The first six rows are
faults in the plan and its specification text, and the others are cases found
sound.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An abort write in the loader's decision cycle of an input error. The
       plan gave every abort of a loading or reached job a finish two cycles
       after the write, but the ring converts this one a cycle after it, so
       ``irq`` and the start of a passed-over job's reservation were stated a
       cycle late.
     - Specification
     - The job flow gives one cycle after the write for this meet, and the
       reservation starts in the cycle of the ABORTED completion.
     - ``abort_sweep_input_error``, ``abort_sweep_later_tag``
   * - A later job's packet passes over a job rejected at push. The plan tied
       the placement into the matching job to the finish of the last job
       passed over, and a rejected job has no finish in that sequence, so the
       placement and the end of every reservation were stated a cycle early.
     - Specification
     - The interface counts the loader's steps. Every job before the matching
       one takes a step, rejected and aborted jobs included, a failed job
       completes in the cycle after its step, and the beat is placed in the
       cycle after the last step.
     - ``later_tag_with_rejected``
   * - Placements tied to a completion. The ``sop`` beat of a cut "starts a
       new placement after its completion", and a queued aborted job is
       completed "in a cycle of its own". With the finish a cycle after the
       step, both read two ways, and an abort of the next job or a push of a
       reserved tag then differs by a cycle.
     - Specification
     - The cut ``sop`` is placed again from H + 1, the cycle of the cut job's
       completion, and a queued aborted job is failed in a step of its own and
       completes in the cycle after.
     - ``sop_cut_abort_next``, ``tag_reserve_stale_sweep``
   * - A one-beat packet for the expected job with an abort in its placement
       cycle. If "placed no beat" ignored the beat of that cycle, the tag would
       be reserved in the cycle that ends every reservation.
     - Specification, tag wrongly reserved
     - The beat of the placement cycle counts, so a one-beat packet never
       reserves its tag. The loader sets the event's no-beat bit only for a
       job passed over for a later job's packet. A reservation and the end of
       every reservation come from different loader steps and never meet.
     - ``tag_reserve_one_beat``
   * - The rest of a packet dropped after its input error. The interface did
       not say whether it sets ``STATUS.UNKNOWN_PACKET``, and the new meet
       would let an ABORTED job set it, which the abort rules forbid.
     - Specification
     - The drop after an input error never sets ``STATUS.UNKNOWN_PACKET``.
     - ``abort_sweep_input_error``
   * - The set of ``STATUS.UNKNOWN_PACKET`` and a ``STATUS`` write that clears
       it in one cycle had no stated outcome, and the strobe rule of
       ``STATUS`` was not stated.
     - Specification
     - The set wins, as the register file already did, and writes honour the
       strobes on ``STATUS``.
     - ``reg_status_clear_at_set``, ``reg_status_strobes``
   * - Abort writes of the loading job from two cycles before its input error
       to the cycle after, for every kind of input error. A write up to the
       cycle before the decision is seen by the loader, one in the decision
       cycle is converted by the ring, and one in the application cycle meets
       the finish, which wins. No job finishes twice, because the loader's
       pointer has left the job when its flag becomes visible.
     - None found
     - None needed
     - ``abort_sweep_input_error``, ``abort_at_input_error``,
       ``abort_at_sop_cut``
   * - A push of a reserved tag in the cycles around the reservation. A push
       in the cycle the reservation starts is accepted, one after it is
       rejected. For a job that the loader has already reached, the first
       access after its abort write is now accepted where it was rejected, so
       a stale packet could load into that new job. This needs a push of a tag
       whose job has not completed, which the interface already rules out.
     - None found
     - None needed
     - ``tag_reserve_stale_sweep``, ``later_tag_with_rejected``
   * - A loader finish while the completion FIFO holds 16 entries. The ring
       applies the event regardless, and the completion waits in its slot.
     - None found
     - None needed
     - ``reg_fifo_full_decoded``, ``comp_full_at_take``
   * - Reset in the cycle in which an event is decided or applied. The event
       register is reset with the ring, so the event is lost together with
       the slots, the FIFO and the reservations. No test resets in exactly
       these cycles.
     - None found
     - None needed
     - ``reset_mid_traffic``, ``make gate-reset``

Loader layout without its RAMs
------------------------------

The loader's layout at S=4 holds eight ``fakeram7_256x256`` macros of the
channel buffer. Its last layouts reached the registers 244 ps (BC) to 442 ps
(WC) after the clock edge, hold repair padded the decoder's own ``llr_t*``
inputs until they missed setup, and detailed routing grew past 20 GiB. The
plan was to lay the loader out without its ``htd_ram_1rw`` instances, as the
flow does for the RAMs of ``htd_ext_mem`` and the lanes of the SISO array, and
to lay the RAM out once as its own block. The plan was worked through against
the requirements and the flow scripts before any run, and it was dropped for
a layout of the whole loader with its macros placed by hand on a smaller die.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The requirements allow a block to be laid out unit by unit only past
       40,000 cells, and the loader has about 28,300. The cut would also leave
       the 3,152 nets between the loader and its RAMs routed in no layout.
     - High
     - The loader is laid out whole, with its settings in
       ``syn/blocks/htd_llr_loader.mk``.
     - ``make pnr BLOCK=htd_llr_loader``
   * - The RAMs sit one level down, in ``u_chan_buf``, and the cut script
       exposes only direct instances of the laid-out module before any
       flattening. The cut would have found nothing and laid out the loader
       with its eight macros again, without an error.
     - High
     - Dropped with the plan. A cut that finds no instance of a listed module
       would have to fail.
     - A scratch run of the flow's cut step on the loader
   * - ``make pnr-interfaces`` assembles a cut unit from its direct instances
       only and had no layout entry for the loader's RAMs, so the RAM outputs
       would have been left open in the assembled netlist.
     - High
     - Dropped with the plan
     - None
   * - At the default utilization the RAM block's core is about 83 um square,
       smaller than its 84 um macro.
     - High
     - Dropped with the plan
     - None
   * - The read address would have crossed two blocks in one cycle (the QPP
       generator's issue flop, the loader's read and write selects, the RAM),
       which the per-block budgets do not cover.
     - Medium
     - Dropped with the plan
     - None
   * - The 55.12 ps minimum delay on the RAM inputs and on the loader's read
       data inputs. Every RAM input is reached through at least one gate from
       a flop, and no decoder port reaches a RAM pin without a register, so the
       bound holds.
     - None found
     - None needed
     - None

Stale packets of jobs aborted while queued
------------------------------------------

A job aborted while queued reserved its tag at the loader's step for it, and
only a placed ``sop`` beat could end the reservation. With no job in the
engine the stale ``sop`` was never placed, and when the stale packet came
before the loader's step its drop went before the reservation, so in both
cases every later push of the tag was rejected and, in the first, the input
stream stopped. Now a packet belongs to the oldest job not yet stepped with its
tag, a packet of an aborted job or with a reserved tag is dropped whether or
not a job waits, a job whose stale packet went first reserves nothing, and the
ring exports its reserved-tag flops to the loader (``ring_loader_reserved``).
Before the RTL, the plan of the change was worked cycle by cycle against the
requirements and the interface. The first two rows are the faults that led to
the change, the next six are faults found in the plan, and the others are
cases found sound.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Push tag 42 alone and abort it before any beat. Its stale packet
       arrives after the loader's step. No expected job exists, so the
       ``sop`` waits at the head for good, the reservation never ends and
       every push of tag 42 is rejected.
     - High, hang
     - A stale ``sop`` is placed and dropped without an expected job or a
       free side, which ends the reservation.
     - ``stale_after_abort``, ``stale_drop_push_sweep``, unit test
       ``stale_no_job``
   * - X (tag 1) and Y (tag 2) queued, Y aborted, Y's stale packet arrives
       before X's. It is dropped at once, and the loader's step for Y after
       X's last beat reserves tag 2 with nothing left to end it.
     - High, legal pushes rejected
     - The aborted job claims its stale packet until its step, and a job
       whose stale packet was dropped reserves nothing.
     - ``stale_ahead_of_older``, unit test ``stale_claimed_ahead_of_live``
   * - The plan let a push see a reservation a cycle after the loader. A push
       of the aborted tag in the first APB access after the abort of the
       expected job was accepted. If that job was aborted in turn, one
       reserved flop stood for two stale packets, and the second one loaded
       into a later legal job with the tag.
     - High, stale packet loads
     - The push check ORs the reservation made in the push cycle into the
       reserved flops, so a push sees it in the cycle of the ABORTED
       completion, as the loader does.
     - ``stale_arrival_sweep``, ``stale_drop_push_sweep``, unit tests
       ``reserve_in_push_cycle`` and ``meets_error_in_push_cycle``
   * - The plan allowed the upstream block to withhold the packet of an
       aborted job. The engine cannot tell that packet from the next one with
       the tag, so a later packet sent ahead of its descriptor is dropped and
       its job waits for input.
     - High, lost packet
     - The interface requires one packet for every descriptor that is not
       rejected, aborted jobs included, and states what happens otherwise.
       The README lists the limit.
     - None, a rule of the interface
   * - The plan scanned for the owner of a packet from the expected job,
       which the interface defines as neither finished nor aborted. In the
       step for an aborted job, its own stale ``sop`` at the head would find
       no owner, be dropped as unknown, and the step would reserve the tag in
       the same cycle, leaving it reserved.
     - Medium
     - The scan starts at the loader's pointer, the job of its next step, and
       the interface speaks of jobs not yet stepped.
     - ``tag_reserve_stale_sweep``, ``sop_cut_abort_next``, unit test
       ``stale_in_step_cycle``
   * - The target of a skip is aborted while the beat is held. The plan did
       not say whether the beat is claimed again, and a kept claim would load
       the packet into a job that then completes as a queued abort.
     - Low
     - A held beat is judged again in every cycle. An abort with access cycle
       X stops the skip, and the beat is dropped in X + 1 as the target's
       stale packet.
     - ``stale_held_skip``, ``later_tag_with_rejected``, unit test
       ``skip_to_aborted``
   * - The interface said that the steps of rejected and aborted jobs place
       no ``sop`` beat, and a stale ``sop`` can now be dropped in them, so
       one event can carry a reservation and the end of another tag's
       reservation, or of the same tag's.
     - Low
     - The sentence now says that no beat is placed into a job. A
       reservation wins over the end of the same tag's reservation in the
       loader's view and in the ring.
     - Unit test ``stale_free_and_reserve``
   * - The mark of a job whose stale packet was dropped is set in the cycle
       of its step, when the ``sop`` is at the head in that cycle. With no
       priority, a stale mark could outlive its job and let a later job in
       that slot skip its reservation.
     - Low
     - The clear at the step wins, and the marks are reset.
     - Unit test ``stale_in_step_cycle``
   * - A packet that arrives before its descriptor, with a tag that is
       neither reserved nor a pending abort's, waits at the head as before.
     - None found
     - None needed
     - ``stale_drop_push_sweep``, checker assertion ``a_sop_held_without_job``
   * - Rule of the end of every reservation: a tag is reserved only at the
       loader's step for its job, so every reservation belongs to an older
       job whose packet comes ahead of the one placed into the expected job.
     - None found
     - None needed
     - ``tag_reserve_one_beat``, ``tag_reuse_two_aborts``
   * - One-beat and malformed stale packets, a stale ``sop`` that cuts a
       loading job, rejected pushes between jobs, a full ring and a reset
       during a drop or a skip.
     - None found
     - None needed
     - ``soak_random``, ``sop_cut_abort_next``, unit tests

Lane start select from flops
----------------------------

The lanes of the SISO array load their forward start metrics (``alpha_init``)
from the array's lane boundary flops, selected by the code and
``first_of_code`` of ``ctrl_half_cfg``. Where the lanes are laid out as blocks
of their own, that select made a path from an input port of the array's shared
part to an output port, with 520 ps of the period, and its layout missed
setup on it. The select now comes from two flops loaded from ``ctrl_half_cfg``
in every cycle, so it follows a half start one cycle late. Before the RTL, the
plan was worked cycle by cycle against the requirements, the microarchitecture
and the interface. No case failed. The first ``alpha_load`` of a half comes
at least four cycles after its ``ctrl_half_start``, because the first read is
issued from a register and arrives through the three-cycle read path, so the
one late cycle is never seen.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - Half switch within a job, and a job switch with a change of P (K=40
       at P=1, then K=6144 at P=16), where a load in the start cycle would
       start lanes 1 to 15 from an older job's metrics.
     - None found
     - None needed
     - Checker assertion ``a_alpha_init_select``, ``uc1_throughput``,
       ``mixed_random``
   * - Early stop after half 0 or after an odd half, then the next job.
     - None found
     - None needed
     - ``a_alpha_init_select``, ``stop_crc``, ``stop_agree``
   * - Shortest halves (K=64 at P=2 and W=16) and K=40 at P=1, where lane 0
       takes the constant start and the other lanes are idle.
     - None found
     - None needed
     - ``a_alpha_init_select``, ``corner_k40_p1``
   * - An abort or ``ctrl_dp_flush`` in mid-half, or in the cycle after a job
       start, and reset in mid-operation. The flush clears every valid step,
       the flops reload in every cycle, and ``first_of_code`` masks the
       boundary flops in halves 0 and 1.
     - None found
     - None needed
     - ``a_alpha_init_select``, ``soak_random``, ``reset_mid_traffic``
   * - The write of the boundary flops still uses the code of its own cycle.
       It happens at the end of a half's forward pass, before that half's last
       write-back and so before the next half start, and the half two later
       reads with the same code.
     - None found
     - None needed
     - Bit-exact extrinsics of every half in every top-level test
