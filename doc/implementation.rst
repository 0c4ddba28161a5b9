==============
Implementation
==============

The block is implemented on the ASAP7 PDK with one clock of 320 MHz
(3125 ps) for all logic. Synthesis maps to the RVT cells of the slow corner
(SS) and to the fakeram macros behind the RAM wrapper. Layout runs the stock
OpenROAD-flow-scripts and times setup at the slow corner (WC) and hold at the
fast corner (BC). The tools that run each step are listed in
``tools/README.rst``.

Flow
====

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what it runs
   * - ``make synth``
     - Synthesis of the large build whole, and of ``tmg_lane``, ``tmg_ro``,
       ``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host`` and
       ``tmg_fb`` alone at the parameters of the large build, which are
       their defaults. Prints cells, area and worst setup slack of each run.
   * - ``make synth UNIT=<name>``
     - Synthesis of one unit (``tmg_lane`` or ``lane``).
   * - ``make synth-small``
     - Synthesis of the small build whole.
   * - ``make pnr``
     - Layout unit by unit (``tmg_lane``, ``tmg_ro``, the sequencer core as
       ``tmg_fetch``, ``tmg_sched`` and ``tmg_exec``, then ``tmg_host`` and
       ``tmg_fb``), then the equivalence check of each routed netlist
       against its RTL. Both builds pass 40,000 cells by far (the small
       build has about 977,000 after synthesis), so neither is laid out
       whole. The lanes and readout lanes of the two builds are the same
       modules. The small build's core differs only in its thread count and
       instruction memory and is not laid out on its own.
   * - ``make pnr UNIT=<name>``
     - Layout and equivalence check of one unit.

Every run synthesizes afresh. Results go to ``build/synth/<run>`` and
``build/pnr/<run>``. All layout runs take the same ``syn/config.mk`` and
``syn/tmg.sdc``. A layout run passes when the final report has no setup or
hold violation at either corner, the router leaves no DRC violation and has
taken every net of the design, and the routed netlist is proved equal to the
RTL.

Constraints
===========

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constraint
     - value
     - reason
   * - clock period
     - 3125 ps
     - 8 samples a word at 2.56 GS/s
   * - setup and hold uncertainty
     - 50 ps, 10 ps
     -
   * - input delay, max and min
     - 625 ps, 300 ps
     - the driving flops sit behind a clock tree as deep as the block's
   * - output delay, max and min
     - 625 ps, -20 ps
     -
   * - ``rst_n``
     - false path
     - asserted asynchronously, released by the reset synchronizer
   * - ``trig_i``
     - false path
     - asynchronous, enters through two-flop synchronizers

The unit runs use the same figures at the unit ports. A unit input that
comes from a flop of another unit therefore has 625 ps less than a full
cycle, which is pessimistic for registered inputs.

Results
=======

Synthesis
---------

Measured by ``make synth`` and ``make synth-small``. Slacks are at the
slow corner with ideal clocks and unbuffered nets, which is pessimistic on
nets of high fan-out. The layout estimate of synthesis adds buffers, wires
and a clock tree. Hold is not timed in synthesis.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - registers
     - area (um2)
     - worst setup (ps)
     - layout estimate (ps)
   * - large build
     - 3,066,546
     - 344,554
     - 555,184
     - -546
     - -276
   * - small build
     - 976,553
     - 119,393
     - 175,255
     - -357
     - -224
   * - ``tmg_lane``
     - 276,164
     - 28,378
     - 49,050
     - -590
     - -300
   * - ``tmg_ro``
     - 358,719
     - 45,031
     - 60,592
     - -360
     - +119
   * - ``tmg_fetch``
     - 28,977
     - 6,954
     - 26,287
     - -195
     - +15
   * - ``tmg_sched``
     - 19,221
     - 1,854
     - 2,563
     - -77
     - +42
   * - ``tmg_exec``
     - 21,255
     - 5,245
     - 3,107
     - -99
     - +73
   * - ``tmg_host``
     - 9,427
     - 1,792
     - 1,371
     - +106
     - +391
   * - ``tmg_fb``
     - 57,422
     - 12,073
     - 8,559
     - -88
     - +57

Areas include the macros (256 ``fakeram7_128x64`` and 32
``fakeram_256x128`` in the large build, 16 ``fakeram_256x128`` in
``tmg_fetch``).

Layout
------

Measured by ``make pnr-<run>`` (the targets that ``make pnr`` runs), each
from the netlist of the synthesis run in the table above. Setup
is the worst slack at the slow corner and hold the worst at the fast corner,
both after routing. Cells and cell area count tap cells and the buffers of
the layout, not fill.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - macros
     - cell area (um2)
     - macro area (um2)
     - setup, slow (ps)
     - hold, fast (ps)
     - DRC
     - equivalence
   * - ``tmg_lane``
     - 321,826
     - 32
     - 41,324
     - 11,557
     - +325
     - +17.3
     - 0
     - equal
   * - ``tmg_ro``
     - 413,619
     - 8
     - 53,353
     - 11,236
     - +446
     - +14.8
     - 0
     - equal
   * - ``tmg_fetch``
     - 42,884
     - 16
     - 5,096
     - 22,472
     - +761
     - +16.9
     - 0
     - equal
   * - ``tmg_sched``
     - 24,367
     - 0
     - 2,905
     - 0
     - +201
     - +24.0
     - 0
     - equal
   * - ``tmg_exec``
     - 24,232
     - 0
     - 3,320
     - 0
     - +566
     - +23.8
     - 0
     - equal
   * - ``tmg_host``
     - 14,579
     - 0
     - 1,667
     - 0
     - +956.8
     - +27.6
     - 0
     - equal
   * - ``tmg_fb``
     - 71,624
     - 0
     - 9,551
     - 0
     - +915.8
     - +19.4
     - 0
     - equal

Every run routed all of its nets (335,234 in ``tmg_lane`` and 443,690 in
``tmg_ro``) with no violation left by the router, and its final report
counts no setup or hold violation. ``tmg_host`` and ``tmg_fb`` were laid out
from a later version of the RTL than the other units, each synthesized
afresh by its ``make pnr`` run. ``tmg_host`` is sized by its 5,130 pins,
so its floorplan uses a core utilization of 8%. On an 8-core machine shared with other
jobs, layout and equivalence check took 65 minutes for ``tmg_lane``, 57 for
``tmg_ro`` and 15 to 21 for each unit of the sequencer core.

Timing cases
============

Every unit laid out alone meets setup and hold after routing. The whole
builds miss the clock in the layout estimate of synthesis, by 224 ps (small)
and 276 ps (large). The paths below must be changed in the RTL, not by
relaxing the clock. The first two are the misses of the whole builds, and
the next two are the worst paths by synthesis timing, which meet after
routing only through the repair of the layout flow.

.. list-table::
   :header-rows: 1
   :widths: 14 26 16 44

   * - unit
     - path
     - slack (ps)
     - change
   * - ``tmg_fb``
     - ``host_timebase_i`` to ``timer_time_q1``: a 48-bit add of
       ``TIMER_LEAD``, a 48-bit compare and the enable of 48 flops per
       thread
     - -224 (small build, estimate)
     - Register the horizon one cycle ahead, so that the compare starts at
       a flop.
   * - ``tmg_ro``
     - ``ctrl_q`` of the word control pipeline to ``acc_q_q6``: one flop
       selects the first word for both accumulators of eight tones, after
       the accumulate add
     - -276 (large build, estimate)
     - Give each tone a registered copy of ``first`` and the enable, and
       clear by gating the accumulator operand ahead of the add.
   * - ``tmg_lane``
     - ``u_frame.front_q1`` to ``u_frame.g_slot.u_slot.slot_q``: the two
       entries of a pair are allocated in series, each with 48-bit
       compares, a subtract, an equality and a priority pick
     - -590 (report), -300 (estimate), +325 (routed)
     - Compare both entries against the slot state in parallel and resolve
       the pair with a final mux. Keep ``start + SPACING`` in the slot.
   * - ``tmg_nco``
     - ``nco_fine_q2`` to ``nco_cos_raw_q3``: a 17 x 16 multiply, the
       rounding add and the table add in one stage
     - -360 (report in ``tmg_ro``), routed meets
     - Register the products and add in the next stage, or fold the table
       value and the rounding constant into the multiplier's partial
       products.

Paths that start at unit inputs with the full input delay (the threshold of
``tmg_ro``, the issue port of ``tmg_exec``, the redirect port of
``tmg_sched``) miss by up to 108 ps in synthesis timing and meet after
routing.

Power
=====

``make power`` measures the power target on the synthesized ``tmg_lane``.
The testbench ``dv/power/tb.sv`` holds two instances of the netlist side by
side, with one timebase, one host memory port and the same lane enable and
bank select. Both get the same envelope rows in bank 1, which is then made
active. One lane then plays continuously. Each of its two slots starts a
64-sample pulse every 8 cycles, on frames 0 and 1 with interpolation 1 and 2,
and every pulse is retuned once mid-pulse (a ``vz`` on frame 0, a ``freq`` on
frame 1). The entries enter the lane's queue port 48 cycles ahead of their
word, one per cycle at most. The other lane gets no entry.

Over a window of 2,000 cycles, which opens once playback is steady, the
simulator writes the activity of every net of both instances. A flop toggle is a change of the output of a flop cell
(``DFFHQN*`` and ``DFFASRHQN*``, 28,404 in a lane). The memory macros and the
testbench are not counted. Flop cells start from values drawn from the seed,
so a flop that is never loaded still holds a defined value and does not
count as unknown. The same activity, copied onto the pins of every cell,
drives ``report_power`` of the timing tool at the typical corner (TT, RVT)
with the clock of ``syn/tmg.sdc`` and no wire parasitics.

.. list-table::
   :header-rows: 1

   * - lane
     - flop toggles per cycle
   * - playing
     - 3,331.7
   * - idle
     - 5.25

The idle lane toggles 0.158% as many flops per cycle as the playing lane,
against a limit of 3%. All of its toggles come from copies of the timebase,
which advance every cycle whether the lane plays or not: ``lane_timebase_q``
and the three word limits of the queue, ``u_tq.tq_insert_limit_q1``,
``u_tq.tq_due_limit_q1`` and ``u_tq.tq_late_limit_q1``. Per-register figures
of a run are written to ``build/power/play_registers.txt`` and
``build/power/idle_registers.txt``.

The ``report_power`` totals of the two cases are not recorded yet. On the
flat lane netlist of 276,000 cells the timing tool had not finished one
report after 10 minutes.

Not run
=======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - step
     - reason
   * - layout of the small build whole
     - Not part of ``make pnr``. At 976,553 cells it is far past the size at
       which a block is laid out unit by unit, and its synthesis estimate
       misses the clock by 224 ps.
   * - layout of the small build's sequencer core at four threads
     - Not run. The large build's core units were laid out.
   * - hold before layout
     - Synthesis times setup only. Hold figures are from the routed runs.
   * - the synthesized netlist in one top-level test, started from X
     - Not set up yet.
   * - report_power totals of the idle and the playing lane
     - The timing tool did not finish a report on the flat lane netlist
       within ten minutes. The toggle counts of ``make power`` were
       measured.

The figures above are of the RTL as it stood when they were measured. Units
edited since must be measured again with ``make synth`` and ``make pnr``.
