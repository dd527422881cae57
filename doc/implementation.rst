Implementation
==============

The design is synthesized for ASAP7 at 384 MHz (period 2604 ps). We lay out
the S=4 build, which is far above the 40,000 cells that the requirements let
one layout take, so the layout is done unit by unit and the blocks are then
timed together. Gate-level simulation runs on the synthesized S=4
netlist. None of these targets runs in CI, and every figure below is from the
RTL of this release unless it says otherwise.

Synthesis
---------

``make synth`` synthesizes the whole design and times it at the slow corner on
the data pins before placement. ``make synth NUM_SISO=4`` does the same for
the S=4 build. The design is flattened, so the cell counts cover the whole
top.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - S=16
     - 669,079
     - 71,807
     - 191
     - +128.5
   * - S=4
     - 283,195
     - 33,954
     - 37
     - +110.6

Synthesis of the S=16 build peaked at 3.9 GiB of memory in Yosys and took
44 minutes beside a layout. The S=4 build took 15 minutes and 1.5 GiB.

The worst path of both builds is the APB read feed-through to
``apb_prdata`` (from ``apb_pwrite`` at S=16 and ``apb_pstrb`` at S=4). The
worst path inside ``htd_regs`` and its job ring has +593.6 ps at S=16 and
+617.8 ps at S=4, and the worst in ``htd_llr_loader`` +1230.2 ps and
+1285.3 ps, so the loader's events, its reserved-tag input and the ring's
inputs meet the common budget.

The timing step also runs OpenSTA's ``check_setup`` for unconstrained
endpoints, unclocked registers, multiple clocks, combinational loops and
generated clocks, and the report fails on any problem it lists. It was clean
at both sizes.

Cells, flops and macros per unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flops and macros per unit come from ``make synth``. Its combinational cells
carry no unit name, because the design is flattened. Cells come from
synthesis of each unit as a block (``make pnr BLOCK=<unit> PNR_STEP=synth``,
with ``PNR_NUM_SISO=16`` for the default build), where no logic is optimized
across unit boundaries. They add up to more than the flattened design
(901,355 against 669,331 at S=16, 336,748 against 279,490 at S=4).

Note the following when reading the table:

- The S=16 cells of the shared part of the SISO array are from the RTL before
  the acquisition control flops were reset, and were not taken again.
- The S=16 cells of ``htd_llr_loader`` and ``htd_regs`` are from the RTL
  before the stale-packet rule (the reserved-tag input of the loader and its
  owner pick), and were not taken again.
- The SISO array is its shared part plus S lanes, and ``htd_ext_mem`` is its
  shared part plus two extrinsic RAMs and four hard-decision buffers.
- The cells of ``htd_ext_mem`` are from before its RAMs were cut with their
  own ports (see Notes on blocks).
- The flattened netlist has 10 (S=16) and 14 (S=4) flops whose names carry no
  unit, the three of the reset synchronizer among them.

.. list-table::
   :header-rows: 1

   * - Unit
     - S=16 cells
     - S=16 flops
     - S=16 macros
     - S=4 cells
     - S=4 flops
     - S=4 macros
   * - ``htd_crc``
     - 39,886
     - 5,091
     - 0
     - 18,214
     - 2,309
     - 0
   * - ``htd_ext_mem``
     - 105,789
     - 14,466
     - 16
     - 92,333
     - 12,932
     - 12
   * - ``htd_iter_ctrl``
     - 1,577
     - 281
     - 0
     - 1,490
     - 282
     - 0
   * - ``htd_llr_loader``
     - 80,836
     - 7,907
     - 96
     - 29,413
     - 3,013
     - 8
   * - ``htd_output``
     - 6,784
     - 641
     - 0
     - 5,195
     - 637
     - 0
   * - ``htd_perm_net``
     - 41,841
     - 5,620
     - 3
     - 15,983
     - 3,058
     - 0
   * - ``htd_qpp_agu``
     - 4,348
     - 580
     - 0
     - 2,865
     - 281
     - 0
   * - ``htd_regs``
     - 19,305
     - 2,655
     - 0
     - 19,591
     - 2,670
     - 0
   * - ``htd_reset_sync``
     - 8
     - \-
     - 0
     - 8
     - \-
     - 0
   * - ``htd_siso_array``
     - 600,981
     - 34,555
     - 76
     - 152,970
     - 8,759
     - 17
   * - one ``htd_siso`` lane
     - 34,233
     - 1,912
     - 3
     - 34,233
     - 1,912
     - 3

Layout
------

The S=4 top has about 282,000 cells, far past the 40,000 that the
requirements let one layout take, so it is laid out unit by unit. Plain
``make pnr`` runs the whole sign-off of the S=4 build in this order:

#. Every block of ``PNR_BLOCKS`` is laid out from ``syn/config.mk``, the
   block's own settings in ``syn/blocks/`` and ``syn/constraint.sdc``, with
   sign-off timing at both corners (``syn/pnr_blocks.py``). Blocks run side
   by side as long as the peak memories listed for them in that script add up
   to no more than ``PNR_MEMORY_GIB`` (20 by default), longest first, with
   ``PNR_CORES`` threads each (4 by default). A block that fails does not
   stop the others.
#. ``make pnr-report`` checks the records and reports of every block.
#. ``make pnr-interfaces`` times the assembled top (see Assembled timing).
#. ``make synth NUM_SISO=4`` synthesizes the S=4 top, and ``make gate-reset``
   and ``make gate-test`` run on its netlist (see Gate-level checks).

The target fails when any step fails, so it fails whenever a layout misses a
criterion. ``make pnr BLOCK=<unit>`` (with ``BLOCK_PARAMS`` for a
parameterized block) lays out one block alone.

The blocks are the top-level units, the SISO array as one ``htd_siso`` lane
plus the array's shared part, and the hard-decision and extrinsic RAMs of
``htd_ext_mem`` on their own. A lane keeps its window buffer and alpha stack,
which are register-file macros. The four lanes of the S=4 array are one
layout, and so are the two extrinsic RAMs and the four hard-decision RAMs.

Before the flow starts on a block, ``syn/inputs.py`` records a hash of every
source file of the block's hierarchy and of the settings and scripts the flow
reads. ``make pnr-report`` and ``make pnr-interfaces`` fail when a block has
no record, when a file that several blocks read has different hashes, or when
a recorded file differs from the work tree, so the layouts of one tree stand
for the sources of the commit that is checked out.

A block meets when every net is routed, DRC is clean, ``check_setup`` lists
no problem, no setup, hold, recovery or removal slack is negative at WC or BC,
and no slew or capacitance limit is violated. One parasitics file, extracted
with the platform's RC values, serves both corners. The sign-off counts the
nets that OpenROAD's ``design_is_routed`` lists as unrouted, and the open
nets, which OpenSTA's ``report_parasitic_annotation`` lists as drivers whose
extracted network misses a load pin, and fails when either count is not
zero or cannot be read. ``make pnr-report``
prints one row per laid-out block and fails on a missing report or section,
a report older than the block's final layout or a missed criterion.

Constraints
~~~~~~~~~~~

The logic outside a block may use 40% of the period before every input and
after every output, with no exception. The loader's events to the job ring
leave a register and the ring applies them a cycle later, so no chain crosses
two blocks within a cycle.

Every data input of a unit is driven by a flop of another unit on the same
clock tree. Its minimum delay is therefore 55.12 ps, the sum of two lower
bounds at the fast corner:

- 32.22 ps, the fastest clock-to-output of an ASAP7 flop
  (``DFFHQNx1_ASAP7_75t_R``, CLK rise to QN fall at 5 ps clock slew and
  0.72 fF, the smallest entry of its table in the BC Liberty of the
  sequential cells)
- 22.90 ps, the earliest clock arrival in the single-port layout of
  ``htd_reset_sync`` (column ``clk_bc_min`` of ``make pnr-report``), the
  smallest of the blocks whose flops drive other units

The two-port synchronizer that the top instantiates, laid out for this
release, reaches its first flop at 22.78 ps. With it the sum of the two bounds
is 55.00 ps, 0.12 ps under the constraint. The other blocks that drive units
and were laid out on this RTL reach theirs at 60.12 ps (``htd_qpp_agu``) or
later. ``make pnr-interfaces``
times hold between blocks with the real clock arrivals instead (see Assembled
timing).

The decoder's own inputs (APB, LLR stream and ``hard_tready``) are driven from
outside the IP and keep a zero minimum delay, and so do the outputs. The
``rst_n`` of a unit is the synchronized reset, timed by recovery and removal
checks from a zero minimum delay.

Results
~~~~~~~

The cells of a laid-out block are those of its final layout, with hold
buffers and without fill and tap cells. Peak memory is the largest resident
memory of one step of the flow, which ``make pnr-report`` reads from the flow
logs. Every block was signed off with ``check_setup`` and the router's count
of unrouted and open nets, on two to six cores each, several at a time with
their peak memories adding up to at most 20 GB. Ten blocks were laid out on
the files of this commit into one tree, by the same per-block command that
``make pnr`` runs, and their input records match this commit. The rows of
``htd_siso``, ``htd_regs`` and the 24 x 128 RAM are from the release before,
whose tree is not kept, and were not laid out again, so their records were
not checked against this commit. None of the files that changed since then is
in their hierarchies or settings. The eight blocks whose inputs did not
change and that were laid out again gave exactly the figures of their earlier
layouts. Plain ``make pnr`` was not run in one piece, and so
``make pnr-interfaces`` was not run (see Assembled timing).

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Routed
     - DRC
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Reset recovery / removal (ps)
     - Peak memory (GiB)
     - Result
   * - ``htd_reset_sync``, two ports
     - 25
     - 2.8
     - all
     - 0
     - +1358.7 / +17.3
     - +1469.4 / +6.0
     - +1527.3 / +6.0
     - 0.91
     - met
   * - ``htd_regs``
     - 20,291
     - 2665.5
     - all
     - 0
     - +56.1 / +45.3
     - +305.0 / +30.6
     - +984.9 / +40.0
     - 6.74
     - met
   * - ``htd_llr_loader`` (8 ``fakeram7_256x256``)
     - 41,371
     - 26776.5
     - all
     - 0
     - +265.9 / +66.2
     - +413.1 / +25.9
     - +976.4 / +67.0
     - 16.18
     - missed max slew (2 pins by 0.3 ps), sixth attempt
   * - ``htd_iter_ctrl``
     - 2,349
     - 278.3
     - all
     - 0
     - +162.5 / +14.0
     - +356.9 / +6.8
     - +1310.9 / +6.8
     - 1.29
     - met
   * - ``htd_qpp_agu``
     - 2,967
     - 389.3
     - all
     - 0
     - +1007.7 / +9.2
     - +1319.4 / +14.6
     - +1369.4 / +14.6
     - 1.36
     - met
   * - ``htd_perm_net``
     - 17,204
     - 2405.8
     - all
     - 0
     - +854.4 / +61.3
     - +1216.7 / +39.3
     - +1400.6 / +41.1
     - 5.53
     - met
   * - ``htd_siso`` (3 ``fakeregfile_64x64``)
     - 38,812
     - 5297.6
     - all
     - 0
     - +55.6 / +101.4
     - +822.6 / +23.4
     - no reset
     - 10.89
     - met
   * - ``htd_siso_array`` without its lanes (5 ``fakeregfile_128x64``)
     - 23,079
     - 3896.5
     - all
     - 0
     - +18.6 / +56.8
     - +274.5 / +7.3
     - +1041.7 / +65.4
     - 7.53
     - met
   * - ``htd_ext_mem`` without its RAMs
     - 3,960
     - 362.2
     - all
     - 0
     - +28.4 / +10.2
     - +284.5 / +20.9
     - +1184.1 / +20.9
     - 4.49
     - met
   * - ``htd_ram_1r1w`` 24 x 128, hard-decision buffer
     - 22,386
     - 2998.0
     - all
     - 0
     - +587.6 / +36.1
     - +1106.0 / +26.6
     - no reset
     - 6.86
     - met
   * - ``htd_ram_1r1w`` 768 x 60, extrinsic RAM (6 macros)
     - 2,001
     - 1846.6
     - all
     - 0
     - +756.2 / +72.2
     - +1121.8 / +24.0
     - no reset
     - 1.79
     - met
   * - ``htd_crc``
     - 19,810
     - 2680.4
     - all
     - 0
     - +901.3 / +49.7
     - +1244.5 / +36.3
     - +1235.6 / +39.1
     - 6.13
     - met
   * - ``htd_output``
     - 5,620
     - 700.0
     - all
     - 0
     - +1093.7 / +10.6
     - +1356.7 / +7.4
     - +1438.0 / +13.7
     - 2.15
     - met

``make pnr-report`` reads every block of the table and fails, as it must, on
those without a passing layout.

Notes on blocks
~~~~~~~~~~~~~~~

- ``htd_llr_loader`` is laid out whole on a core at 65% with an aspect ratio
  of 1.3, with the eight RAMs placed by hand in two rows and the logic between
  them (``syn/blocks/htd_llr_loader.mk``, ``syn/macros_llr_loader.tcl``,
  ``syn/pins_llr_loader.tcl``). Its third layout missed setup at WC by
  11.4 ps on a path from ``ring_loader_cur`` through the walker's start
  decision to ``remain_q``, on which hold repair had put 37 buffers, and max
  slew on 34 pins. The walker now forms the step from a job start beside the
  step from its held position and chooses between them last, and the repairs
  aim 30 ps inside setup and 20% inside the slew limit. The fourth layout then
  met setup (+224.5 ps at WC) and hold at both corners, and missed max slew on
  2 pins (337 ps) of a net that the placement after the last timing repair had
  lengthened. The fifth repairs slew and capacitance again after each timing
  repair, and missed max slew on 2 pins again (363 ps), because the
  legalization after the hold repair moved a hold buffer 37.5 um from its
  loads after that repair. Hold repair still puts about 8,000 buffers on the
  block, because the clock reaches the RAMs up to 405 ps after the edge at WC.
  The sixth legalizes the placement before it repairs slew again
  (``syn/repair_timing_llr_loader.tcl``). It had +69.2 ps of slew slack after
  global routing, and after detailed routing missed max slew on 2 pins by
  0.3 ps (320.3 ps), which is the loader's best layout. Detailed routing on
  eight threads took about 45 minutes and peaked at 16.2 GiB.
- The shared part of ``htd_siso_array`` met in its fifth layout, with the
  settings of the third and fourth (the five register files in one row by
  ``syn/siso_array_macros.tcl``, a buffer at every input port with its own
  buffer for the register-file loads by ``syn/siso_array_ports.tcl``, no
  buffer removal in timing repair and hold repair aimed at 20 ps). The
  fourth layout had missed setup at WC by 5.6 ps on a path from
  ``ctrl_half_cfg`` to ``alpha_init[27]``. Where the lanes are cut, such a
  path runs from an input port to an output port and has 520 ps of the
  period, and hold repair had padded its input net for the ``alpha_bound_q``
  registers. The select of ``alpha_init`` now comes from two flops (design
  review, "Lane start select from flops"). The worst setup path at WC is now
  ``ctrl_dp_flush`` to the lanes' ``head_wr_en``, another port-to-port path
  whose input net hold repair padded, with +3.8 ps after global routing and
  +18.6 ps after detailed routing. The earlier layouts had missed hold at BC
  on the register files' write-data pins, whose clock pins saw up to 336 ps
  of slew before the row placement, and max slew on 13 ports before the port
  buffers.
- ``htd_siso`` met in four iterations of detailed routing, in an earlier run
  on the lane RTL of this release. The earlier lane (three
  ``fakeregfile_32x46``, no acquisition) had missed hold at BC by 8.7 ps on
  the earlier constraints.
- ``htd_ext_mem`` was laid out again. Its earlier layout read every
  ``htd_ram_1r1w`` instance as a black box with the ports of the 768 x 60
  RAM, so its ports to the four 24 x 128 hard-decision RAMs had 60 data and
  10 address bits instead of 128 and 5. The earlier interface check
  (``make pnr-interfaces``) found the mismatch. The RAMs are now cut after
  elaboration with their own ports, and the die is sized for the 3,141 pins
  that this gives (5% utilization). The shared part has 3,132 cells at
  synthesis at S=4 and 8,853 at S=16. The cells of ``htd_ext_mem`` in the
  table of cells per unit are from before this change (2,463 cells in the
  shared part at S=4).
- ``htd_reset_sync`` was laid out again with the two ports that the top
  instantiates, where its earlier layout had the module's default of one.
- The 768 x 60 extrinsic RAM needs its macros in one row
  (``syn/macros_ram_768x60.tcl``), because the macro placer's two rows put
  180 ps of clock latency on them. It also needs a hold-buffer limit of 100%,
  because its inputs go straight to the write ports of six register files
  with a 50 ps hold time.
- ``htd_iter_ctrl`` was laid out again on this RTL, with the common 40%
  budget on every input. Before the job ring read ports it took all 16
  descriptors from ``htd_regs`` and computed the next job's geometry in the
  cycle of ``ctrl_next_cfg``, which missed setup by 26.3 ps with that budget.
  Now it reads one descriptor with its stored geometry from flops and drives
  ``ctrl_next_cfg`` from flops, and the block has less than half the cells.

Assembled timing
----------------

The blocks meet their port budgets one by one, but the budgets alone do not
make a path between two blocks fit one period, so ``make pnr-interfaces``
times the S=4 top assembled from the final layouts in OpenSTA. It runs in
three steps:

#. Yosys elaborates the top of the S=4 build (``rtl/htd.f``, ``syn/macros.f``
   and ``HTD_ASAP7_MACROS``) and writes a structural netlist in which every
   laid-out block is an instance (``syn/top_netlist.tcl``).
   ``htd_siso_array`` and ``htd_ext_mem`` become a level of their own that
   holds the cut layout (``u_shared``) and the lanes or RAMs, wired through
   the cut ports. The cut is made by ``syn/cut_blocks.tcl``, the script the
   flow runs, so the assembly and the layouts share one naming rule.
#. OpenSTA links that netlist with the final netlist (``6_final.v``) of every
   block and reads each instance's parasitics (``6_final.spef``) with
   ``read_spef -path``, so each of the four lanes and each RAM instance
   carries its own copy (``syn/top_sta.tcl``). It reads the cell and macro
   Liberty files of both corners with ``define_corners``, constrains the top's
   ports with ``syn/constraint.sdc``, propagates ``clk`` from the top port
   through each block's own clock tree, and takes the wires between blocks as
   ideal.
#. ``syn/report.py assembled`` reads the report of worst setup, hold,
   recovery and removal slack at WC and BC and of ``check_setup``.

The netlists are read from copies whose module is named after the layout,
because both RAM layouts name their module ``htd_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Layout
   * - ``u_reset_sync``
     - ``htd_reset_sync_NUM_PORTS_2``
   * - ``u_regs``, ``u_llr_loader``, ``u_iter_ctrl``, ``u_qpp_agu``,
       ``u_perm_net``, ``u_crc``, ``u_output``
     - the unit's own name
   * - ``u_siso_array/u_shared`` and ``g_lane[0..3]``
     - ``htd_siso_array`` and ``htd_siso``
   * - ``u_ext_mem/u_shared``
     - ``htd_ext_mem``
   * - ``u_ext_mem`` extrinsic RAMs (two)
     - ``htd_ram_1r1w_DEPTH_768_WIDTH_60``
   * - ``u_ext_mem`` hard-decision RAMs (four)
     - ``htd_ram_1r1w_DEPTH_24_WIDTH_128``

The target fails on a layout without its netlist or parasitics, an instance
that no netlist defines or a pin that its layout does not have, a warning
while a netlist is linked or parasitics are read, any problem that
``check_setup`` reports (an unconstrained endpoint among them), a negative
slack or a check without a path at either corner, and a report that is
missing or cut short. A pass is the reader's ``result met`` line, printed
only after it has read a clean ``check_setup`` and all eight slacks.

Each failure was shown on a top reduced to the four blocks laid out on this
machine (``htd_reset_sync_NUM_PORTS_2``, ``htd_qpp_agu``, ``htd_output`` and
the 768 x 60 RAM), outside the repository. The reduced top met, and it failed
as listed with a block missing, a parasitics file removed, an instance left
unlinked, an extra pin, a 500 ps clock (-507.3 ps of setup at WC) and the
output delays removed (151 unconstrained endpoints). In it the Yosys netlist
of the full top took 117 MB and 8 s, and OpenSTA 348 MB and 18 s.

The full top has not been timed on this RTL, because three of its thirteen
layouts (``htd_siso``, ``htd_regs`` and the 24 x 128 RAM) were not laid out
again into the tree of this commit, so its peak memory is not known.

The check that this target replaced timed each connection between blocks
from the port times of each layout. On the layouts of the RTL before the job
ring read ports, it found all 1,248 job ring connections from ``htd_regs``
into ``htd_iter_ctrl`` short of setup by 52.6 ps to 145.4 ps, because the
ring outputs arrived up to 406.4 ps after the edge at WC while
``htd_iter_ctrl`` was laid out with 10% of the period (260.4 ps) on those
inputs. The ring now leaves ``htd_regs`` through registered read ports, and
every unit input has the common 40% budget. The other connections of the
2,848 that it timed met setup with at least 235.4 ps and hold with at least
32.0 ps, but 197 connections into the extrinsic RAMs were timed at a slew
that their driver does not give.

Gate-level checks
-----------------

Both checks run on the netlist that ``make synth`` writes for the same
build. ``make gate-reset`` ran on the S=4 netlist of this RTL. ``make
gate-test`` ran on the S=4 netlist of the RTL before the lane start select and
the loader walker changed, and was not run again, because its Verilator build
of the netlist peaks at 7.0 GiB and could not run beside the loader's layout.
That build took 15 minutes.

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - ``make gate-reset NUM_SISO=4``
     - The netlist starts from unknown values in Icarus, and the control
       outputs must be known after reset
     - All six known (0 in reset, then ``apb_pready`` and ``llr_tready`` 1,
       the others 0)
   * - ``make gate-test NUM_SISO=4``
     - One top-level decode test with the ASAP7 cell models, checked at the
       ports against the model
     - ``smoke`` (K=40 and K=6144, two iterations each) passed in 4,765
       cycles on the netlist of the RTL before, with hard bits and
       completions equal to the model's at the ports
