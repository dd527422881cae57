Implementation
==============

The design is synthesized for ASAP7 at 384 MHz (period 2604 ps). We lay out
the S=4 build, which is far above the roughly 40,000 cells that the machine
lays out as one block, so the layout is done unit by unit and the blocks are
then timed together. Gate-level simulation runs on the synthesized S=4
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
     - 665,814
     - 71,285
     - 191
     - +164.2
   * - S=4
     - 278,610
     - 33,418
     - 37
     - +152.0

Synthesis of the S=16 build peaked at 3.9 GiB of memory.

Cells, flops and macros per unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flops and macros per unit come from ``make synth``. Its combinational cells
carry no unit name, because the design is flattened. Cells come from
synthesis of each unit as a block (``make pnr BLOCK=<unit> PNR_STEP=synth``,
with ``PNR_NUM_SISO=16`` for the default build), where no logic is optimized
across unit boundaries. They add up to more than the flattened design
(897,833 against 665,814 at S=16, 332,993 against 278,610 at S=4).

Note the following when reading the table:

- The S=16 cells of the shared part of the SISO array are from the RTL before
  the acquisition control flops were reset, and were not taken again.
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
     - 3,883
     - 193
     - 0
     - 3,869
     - 193
     - 0
   * - ``htd_llr_loader``
     - 81,478
     - 7,786
     - 96
     - 28,713
     - 2,892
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
     - 12,835
     - 2,343
     - 0
     - 12,843
     - 2,343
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

``make pnr BLOCK=<unit>`` lays out one block of the S=4 build from
``syn/config.mk`` and ``syn/constraint.sdc``, with sign-off timing at both
corners. The blocks are the top-level units, the SISO array as one
``htd_siso`` lane plus the array's shared part, and the hard-decision and
extrinsic RAMs of ``htd_ext_mem`` on their own. A lane keeps its window
buffer and alpha stack, which are register-file macros.

A block meets when every net is routed, DRC is clean, no setup, hold,
recovery or removal slack is negative at WC or BC, and no slew or capacitance
limit is violated. ``make pnr-report`` prints one row per laid-out block and
fails on a missing report or section or a missed criterion.

Constraints
~~~~~~~~~~~

The logic outside a block may use 40% of the period before every input and
after every output. The job ring inputs get 10%, because ``htd_regs`` drives
them from flops.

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
reach theirs at 53.95 ps (``htd_iter_ctrl``) or later. ``make pnr-interfaces``
checks the hold of every connection between blocks against the real arrivals
instead (see Assembled timing).

The decoder's own inputs (APB, LLR stream and ``hard_tready``) are driven from
outside the IP and keep a zero minimum delay, and so do the outputs. The
``rst_n`` of a unit is the synchronized reset, timed by recovery and removal
checks from a zero minimum delay.

Results
~~~~~~~

The cells of a laid-out block are those of its final layout, with hold
buffers and without fill and tap cells. Peak memory is the largest resident
memory of one step of the flow, which ``make pnr-report`` reads from the flow
logs. The blocks were laid out on four cores each, several at a time. Every
row marked "met" is from the RTL of this release and the constraints above,
unless it says otherwise.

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
     - 0.92
     - met
   * - ``htd_regs``
     - 14,624
     - 1989.7
     - all
     - 0
     - +16.6 / +34.3
     - +285.6 / +23.1
     - +986.6 / +41.7
     - 5.60
     - met
   * - ``htd_llr_loader`` (8 ``fakeram7_256x256``)
     - 28,713 at synthesis
     -
     -
     -
     - -33.9 / +1.9 after global routing
     -
     -
     -
     - setup missed at WC in the second attempt, not detail-routed
   * - ``htd_iter_ctrl``
     - 5,454
     - 501.6
     - all
     - 0
     - +131.1 / +13.3
     - +348.4 / +13.2
     - +1247.8 / +13.2
     - 3.17
     - met
   * - ``htd_qpp_agu``
     - 2,967
     - 389.3
     - all
     - 0
     - +1007.7 / +9.2
     - +1319.4 / +14.6
     - +1369.4 / +14.6
     - 2.34
     - met
   * - ``htd_perm_net``
     - 17,204
     - 2405.8
     - all
     - 0
     - +854.4 / +61.3
     - +1216.7 / +39.3
     - +1400.6 / +41.1
     - 5.92
     - met
   * - ``htd_siso`` (3 ``fakeregfile_64x64``)
     - 38,812
     - 5297.6
     - all
     - 0
     - +55.6 / +101.4
     - +822.6 / +23.4
     - no reset
     - 10.90
     - met
   * - ``htd_siso_array`` without its lanes (5 ``fakeregfile_128x64``)
     - 16,038 at synthesis
     -
     -
     -
     -
     -
     -
     - 8.0 when stopped
     - not finished, stopped in detailed routing
   * - ``htd_ext_mem`` without its RAMs
     - 3,960
     - 362.2
     - all
     - 0
     - +28.4 / +10.2
     - +284.5 / +20.9
     - +1184.1 / +20.9
     - 4.80
     - met
   * - ``htd_ram_1r1w`` 24 x 128, hard-decision buffer
     - 24,056
     - 3119.7
     - all
     - 0
     - +410.7 / +102.6
     - +1025.0 / +30.9
     - no reset
     - not recorded
     - met on the earlier constraints, stopped in global routing on these
   * - ``htd_ram_1r1w`` 768 x 60, extrinsic RAM (6 macros)
     - 2,001
     - 1846.6
     - all
     - 0
     - +756.2 / +72.2
     - +1121.8 / +24.0
     - no reset
     - 2.63
     - met, macros placed by ``syn/macros_ram_768x60.tcl``
   * - ``htd_crc``
     - 19,810
     - 2680.4
     - all
     - 0
     - +901.3 / +49.7
     - +1244.5 / +36.3
     - +1235.6 / +39.1
     - 6.84
     - met
   * - ``htd_output``
     - 5,620
     - 700.0
     - all
     - 0
     - +1093.7 / +10.6
     - +1356.7 / +7.4
     - +1438.0 / +13.7
     - 3.02
     - met

``make pnr-report`` reads every block of the table and fails, as it must, on
those without a passing layout.

Notes on blocks
~~~~~~~~~~~~~~~

- ``htd_llr_loader`` met setup at global routing in its first attempt on this
  RTL and these constraints, and was stopped by the kernel at 16.4 GiB in
  detailed routing. In the second attempt, the repair after global routing
  left 39 endpoints at the outputs ``loader_siso_tail`` with a worst setup
  slack of -33.9 ps at WC. Those outputs are a 2-to-1 select of the tail
  registers. The miss comes from the block's late clock (328 ps to 530 ps at
  BC on its 257 um die, which the eight macros set) and the wire to the pins,
  against the 40% output budget. Detailed routing was not run. Registering
  the select at the output, or placing the tail registers and their pins
  together, would recover it.
- ``htd_siso`` and the shared part of ``htd_siso_array`` were laid out one
  beside the other after the smaller blocks had finished. The lane met in
  four iterations of detailed routing. The earlier lane (three
  ``fakeregfile_32x46``, no acquisition) had missed hold at BC by 8.7 ps on
  the earlier constraints. The shared part met setup and hold after global
  routing (427 hold buffers) and was stopped in the third iteration of
  detailed routing with 1,293 violations left (1,321 after the second), at
  8.0 GiB, to free the machine for the release's CI run.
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
- The 24 x 128 hard-decision RAM met on the earlier constraints. Its run on
  these constraints was stopped in global routing to leave memory to the
  SISO blocks, and it has no layout on them.
- The 768 x 60 extrinsic RAM needs its macros in one row
  (``syn/macros_ram_768x60.tcl``), because the macro placer's two rows put
  180 ps of clock latency on them. It also needs a hold-buffer limit of 100%,
  because its inputs go straight to the write ports of six register files
  with a 50 ps hold time.
- ``htd_iter_ctrl`` missed setup by 26.3 ps on the earlier constraints with
  40% of the period budgeted on the job ring inputs, on the path through the
  next-job configuration to ``ctrl_next_cfg``. With the 10% budget of those
  inputs it met, but ``htd_regs`` does not deliver the ring within that
  budget (see Assembled timing).

Assembled timing
----------------

``make pnr-interfaces`` times the assembled S=4 layout in OpenSTA, and its
results are listed in the table below.

These are the results of the earlier interface check on the layouts of the
previous RTL. Of 10,756 connections between blocks, 2,848 were timed for
setup and hold, 143 came from constant outputs and 537 went to unused inputs.
The 7,228 others lead to or from ``htd_llr_loader``, the shared part of
``htd_siso_array`` (which every lane connects to) or the 24 x 128 RAM, which
have no final layout, and were not timed. All 1,248 job ring connections from
``htd_regs`` into ``htd_iter_ctrl`` missed setup, by 52.6 ps to 145.4 ps,
because the ring outputs of ``htd_regs`` arrive up to 406.4 ps after the edge
at WC while ``htd_iter_ctrl`` was timed with 10% of the period (260.4 ps) on
those inputs. 197 connections from ``htd_ext_mem`` into the extrinsic RAMs
(194 at BC, 3 at WC) were timed at a slew that their driver does not give, so
their hold margins are optimistic. The RAM's ``write_addr[8]``, for example,
was timed at a BC slew of 61 ps where its driver gives 21.4 ps. Every other
connection met setup with at least 235.4 ps (the extrinsic RAM read data into
``htd_ext_mem``) and hold with at least 32.0 ps (the in-service flag of
``htd_reset_sync`` into ``htd_regs``).

Gate-level checks
-----------------

Both checks run on the netlist that ``make synth`` writes for the same
build, here the S=4 netlist of this RTL.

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
     - ``smoke`` (K=40 and K=6144, two iterations each) passes, with hard
       bits and completions equal to the model's at the ports
