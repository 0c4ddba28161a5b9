==============
Implementation
==============

The block is implemented on the ASAP7 PDK with one clock of 320 MHz
(3125 ps) for all logic. Synthesis maps to the RVT cells of the slow corner
(SS) and to the fakeram macros behind the RAM wrapper. Layout runs the stock
OpenROAD-flow-scripts and times setup and hold at the slow corner (WC) and
at the fast corner (BC). The tools that run each step are listed in the
Tools manual (``tools/README.rst``).

Flow
====

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what it runs
   * - ``make synth``
     - Synthesis of the large build whole, and of ``tmg_lane``, ``tmg_ro``,
       ``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host``, ``tmg_fb``
       and ``tmg_xt`` alone at the parameters of the large build, which are
       their defaults. Prints cells, area and worst setup slack of each run.
   * - ``make synth UNIT=<name>``
     - Synthesis of one unit (``tmg_lane`` or ``lane``).
   * - ``make synth-small``, ``make synth-large``
     - Synthesis of one build whole.
   * - ``make pnr``
     - Layout of ``tmg_lane`` and ``tmg_ro`` as blocks, then of the small
       build from its top with the blocks placed as macros (``pnr-small``),
       then of ``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host``,
       ``tmg_fb`` and ``tmg_xt`` alone. Each routed netlist is then checked for
       equivalence against its RTL.
   * - ``make pnr-<run>``, ``make pnr UNIT=<name>``
     - Layout and equivalence check of one run (``small`` or a unit).
       ``make pnr-small`` takes the abstracts that the last runs of
       ``pnr-tmg_lane`` and ``pnr-tmg_ro`` left.
   * - ``make corners-<run>``
     - Setup, hold, recovery and removal at each corner of a finished
       layout run, timed on the parasitics of its final report, and the
       worst setup slack of the paths with a shared budget (Constraints)
       where the run holds their ports or the lanes' pins: the pre-cursor
       sample, the word and flags, the predistorter's gate enable in the
       lane, and the scheduler's grant paths. It fails on a negative slack,
       and on a missing section or one that finds no path. Every layout
       run calls it.
   * - ``make clocks-<run>``
     - Clock latency and skew of a finished layout run's tree step, and
       the hold buffers that each repair inserted, counted against the
       run's standard cells. Every layout run calls it.
   * - ``make pins-small``
     - Slew, capacitance and fanout at every pin of the blocks in the small
       build's top, at each corner, against their limits, on the parasitics
       of its final report. ``make pnr-small`` calls it, and it fails when a
       pin is over its limit.
   * - ``make equiv-routed-<run>``
     - The equivalence check of a finished layout run alone.
   * - ``make netlist``
     - The netlist checks of the small build (``netlist-case`` and
       ``netlist-reset``), on the netlist of ``make synth-small``.
   * - ``make power``
     - Flop toggles and ``report_power`` of an idle and a playing
       ``tmg_lane``, of a ``tmg_lane`` playing through a non-identity
       predistorter set, and of an idle and an acquiring ``tmg_ro``.
   * - ``make equiv-synth UNIT=<name>``
     - Synthesis of one unit and the equivalence check of its synthesized
       netlist, module by module for ``tmg_lane`` and ``tmg_ro``.

Every synthesis and layout run starts afresh. Results go to
``build/synth/<run>`` and ``build/pnr/<run>``. A synthesis run fails when
it cannot apply a line of the constraints. All layout runs take the same
``syn/config.mk`` and ``syn/tmg.sdc``, with settings per design chosen by
``DESIGN_NAME``. A layout run passes when the final report has no setup or
hold violation at either corner and no max slew, capacitance or fanout
violation, the report of ``make corners-<run>`` passes, the router leaves
no DRC violation and has taken every net of the design, and the routed
netlist is proved equal to the RTL. An
equivalence check that runs past its hour fails.

Small build
-----------

The small build, about a million cells flat, is laid out hierarchically.
Two attempts to lay it out flat, on the RTL of commit ec8f408, did not
finish on the 24 GB build machine. The first reached the timing repair
after global placement with 1,027,688 instances and was killed for lack of
memory, and the second was stopped in the floorplan for the same reason.
``tmg_lane`` and ``tmg_ro`` have no parameters, so the blocks of the large
build's unit runs are the blocks of the small build. Each block run ends
with the flow's abstract step, which writes a LEF abstract of the routed
block and a Liberty timing model for each corner (``tmg_lane_WC.lib``,
``tmg_lane_BC.lib``). Synthesis of the small build's top (run
``small_top``) leaves ``tmg_lane`` and ``tmg_ro`` as black boxes, in the
netlist and in the reference of the equivalence check. The top, with
fetch, scheduler, exec, host, feedback and their memories flat, is then
placed and routed with two lane blocks and one readout block as macros,
timed through the blocks' models at both corners.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - setting
     - blocks and top
   * - routing layers
     - The blocks route on M2 to M5. The top routes on M2 to M7, but no
       signal wire of the top crosses a block, because M6 and M7 are
       blocked over the blocks (``syn/top_obstructions.tcl``). Only the
       supply straps cross them.
   * - supply
     - The blocks have a ring on M4 and M5 and straps on M5, which are
       the block's supply pins, over rails on M1 and M2. The top's M6
       straps cross the blocks and connect to these pins
       (``syn/pdn_top.tcl``). The top's memory
       macros connect on M4 and M5, as in the unit runs.
   * - pins
     - Block pins are placed on M4 and M5 at the block edge, where the top
       reaches them on the same layers.
   * - block outputs
     - Each output of a block is limited to 10 fF and 80 ps in the block's
       own run (``syn/tmg.sdc``). The block's timing model lumps the wire
       from the last cell to the pin at that cell, so the load limit keeps
       the cell next to the pin and the slew limit keeps it strong enough
       for the top's wire behind the pin.
   * - block clock trees
     - Each block's tree is balanced across its clock gates, so that the
       registers behind a gate take the clock at the latency of the
       ungated ones, within a skew limit of 60 ps (``CTS_ARGS`` in
       ``syn/config.mk`` and the tools' setting ``PNR_BLOCK_CTS_ARGS``).
   * - utilization
     - The blocks are placed at 30%, because four routing layers carry
       about three quarters of what six carry. The top is placed at 55%,
       counted with its blocks.
   * - macro placement
     - The lanes stand in the bottom left and bottom right quadrants of the
       top's core and the readout lane in the top left one, with channels
       of one width between the blocks and along the core edges
       (``syn/top_macros.tcl``). The width is what the core leaves, about
       55 um, and the run stops when it is under 40 um. The lanes hold
       their ports to the host and exec unit on their bottom edge and
       those to the crossbar on their left edge, so the left lane is
       turned by 180 degrees and the right one mirrored top to bottom.
       Both then face up with their host and exec ports, and toward each
       other with their crossbar ports. The readout lane holds its ports
       on its top and right edges and is not turned. The macro placer
       places the top's memories in the top right quadrant, a channel
       clear of the blocks, with a halo of 10 um.
   * - clock tree
     - The top's tree is balanced on its own registers, its memories and
       the blocks' registers, counting at each block clock pin the latency
       inside the block that its timing model carries, within a skew limit
       of 60 ps (``CTS_ARGS`` of the top in ``syn/config.mk`` and the
       tools' setting ``PNR_TOP_CTS_ARGS``). A register of the top and one
       of a block across a block pin then take the clock together.

Repair after placement, after the clock tree and after global routing
aims below the library's slew and capacitance limits, by 35% and 20%
(``SLEW_MARGIN``, ``CAP_MARGIN``), and keeps 40 ps of hold in hand, 10 ps
in the readout lane (``HOLD_SLACK_MARGIN``), because routed wires add load
and move hold. A last repair of hold, setup and these limits runs after
detailed routing (``POST_DETAIL_ROUTE_TCL``), on the extracted parasitics
that the final report times.

Constraints
===========

Every run reads ``syn/tmg.sdc``. Each unit run, the lane and readout lane
blocks and the small build's top time their ports from the clock at one of
their own ungated registers (the reference register below), at each
corner, because the registers across each port take the clock as late as
the run's own do. The two runs on either side of a port then count from
the same clock, and an input is held only for the clock-to-output of its
driver, not for the depth of the tree. The large build's top, which is
synthesized but never laid out, times its ports from the clock port.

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
     - 625 ps, 20 ps
     - An input is taken to change no earlier than an output of the run
       across the port is made to hold.
   * - output delay, max and min
     - 625 ps, -20 ps
     - An output holds its value 20 ps past the clock at the reference
       register, which a register's clock-to-output (32 ps at the fast
       corner) gives with the hold uncertainty to spare.
   * - select paths through the crossbar and the scheduler's grant paths,
       max
     - see below
     - The cycle is shared between the runs that the path crosses.
   * - ``rst_n`` of ``tmg_top``
     - false path to ``u_rst_sync.meta_q`` and ``u_rst_sync.sync_q``
     - The port feeds the reset synchronizer alone, which takes it
       asynchronously and releases it on the clock.
   * - ``rst_n`` of every other run
     - input delays as above
     - The port carries the synchronizer's output, a register's, into
       asynchronous clears and clock-gate enables. Layout times recovery
       and removal at the clears and setup and hold at the enables.
   * - synchronized reset in synthesis
     - false path from ``rst_n``, or from ``u_rst_sync.sync_q`` in the tops
     - The reset net has no buffers before the layout's repair, so
       synthesis would time it unbuffered.
   * - ``trig_i``
     - false path
     - asynchronous, enters through two-flop synchronizers

.. list-table::
   :header-rows: 1

   * - run
     - reference register
   * - ``tmg_lane``
     - ``lane_timebase_q[0]``
   * - ``tmg_ro``
     - ``fault_late_q``
   * - ``tmg_fetch``
     - ``rr_q[0]``
   * - ``tmg_sched``
     - ``win_q[0]``
   * - ``tmg_exec``
     - ``timebase_q1[3]``
   * - ``tmg_host``
     - ``timebase_q[3]``
   * - ``tmg_fb``
     - ``timebase_ahead_q[3]``
   * - ``tmg_xt``
     - ``xt_nonzero_q[0]``
   * - small build's top
     - the host's ``timebase_q[3]``

The register names are those of the synthesized netlists, and a run stops
with an error if its register is missing. A module that the equivalence
check synthesizes alone has no reference register. Synthesis, which reads
the constraints before the registers are cells of the library, takes the
port delays on a virtual clock, which it counts from the clock at the
registers, as the layout does. On the real clock it would count them from
the clock port and give every input the depth of its estimated tree as
extra time. The lane and readout lane blocks also limit each output to
10 fF and 80 ps (Small build).

Select paths
------------

Every signal between the host, a lane and the crossbar leaves a register
and reaches a register or a clock-gate enable, except the paths through
the crossbar's select mux. A lane's select registers (``capture_select_q``
on ``lane_xt_select_o`` and ``active_set_q`` on ``lane_xt_source_o``) choose
among the crossbar's word and flag registers, and the chosen word, flags and
pre-cursor sample go back into the lane's ``xt_word_q``, its flush count
and the predistorter's gate enable, or through the AND with the zero flag
and a 16 x 16 multiply into a product register, with no register between.
These paths cross two block boundaries, so their cycle, less the setup
uncertainty, is shared out and each run times its own share.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - part
     - word and flags (ps)
     - pre-cursor sample (ps)
     - path
   * - lane
     - 475
     - 475
     - from the select register to ``lane_xt_select_o`` or
       ``lane_xt_source_o``
   * - top's wire
     - 150
     - 150
     - from the lane pin to the crossbar's cells
   * - crossbar
     - 625
     - 375
     - decode and select mux to ``xt_pd_*_o``, from the select's arrival at
       625 ps. A word register of the crossbar has the lane's share and
       the wire's as well.
   * - top's wire
     - 150
     - 150
     - from the crossbar's cells to the lane pin
   * - lane
     - 1675
     - 1925
     - from ``xt_lane_*_i`` to ``xt_word_q``, the flush count or the gate
       enable, or to the product register
   * - setup uncertainty
     - 50
     - 50
     -

The shares give these maximum port delays. Every other port keeps the
default figures.

.. list-table::
   :header-rows: 1

   * - port
     - run
     - delay, max (ps)
   * - ``lane_xt_select_o``, ``lane_xt_source_o``
     - ``tmg_lane``
     - output 2600
   * - ``pd_xt_select_i``, ``pd_xt_source_i``
     - ``tmg_xt``
     - input 625
   * - ``xt_pd_word_o``, ``xt_pd_nonzero_o``, ``xt_pd_source_nonzero_o``
     - ``tmg_xt``
     - output 1825
   * - ``xt_pd_precursor_o``
     - ``tmg_xt``
     - output 2075
   * - ``xt_lane_word_i``, ``xt_lane_nonzero_i``,
       ``xt_lane_source_nonzero_i``
     - ``tmg_lane``
     - input 1400
   * - ``xt_lane_precursor_i``
     - ``tmg_lane``
     - input 1150

The two nonzero flags end at the enable of the predistorter's clock gate
(``u_pd.u_gate_pd``), whose clock pin takes the clock earlier than the
registers behind it by the depth of the gated branch, so the lane's share
must also cover that depth and the gate's setup. ``make corners-<run>``
reports this path on its own. In the small build's top, which holds
``tmg_xt`` flat and the lanes as blocks, each path is timed whole through
the lane's timing model and must meet the clock there.

Scheduler grant paths
---------------------

The scheduler's grant pops the head of the granted thread's fetch window
(``sched_fetch_pop_o``), and a result-bit branch that completes in the
scheduler swaps in the thread's taken-path buffer (``sched_fetch_brr_o``),
both in the cycle of the grant. Both are formed without a register from the
window heads of the fetch unit, the redirect, halt and illegal pulses of
the exec unit, the event counts, results, drops and result bits of the
feedback unit and the host's abort, and end in the fetch unit's window
registers. On the present RTL they and the crossbar's outputs are the only
unit outputs that depend on a unit input within the cycle, apart from the
host's AXI4-Lite ready signals at the block's own ports. Their cycle is
shared in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - part
     - share (ps)
     - path
   * - fetch, exec, feedback and host
     - 475
     - from a register to ``fetch_sched_head_o``, ``exec_redirect_o``,
       ``exec_sched_halt_o``, ``exec_sched_illegal_o``,
       ``fb_sched_event_count_o``, ``fb_sched_result_o``,
       ``fb_sched_drop_o``, ``fb_sched_bit_o`` or ``host_seq_abort_o``
       (output delay 2600 ps)
   * - wire
     - 150
     - to the scheduler, whose inputs keep the default 625 ps
   * - scheduler
     - 1150
     - grant to ``sched_fetch_pop_o`` and ``sched_fetch_brr_o`` (output
       delay 1300 ps)
   * - wire
     - 150
     - to the fetch unit
   * - fetch
     - 1150
     - from ``sched_fetch_pop_i`` and ``sched_fetch_brr_i`` (input delay
       1925 ps) to the window registers
   * - setup uncertainty
     - 50
     -

In the small build's top these units are flat and the paths are timed
whole.

Results
=======

Synthesis
---------

Slacks are at the slow corner with ideal clocks and unbuffered nets, which
is pessimistic on nets of high fan-out. The layout estimate of synthesis
(its log line is named in the Tools manual) adds buffers, wires and a clock
tree, and is the figure that the whole builds must meet. Hold is not timed
in synthesis. Areas include the macros. Every row is of the RTL of commit
836a1d4, synthesized on commit 2e4149c by ``make synth`` (the large build
and the units) and ``make synth-small``, and on commit e8c2517 by the
``small_top`` run of ``make pnr-small``. The lane and readout lane keep the
modules listed under Equivalence. ``make synth`` took 10 min 50 s and
peaked at 21.0 GB in the synthesis of the large build, and ``make
synth-small`` took 2 min 44 s and peaked at 6.8 GB, on eight cores. On
commit 71d956b, before the predistorter's closure, the large build had
peaked at 9.8 GB, so its synthesis now takes nearly all of the build
machine's 24 GB and must run alone.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - cells
     - registers
     - area (um2)
     - worst setup (ps)
     - layout estimate (ps)
   * - large build
     - ``make synth-large``
     - 3,956,908
     - 425,134
     - 691,963
     - -373.1
     - +94
   * - small build
     - ``make synth-small``
     - 1,251,693
     - 148,305
     - 215,615
     - -416.1
     - +14
   * - small build's top with boxes
     - ``make synth-small_top``, run by ``make pnr-small``
     - 89,407
     - 19,857
     - 18,654
     - -11.9
     - +9
   * - ``tmg_lane``
     - ``make synth-tmg_lane``
     - 384,185
     - 34,280
     - 63,559
     - -1,033.2
     - +13
   * - ``tmg_ro``
     - ``make synth-tmg_ro``, on commit 56b5626
     - 451,681
     - 60,341
     - 72,946
     - -452.0
     - +162
   * - ``tmg_fetch``
     - ``make synth-tmg_fetch``
     - 30,181
     - 7,185
     - 26,491
     - -60.8
     - +12
   * - ``tmg_sched``
     - ``make synth-tmg_sched``
     - 18,322
     - 1,836
     - 2,473
     - +129.4
     - +18
   * - ``tmg_exec``
     - ``make synth-tmg_exec``
     - 21,141
     - 5,245
     - 3,128
     - +87.0
     - +56
   * - ``tmg_host``
     - ``make synth-tmg_host``
     - 23,911
     - 5,612
     - 3,753
     - +40.6
     - +42
   * - ``tmg_fb``
     - ``make synth-tmg_fb``
     - 62,231
     - 12,170
     - 8,991
     - +366.0
     - +235
   * - ``tmg_xt``
     - ``make synth-tmg_xt``
     - 15,118
     - 1,032
     - 1,932
     - +82.7
     - +1

The latest path of the layout estimate runs in the large build and the
small build from a queue's release entry into the multiplier operand of
its frame unit (``tq_release_entry_q`` to ``front_mul_b_q1``, +94 ps in a
lane and +14 ps in the readout lane), in the small build's top from the
scheduler's issue register into the exec unit's entry time (+9 ps), in the
lane and the readout lane within the frame unit (+13 ps and +12 ps), and in
the crossbar from ``pd_xt_source_i`` to ``xt_pd_precursor_o`` (+1 ps), a
path whose budget is shared with the lane (Constraints). Every run meets
the clock in the estimate. The lane's and readout lane's rows are those of
the netlists laid out in the closure runs (Layout). The release 1.0
figures, without the bank gates and the predistorter, were 3,113,201 cells
and +110 ps for the large build and 285,066 cells and +18 ps for the lane.

Constraint checks
-----------------

The constraints of commit d160d6d were checked on every unit synthesized
alone (``make synth-<run>``, ``small_top`` included) and on six unit
layouts. No synthesis run warned of a constraint it could not apply, and
every run met the clock in the layout estimate.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - layout estimate (ps)
   * - ``tmg_lane``
     - 384,185
     - +13
   * - ``tmg_ro``
     - 388,681
     - +14
   * - ``tmg_fetch``
     - 29,808
     - +17
   * - ``tmg_sched``
     - 18,302
     - +21
   * - ``tmg_exec``
     - 21,141
     - +56
   * - ``tmg_host``
     - 23,911
     - +42
   * - ``tmg_fb``
     - 62,231
     - +235
   * - ``tmg_xt``
     - 15,118
     - +1
   * - ``small_top``
     - 88,716
     - +26

OpenSTA timed each synthesized netlist with ``syn/tmg.sdc`` at the slow
corner with ideal clocks, where the constraints take the form that layout
gives them. No endpoint or port was left unconstrained, but for the inputs
of the trigger synchronizers and, in ``small_top``, the outputs of the
lane boxes, which have no timing model there. Every unit had recovery and
removal checks at its clears, from ``rst_n`` or, in ``small_top``, from the
reset synchronizer. The constraints before commit ce25a41 gave none in any
of the eight unit runs. The paths with a shared budget met it with ideal
clocks, as below.

.. list-table::
   :header-rows: 1

   * - run
     - path
     - slack (ps)
   * - ``tmg_lane``
     - select registers to ``lane_xt_select_o``, ``lane_xt_source_o``
     - +367.4
   * - ``tmg_lane``
     - word and flags into ``xt_word_q`` and the flush count
     - +1,421.2
   * - ``tmg_lane``
     - nonzero flags to the predistorter's gate enable
     - +1,469.1
   * - ``tmg_lane``
     - pre-cursor sample to the product register
     - +237.7
   * - ``tmg_xt``
     - to ``xt_pd_word_o``, ``xt_pd_nonzero_o``, ``xt_pd_source_nonzero_o``
     - +225.2
   * - ``tmg_xt``
     - to ``xt_pd_precursor_o``
     - +116.1
   * - ``tmg_fetch``
     - to ``fetch_sched_head_o``
     - +142.7
   * - ``tmg_exec``, ``tmg_fb``, ``tmg_host``
     - to their outputs into the scheduler's grant
     - +316.6, +379.1, +385.9
   * - ``tmg_sched``
     - to ``sched_fetch_pop_o``, ``sched_fetch_brr_o``
     - +274.9
   * - ``tmg_fetch``
     - from ``sched_fetch_pop_i``, ``sched_fetch_brr_i`` to the window
     - +343.7

With ideal clocks at the fast corner, no data port of ``tmg_xt``,
``tmg_sched``, ``tmg_exec`` or ``tmg_fb`` falls short of hold at the 20 ps
figure on either side. At 30 ps, 147 outputs of ``tmg_exec``, 536 of
``tmg_sched`` and 1,204 of ``tmg_fb`` would.

``make pnr-tmg_exec``, ``make pnr-tmg_host``, ``make pnr-tmg_fb`` and
``make pnr-tmg_xt`` on commit 0aefcfb, ``make pnr-tmg_sched`` on commit
f62317b and ``make pnr-tmg_fetch`` on commit 836a1d4 passed as a whole.
The two later commits hold the settings and constraints of commit 0aefcfb.
Commit f62317b adds the scheduler's registered owed port, and commit
836a1d4 the fetch unit's present reads and steering. The crossbar's run on commit 0aefcfb repeats every figure of its run
on commit 33d5dab, whose constraints differ only in the way they find the
design's name. Each run routed with no DRC violation, no unrouted net and
no slew, capacitance or fanout violation, and each routed netlist was
proved equal to the RTL in one check. The slacks are those of ``make
corners-<run>``.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - corner
     - setup (ps)
     - hold (ps)
     - recovery (ps)
     - removal (ps)
     - shared budget (ps)
   * - ``tmg_sched``
     - f62317b
     - WC
     - +158.1
     - +74.3
     - +2,063.8
     - +76.2
     - grant +158.1
   * - ``tmg_sched``
     - f62317b
     - BC
     - +664.8
     - +33.0
     - +2,260.4
     - +44.9
     - grant +664.8
   * - ``tmg_fetch``
     - 836a1d4
     - WC
     - +99.0
     - +49.5
     - +2,049.8
     - +103.8
     - grant +99.0
   * - ``tmg_fetch``
     - 836a1d4
     - BC
     - +293.5
     - +32.3
     - +2,253.9
     - +58.1
     - grant +293.5
   * - ``tmg_exec``
     - 0aefcfb
     - WC
     - +239.7
     - +75.6
     - +2,069.7
     - +82.3
     - grant +239.7
   * - ``tmg_exec``
     - 0aefcfb
     - BC
     - +368.5
     - +36.0
     - +2,257.0
     - +46.0
     - grant +368.5
   * - ``tmg_host``
     - 0aefcfb
     - WC
     - +296.8
     - +46.6
     - +1,108.1
     - +210.8
     - grant +296.8
   * - ``tmg_host``
     - 0aefcfb
     - BC
     - +393.2
     - +35.3
     - +1,800.6
     - +116.3
     - grant +393.2
   * - ``tmg_fb``
     - 0aefcfb
     - WC
     - +252.3
     - +75.3
     - +1,852.2
     - +78.1
     - grant +252.3
   * - ``tmg_fb``
     - 0aefcfb
     - BC
     - +373.3
     - +34.1
     - +2,155.8
     - +43.4
     - grant +373.3
   * - ``tmg_xt``
     - 0aefcfb
     - WC
     - +31.0
     - +77.8
     - +1,853.5
     - +77.4
     - pre-cursor +31.0, word and flags +128.9
   * - ``tmg_xt``
     - 0aefcfb
     - BC
     - +208.8
     - +40.6
     - +2,158.4
     - +44.8
     - pre-cursor +208.8, word and flags +363.4

The worst setup path of every run is one of its shared budgets. In the
scheduler it runs
from ``fetch_sched_head_i[646]`` to ``sched_fetch_pop_o[5]``. The synthesis
step of each of these two runs gave the figures below.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - cells
     - registers
     - layout estimate (ps)
     - latest path of the estimate
   * - ``tmg_fetch``
     - 836a1d4
     - 30,181
     - 7,185
     - +12
     - ``win_bundle_q[2687]`` to an address pin of a bank 1 macro
   * - ``tmg_sched``
     - f62317b
     - 18,322
     - 1,836
     - +18
     - ``fetch_sched_head_i[77]`` to ``sched_fetch_pop_o[7]``

The clock figures are those of ``make clocks-<run>``. Wall times are those
of the whole make target (synthesis, layout, the two reports and the
equivalence check) and of the flow's steps alone, and the peak memory is
that of the largest process, on eight cores.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - standard cells
     - hold buffers
     - tree latency (ps)
     - skew (ps)
     - equivalence
     - make, flow
     - peak memory
   * - ``tmg_sched``
     - f62317b
     - 24,669
     - 877 (3.6%)
     - 169.7 to 172.2
     - 2.5
     - equal, 9 s
     - 1 min 12 s, 16 s
     - 0.8 GB
   * - ``tmg_fetch``
     - 836a1d4
     - 47,952
     - 6,094 (12.7%)
     - 234.3 to 552.4
     - 318.1
     - equal, 12 s
     - 2 min 18 s, 1 min 20 s
     - 1.3 GB
   * - ``tmg_exec``
     - 0aefcfb
     - 30,096
     - 5,769 (19.2%)
     - 156.4 to 159.3
     - 2.9
     - equal, 4 s
     - 1 min 10 s, 28 s
     - 0.6 GB
   * - ``tmg_host``
     - 0aefcfb
     - 43,200
     - 4,487 (10.4%)
     - 283.0 to 289.4
     - 6.5
     - equal, 5 s
     - 1 min 19 s, 37 s
     - 1.0 GB
   * - ``tmg_fb``
     - 0aefcfb
     - 85,807
     - 9,860 (11.5%)
     - 236.3 to 239.6
     - 3.3
     - equal, 15 s
     - 1 min 48 s, 55 s
     - 1.5 GB
   * - ``tmg_xt``
     - 0aefcfb
     - 26,294
     - 2,560 (9.7%)
     - 219.1 to 221.3
     - 2.2
     - equal, 3 s
     - 1 min 7 s, 27 s
     - 0.7 GB

The fetch unit's skew lies between its memory macros and its registers. On
the routed tree at WC the 16 macros take the clock 252 to 431 ps after the
port, behind their row gates, and the 7,390 registers 549 to 592 ps after
it. The run meets setup and hold with that skew. On commit 23877f8 the
tree step gave the unit a skew of 71.4 ps.

Against the runs of commit 23877f8, whose constraints held every input
300 ps past the ideal edge, the hold buffers rose from 5,157 to 5,769 in
``tmg_exec``, from 1,734 to 4,487 in ``tmg_host``, from 4,479 to 9,860 in
``tmg_fb`` and from 201 to 2,560 in ``tmg_xt``, most of them inserted by
the repair after the clock tree. Inputs are now held 20 ps past the clock
at the reference register, and the repair keeps 40 ps of hold in hand
(``HOLD_SLACK_MARGIN``). In ``tmg_exec``, 993 of the 5,136 cells that head
a chain of hold buffers are reached from an input port, mostly
``sched_exec_start_i``, ``sched_exec_mload_i`` and ``sched_exec_issue_i``,
and the others from its registers alone. A second run of ``make
pnr-tmg_exec`` on commit 0aefcfb repeated every figure of the first.
The lane, the readout lane and the small build are laid out on these
constraints in the closure runs (Layout, Closure runs).

Layout
------

Closure runs
~~~~~~~~~~~~

The RTL of commit 836a1d4 was laid out run by run with ``make pnr-<run>``
on eight cores shared with CI and other runs. The lane block was laid out
from commit d7a0947, whose lane RTL is that of 836a1d4. The readout lane
block was laid out from commit 56b5626, which adds ``tmg_frame_mul`` to the
modules that the readout lane's synthesis keeps, and the small build from
commit 323c6c2 on the abstracts and timing models of those two block runs.
Every run below routed with no DRC violation and no net left unrouted, and
met setup, hold, recovery and removal at both corners with no slew,
capacitance or fanout violation. The slacks are those of ``make
corners-<run>``. The pre-cursor, word and gate columns are the worst slacks
of the paths that their budgets cover (Constraints), where the run holds
them.

.. list-table::
   :header-rows: 1

   * - run
     - corner
     - setup (ps)
     - hold (ps)
     - recovery (ps)
     - removal (ps)
     - pre-cursor (ps)
     - word and flags (ps)
     - gate enable (ps)
   * - ``tmg_lane``
     - WC
     - +185.9
     - +36.0
     - +1,053.4
     - +125.1
     - +202.9
     - +185.9
     - +1,054.7
   * - ``tmg_lane``
     - BC
     - +354.5
     - +33.6
     - +1,762.7
     - +72.7
     - +1,087.5
     - +354.5
     - +1,348.7
   * - ``tmg_ro``
     - WC
     - +266.7
     - +26.9
     - +1,348.8
     - +313.9
     -
     -
     -
   * - ``tmg_ro``
     - BC
     - +1,475.7
     - +12.9
     - +1,908.6
     - +161.9
     -
     -
     -
   * - small build
     - WC
     - +229.7
     - +28.7
     - +1,722.2
     - +274.0
     - +784.6
     - +1,907.0
     -
   * - small build
     - BC
     - +1,206.4
     - +18.3
     - +2,352.2
     - +152.9
     - +1,980.0
     - +2,532.8
     -

The worst setup path of the lane is the word and flags from the crossbar,
within its budget. In the small build's top the pre-cursor and word paths
are timed whole, through the crossbar and the lanes' timing models. The
clock figures are those of ``make clocks-<run>``. The small build's skew
is that of CTS-0901 at the block clock pins, and in brackets that which
counts the latency inside the blocks (Tools manual). The utilization counts
the macros, and the flow times and peak memory are read from the flow's
logs, from the synthesized netlist to the abstract of each block and to
the final report of the small build.

.. list-table::
   :header-rows: 1

   * - figure
     - ``tmg_lane``
     - ``tmg_ro``
     - small build's top
   * - synthesized cells, layout estimate
     - 384,185, +13 ps
     - 451,681, +162 ps
     - 89,407, +9 ps
   * - standard cells
     - 465,655
     - 515,361
     - 182,099
   * - macros
     - 32
     - 8
     - 7
   * - die (um2)
     - 215,522
     - 244,056
     - 1,266,043
   * - utilization
     - 32.8%
     - 32%
     - 55%
   * - DRC, unrouted, slew, capacitance, fanout
     - 0
     - 0
     - 0
   * - clock latency (ps)
     - 769.4 to 777.8
     - 675.8 to 699.4
     - 540.3 to 1,299.1
   * - skew (ps)
     - 8.5
     - 23.6
     - 758.8 (39.7)
   * - hold buffers
     - 13,882 (3.0%)
     - 8,490 (1.6%)
     - 4,968 (2.7%)
   * - flow
     - 15 min 24 s
     - 12 min 28 s
     - 6 min 32 s
   * - peak memory of the layout tool
     - 7.5 GB
     - 7.2 GB
     - 6.3 GB
   * - equivalence
     - 13 of 13 equal
     - 6 of 6 equal
     - equal

Every one of the lane's 13 equivalence jobs ended equal: the top,
``tmg_tq``, ``tmg_env``, ``tmg_env_slot``, ``tmg_env_interp``,
``tmg_frame``, ``tmg_mix``, ``tmg_pd``, ``tmg_nco_table``,
``tmg_ram_sp``, the two ``tmg_pd_sample`` variants and the routed netlist
against the synthesized one. The variant with ``LAST`` 0 took 3,331 s of
its 3,600 s and the one with ``LAST`` 1 took 2,872 s, beside the readout
lane's layout and check. ``make pnr-tmg_lane`` passed as a whole, with
little of the budget to spare on a loaded machine. Every one of the
readout lane's six jobs ended equal: the top (95 s), ``tmg_tq`` (72 s),
``tmg_frame`` (46 s), ``tmg_frame_mul`` (7 s), ``tmg_nco_table`` and the
routed netlist against the synthesized one. With the frame multipliers
flat in ``tmg_frame``, a run from commit d7a0947 left that job without a
verdict at the end of its hour (3,590 s), with 864 compare points open in
the partial products of the tone multipliers, which sit behind the source
selects of the tone frame unit. ``make pnr-small`` passed as a whole. Its routed top was proved equal to
the reference of the boxed top in 29 s, with the three blocks and four
memories compared at their pins.

The readout lane's synthesized area is 72,911 um2, against 64,097 um2 on
commit 71d956b (Synthesis), so its block, about 494 um square, is larger
than the lane's, about 464 um. The small build's core is 1,123 um square,
with channels of 55.0 um across and 54.9 um up it. Every one of the 5,056
block pins of the small build's top meets the slew limit of 320 ps and the
capacitance limit at both corners (``make pins-small``). The slowest is
``g_lane[0].u_lane/lane_dac_data_o[102]`` at 189.0 ps, and no pin's net
has more than 13 loads. Counted with
its two lanes and its readout lane, the small build holds 41,222 hold
buffers in 1,628,770 standard cells (2.5%). The same floorplan on the
readout block of the run from commit d7a0947 (``make pnr-small`` on
commit e8c2517) also passed as a whole, with +165.5 ps of setup at WC,
+35.0 ps of hold at BC and 4,802 hold buffers.

The small build's first run on this RTL (``make pnr-small`` on commit
6b8da21) placed the blocks in a row along the bottom of a core of 1,674 by
753 um, with channels of 62.6 um. Global routing completed. Its tightest
area asked for 108% of what detailed routing can fill, where the run of
commit 32f060f had stopped at twice that, and 45 gcell edges stayed one
track over their adjusted capacity with free tracks left. After the
repairs of global routing the top missed setup at the slow corner by
359.2 ps at 46 endpoints, 43 of them ports of the left lane, whose host and
exec ports stand on its bottom edge, away from the top's logic. The worst
path ran from ``sync_i`` through 21 buffers to
``g_lane[0].u_lane/sync_i``. Detailed routing then stopped at pin access
(DRT-0073), because 84 pins of the right lane lay on no track of their
layer. The placement script had put the second and third block off the
track grid. The tree step reached its sinks at 892.4 to 1,650.5 ps (skew
758.2 ps at the block pins, 29.4 ps counting the latency inside the
blocks), and the repairs up to global routing inserted 6,822 hold buffers.
The run in the table above places the blocks in quadrants, turned toward
the top's logic, and lets ``place_macro`` put their pins on the tracks
(Flow, Small build).

Commit 23877f8
~~~~~~~~~~~~~~

The RTL of commit 23877f8, whose synthesizable RTL is that of the landing
apart from comments and formatting, was laid out on eight cores, with
never two runs of the blocks or the small build at once. ``make pnr`` was started as one command. It laid out the
lane, and it was stopped in the lane's equivalence check, whose proof of
``tmg_pd`` had by then run for 30 minutes beside another run of the same
proof (Equivalence). The other runs were then made by ``make pnr-<run>`` in
the same folder, the blocks before the small build, with the settings of
this commit. The runs of ``tmg_exec``, ``tmg_host``, ``tmg_fb`` and
``tmg_xt`` of this commit are replaced by their runs on the present
constraints (Constraint checks). The setup and hold slacks at each
corner are those of ``make corners-<run>``, which every layout run calls
after its final report and which times the routed design on the
parasitics of that report. The violation counts are those of the final
report's ``report_check_types``.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - standard cells
     - macros
     - setup, WC (ps)
     - hold, WC (ps)
     - setup, BC (ps)
     - hold, BC (ps)
     - DRC
     - unrouted
     - slew
     - capacitance
     - fanout
   * - ``tmg_lane``
     - ``make pnr-tmg_lane``
     - 450,004
     - 32
     - +326.6
     - +49.9
     - +1,111.2
     - +33.9
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``tmg_ro``
     - ``make pnr-tmg_ro``
     - 444,389
     - 8
     - +455.9
     - +27.2
     - +1,478.0
     - +16.6
     - 0
     - 0
     - 0
     - 0
     - 0
   * - small build
     - ``make pnr-small``
     - 197,811
     - 7
     - +5.8
     - +87.0
     - +1,104.3
     - +37.6
     - 0
     - 0
     - 8
     - 0
     - 0
   * - ``tmg_fetch``
     - ``make pnr-tmg_fetch``
     - 46,724
     - 16
     - +836.5
     - +76.7
     - +1,706.8
     - +37.4
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``tmg_sched``
     - ``make pnr-tmg_sched``
     - 24,052
     - 0
     - +595.6
     - +95.0
     - +1,234.5
     - +38.3
     - 0
     - 0
     - 0
     - 0
     - 0

Every run routes with no DRC violation and meets setup and hold at both
corners. On that RTL the small build's top misses the slew limit of 320 ps
at four pins, two in each lane: ``lane_host_status_o[0]`` at 468.3 ps and
466.7 ps, and ``lane_host_mem_o[116]`` at 338.1 ps and 334.1 ps, each with
the top's first buffer of the net behind it. The lane's timing model gives
each of these outputs a capacitance of 40.9 fF and a transition of 391 ps
at that load alone, before any wire of the top, because the lane's run
places no load on its outputs and its repair sees none. The lane's own
final report times these outputs within the limit, while its timing model
lumps the wire from each output buffer to the pin at the buffer. The other
runs meet every limit. The top meets setup at the slow corner by 5.8 ps.

A second attempt, on the synthesizable RTL of the same commit, loaded every
output of the two blocks with 20 fF in their layouts (``set_load`` under a
setting of the blocks' configuration), and laid out the lane, the readout
lane and the small build again. The lane then held 11,449 hold buffers in
451,784 standard cells (2.5%, skew 20.4 ps) and the readout lane 7,710 in
446,428 (1.7%, skew 30.8 ps), with every check met and both routed netlists
proved as above. The small build's top met setup by 165.2 ps with 23,000
hold buffers in 196,112 standard cells (11.7%), but missed the slew limit at
four other pins of the same kind, ``lane_host_mem_o[64]`` at 472.9 ps and
464.8 ps and ``lane_host_mem_o[106]`` at 358.3 ps and 358.2 ps, where the
lane's model gives 42.2 fF and 379 ps. The load was therefore not kept, and
the table gives the first attempt. In the present RTL,
``lane_host_status_o`` and ``lane_host_mem_o`` leave registers, and the
blocks' runs limit the load and slew of every output (Flow, Small build).
On the present RTL no block pin of the small build's top comes near the
slew limit (Closure runs).

Every routed netlist is proved equal to its RTL except one module of the
lane. The small build's top is proved equal to the reference of the boxed
top in 80 s, and ``tmg_fetch`` and ``tmg_sched`` in one check each.
The readout lane's five checks (its top, ``tmg_tq``, ``tmg_frame``,
``tmg_nco_table`` and the routed netlist against the synthesized one) end
equal. Of the lane's checks, the routed netlist against the synthesized
one and every kept module but ``tmg_pd`` end equal, and the proof of
``tmg_pd`` ends undecided (Equivalence).

.. list-table::
   :header-rows: 1

   * - run
     - clock latency (ps)
     - skew (ps)
     - hold buffers
     - flow
     - peak memory of the layout tool
   * - ``tmg_lane``
     - 662.7 to 689.6
     - 26.9
     - 13,014 (2.9%)
     - 31 min 43 s
     - 7.7 GB
   * - ``tmg_ro``
     - 691.8 to 719.9
     - 28.1
     - 7,132 (1.6%)
     - 18 min 48 s
     - 6.7 GB
   * - small build
     - 510.6 to 1,040.3
     - 529.7
     - 24,241 (12.3%)
     - 11 min 14 s
     - 5.9 GB
   * - ``tmg_fetch``
     - 258.3 to 329.8
     - 71.4
     - 6,008 (12.9%)
     - 3 min 32 s
     - 1.1 GB
   * - ``tmg_sched``
     - 166.1 to 169.5
     - 3.3
     - 318 (1.3%)
     - 1 min 19 s
     - 0.6 GB

Latency and skew are those of the clock tree step itself, before any
repair, over every register and macro clock pin. Hold buffers are those
that the repairs after the tree, after global routing and after detailed
routing inserted, counted against the run's standard cells. The flow times
are the wall times of the flow's steps from the synthesized netlist to the
final report, with the abstract and timing models of the blocks, read from
the flow's logs, on a machine shared with CI and equivalence checks.

Release 1.0 layout
~~~~~~~~~~~~~~~~~~

Commit 9f55fb3, the input commit of release 1.0, was laid out by ``make
pnr`` as one command. It ran the eight runs one after another and exited 0
after 79 minutes on eight cores, which a run of CI shared during the lane's
run. The setup and hold slacks at each corner are those of ``make
corners-<run>``, which every layout run calls after its final report and
which times the routed design on the parasitics of that report. The
violation counts are those of the final report's ``report_check_types``.
The equivalence check is the last step of each run, or ``make
equiv-routed-<run>`` on a finished run. Every figure of the table is the
same as that of the earlier runs of each layout alone on the same RTL and
settings.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - standard cells
     - macros
     - setup, WC (ps)
     - hold, WC (ps)
     - setup, BC (ps)
     - hold, BC (ps)
     - DRC
     - unrouted
     - slew
     - capacitance
     - fanout
     - equivalence
   * - ``tmg_lane``
     - ``make pnr-tmg_lane``
     - 404,243
     - 32
     - +355.4
     - +41.7
     - +1,191.1
     - +36.3
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_ro``
     - ``make pnr-tmg_ro``
     - 529,383
     - 8
     - +224.3
     - +59.8
     - +1,465.4
     - +33.2
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - small build
     - ``make pnr-small``
     - 179,682
     - 7
     - +3.2
     - +89.0
     - +1,324.4
     - +29.5
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_fetch``
     - ``make pnr-tmg_fetch``
     - 46,724
     - 16
     - +836.5
     - +76.7
     - +1,706.8
     - +37.4
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_sched``
     - ``make pnr-tmg_sched``
     - 24,052
     - 0
     - +595.6
     - +95.0
     - +1,234.5
     - +38.3
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_exec``
     - ``make pnr-tmg_exec``
     - 29,398
     - 0
     - +584.8
     - +89.2
     - +1,554.4
     - +38.2
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_host``
     - ``make pnr-tmg_host``
     - 19,386
     - 0
     - +1,197.3
     - +87.5
     - +1,665.0
     - +38.1
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal
   * - ``tmg_fb``
     - ``make pnr-tmg_fb``
     - 79,968
     - 0
     - +1,146.1
     - +93.9
     - +1,827.3
     - +39.3
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal

The small build's macros are its two lane blocks, its readout block and
the four macros of its instruction memory. The summary table that ``make
pnr`` prints at its end shows "not run" in the equivalence column of
``tmg_lane`` and ``tmg_ro``, because it reads the log of a single check,
while these two runs prove their netlists module by module. Each run's
``equiv/summary.txt`` lists its checks, and all 15 of the two runs ended
equal (Equivalence).

The flow times below are the wall times of the flow's steps from the
synthesized netlist to the final report, with the abstract and timing
models of the blocks, read from the flow's logs of the same run.

.. list-table::
   :header-rows: 1

   * - run
     - flow
     - peak memory of the layout tool
   * - ``tmg_lane``
     - 24 min 27 s
     - 6.6 GB
   * - ``tmg_ro``
     - 16 min 9 s
     - 8.2 GB
   * - small build
     - 8 min 18 s
     - 5.4 GB
   * - ``tmg_fetch``
     - 1 min 34 s
     - 1.1 GB
   * - ``tmg_sched``
     - 41 s
     - 0.6 GB
   * - ``tmg_exec``
     - 44 s
     - 0.6 GB
   * - ``tmg_host``
     - 33 s
     - 0.6 GB
   * - ``tmg_fb``
     - 1 min 21 s
     - 1.4 GB

Blocks
~~~~~~

Both blocks pass every check of their runs. The repair after detailed
routing found the lane with hold met by 14 ps and six pins at their slew
or load limit, and ended one round later with no pin over a limit and
36 ps of hold, after adding 1,648 hold buffers.

The blocks hold many hold buffers: 65,551 in the lane and 88,982 in the
readout lane, about 16% and 17% of their cells. Two causes were found. The
clock trees are unbalanced across the clock gates (skew 439 ps in the lane
and 355 ps in the readout lane after clock tree synthesis, latency 503 to
942 ps in the lane and 467 to 822 ps in the readout lane), and the input
ports are timed against an ideal clock edge while the registers behind
them take the clock 470 to 940 ps later. A 300 ps minimum input delay
therefore leaves each input path several hundred picoseconds short of
hold. The path from the lane's ``host_tb_value_i[30]`` runs through 46
hold buffers. A run of ``tmg_fetch`` with a skew limit of 60 ps on its tree
(``CTS_ARGS``) ended with a skew of 41 ps and 5,126 hold buffers instead of
6,008. Both changes are made in the runs of Block clock trees below.

Block clock trees
~~~~~~~~~~~~~~~~~

The skew of the blocks' trees lies at the memory macros, not at the clock
gates of the logic. A tree built on the placed lane of the first attempt
below with the release's tree settings, by a script of the tree step alone
at the slow corner and not by make, took the clock to the registers at 793
to 815 ps, those behind a clock gate and the ungated ones alike, but to
the 32 envelope memory macros behind their row gates at 472 to 801 ps
(skew 343 ps). On the readout lane the registers were at 765 to 793 ps and
the eight weight memory macros at 350 to 467 ps (skew 444 ps). A path from
such a macro to a register needs hold padding of up to that difference,
less its own delay. The integrated clock gates themselves take the clock earlier
than their registers, as they must, and reports of skew that include them
show a larger figure.

Two settings are made for the blocks alone. The tree is built with a skew
limit of 60 ps, which takes in the macro pins, and with the option that
balances each branch behind a gate against the rest of the tree. The
ports are timed from the clock at one ungated register of the block
(Constraints), so that an input driven by a register at the same depth of
tree needs no hold padding.

The first attempt was laid out from commit 6f8e45b by ``make
pnr-tmg_lane`` and ``make pnr-tmg_ro``, one after the other. The release
figures are those of commit 9f55fb3 above, whose RTL has fewer clock gates.
Skew and latency are those of the tree step itself, before any repair, over
every register and macro clock pin. Hold buffers are those that the repairs
after the tree, after global routing and after detailed routing inserted.

.. list-table::
   :header-rows: 1

   * - figure
     - ``tmg_lane``, release
     - ``tmg_lane``, first attempt
     - ``tmg_ro``, release
     - ``tmg_ro``, first attempt
   * - skew (ps)
     - 439.1
     - 22.8
     - 354.5
     - 21.1
   * - clock latency (ps)
     - 503.1 to 942.3
     - 614.7 to 637.6
     - 467.3 to 821.8
     - 647.3 to 668.4
   * - tree depth (cells)
     - 15 to 27
     - 14 to 17
     - 11 to 22
     - 15 to 20
   * - hold buffers
     - 65,551
     - 11,762
     - 88,982
     - 29,039
   * - standard cells
     - 404,243
     - 358,657
     - 529,383
     - 466,411
   * - hold buffers in the standard cells
     - 16.2%
     - 3.3%
     - 16.8%
     - 6.2%
   * - setup, WC (ps)
     - +355.4
     - +386.6
     - +224.3
     - +484.3
   * - hold, WC (ps)
     - +41.7
     - +55.3
     - +59.8
     - +38.5
   * - setup, BC (ps)
     - +1,191.1
     - +1,476.0
     - +1,465.4
     - +1,515.2
   * - hold, BC (ps)
     - +36.3
     - +34.7
     - +33.2
     - +27.3
   * - DRC, unrouted, slew, capacitance, fanout
     - 0
     - 0
     - 0
     - 0
   * - equivalence
     - equal
     - equal (10 checks)
     - equal
     - equal (5 checks)

Both blocks of the first attempt pass every check of their runs. Of the
readout lane's 29,039 hold buffers, 27,836 came from the repair after the
tree, which found 26,853 endpoints under the 40 ps of hold kept in hand
(``HOLD_SLACK_MARGIN``) but only a few that failed hold, by 6.4 ps at
worst, all at data inputs of the weight memory macros. The lane's repair
after the tree found 11,070 endpoints under the margin, the worst at
-23.4 ps, also at memory data inputs. The timing models now ask for inputs
to be held up to 563 ps (lane) and 593 ps (readout lane) after the clock
edge at the block pin, which is the latency of the block's tree. Their
largest setup time at an input fell from the 2,098 ps of the release to
1,512 ps in the lane (``exec_tq_entry_i[98]``) and 1,335 ps in the readout
lane (``host_tb_value_i[6]``), both in the slow corner model.

The small build was then laid out by ``make pnr-small`` from the blocks of
the first attempt, at commit 6f8e45b, with the top's settings of the
release.

.. list-table::
   :header-rows: 1

   * - figure
     - small build's top, release
     - small build's top, first attempt
   * - skew (ps)
     - 97.3
     - 340.1
   * - clock latency (ps)
     - 780.5 to 877.8
     - 642.7 to 982.8
   * - hold buffers
     - 22,104
     - 20,061
   * - standard cells
     - 179,682
     - 177,727
   * - hold buffers in the standard cells
     - 12.3%
     - 11.3%
   * - setup, WC (ps)
     - +3.2
     - +6.0
   * - hold, WC (ps)
     - +89.0
     - +79.9
   * - setup, BC (ps)
     - +1,324.4
     - +1,396.4
   * - hold, BC (ps)
     - +29.5
     - +32.6
   * - DRC, unrouted, slew, capacitance, fanout
     - 0
     - 0
   * - equivalence
     - equal
     - equal

The top passes every check. Counted with its two lanes and its readout
lane, the small build holds 72,624 hold buffers in 1,361,452 standard cells
(5.3%), against 242,188 in 1,517,551 (16.0%) in the release. The top's
own hold buffers fell only by a tenth, because the padding of the block
inputs moved from inside the blocks to the top's side of their pins. The
blocks' models now ask for each input to be held for the latency of the
block's tree, while the top's tree reaches the block pins and the top's
registers at about the same time (``CTS_ARGS`` of the top). The repair after
the top's tree found 5,415 endpoints short of hold, the worst by 704 ps at
``g_ro[0].u_ro/adc_ro_data_i[31]``, and inserted 18,279 hold buffers. The
top's tree would have to take in the blocks' latency, and its own ports be
timed from a register of its own tree, as the blocks' are, before these
buffers go. That setting was not made or laid out here.

The second attempt keeps 10 ps of hold in hand in the readout lane instead
of 40 ps (``HOLD_SLACK_MARGIN``), and was laid out from commit 56cd38f by
``make pnr-tmg_ro``. Its tree is that of the first attempt. The repair
after the tree found 324 endpoints under the margin and inserted 995 hold
buffers, and the repair after global routing inserted 4,462, most of them
on endpoints that met hold by a narrow margin. The repair after detailed
routing found hold met by 11.3 ps and inserted none. The lane was not laid
out again and keeps the settings of the first attempt.

.. list-table::
   :header-rows: 1

   * - figure
     - ``tmg_ro``, release
     - ``tmg_ro``, first attempt
     - ``tmg_ro``, second attempt
   * - skew (ps)
     - 354.5
     - 21.1
     - 21.1
   * - clock latency (ps)
     - 467.3 to 821.8
     - 647.3 to 668.4
     - 647.3 to 668.4
   * - hold buffers
     - 88,982
     - 29,039
     - 5,457
   * - standard cells
     - 529,383
     - 466,411
     - 442,859
   * - hold buffers in the standard cells
     - 16.8%
     - 6.2%
     - 1.2%
   * - setup, WC (ps)
     - +224.3
     - +484.3
     - +480.1
   * - hold, WC (ps)
     - +59.8
     - +38.5
     - +24.1
   * - setup, BC (ps)
     - +1,465.4
     - +1,515.2
     - +1,503.7
   * - hold, BC (ps)
     - +33.2
     - +27.3
     - +11.8
   * - DRC, unrouted, slew, capacitance, fanout
     - 0
     - 0
     - 0
   * - equivalence
     - equal
     - equal (5 checks)
     - equal (5 checks)

The small build was laid out again by ``make pnr-small`` at commit
d52a35e, from the lane of the first attempt and the readout lane of the
second. These are the settings that are kept.

.. list-table::
   :header-rows: 1

   * - figure
     - small build's top, release
     - small build's top, second attempt
   * - skew (ps)
     - 97.3
     - 521.2
   * - clock latency (ps)
     - 780.5 to 877.8
     - 404.3 to 925.5
   * - hold buffers
     - 22,104
     - 18,258
   * - standard cells
     - 179,682
     - 173,897
   * - hold buffers in the standard cells
     - 12.3%
     - 10.5%
   * - setup, WC (ps)
     - +3.2
     - +219.8
   * - hold, WC (ps)
     - +89.0
     - +76.4
   * - setup, BC (ps)
     - +1,324.4
     - +1,379.7
   * - hold, BC (ps)
     - +29.5
     - +29.3
   * - DRC, unrouted, slew, capacitance, fanout
     - 0
     - 0
   * - equivalence
     - equal
     - equal

The top passes every check. Counted with its blocks, the small build holds
47,239 hold buffers in 1,334,070 standard cells (3.5%). The repair after
the top's tree found 5,109 endpoints short of hold, the worst by 525 ps at
``u_host.u_mem.rd_id_q[2]``, and inserted 11,704 hold buffers. The top's
tree and port timing were not changed in either attempt.

The settings of the second attempt are those of the layouts of commit
23877f8 above, with the predistorter in the lane. The lane's tree reaches
its registers and macros at 662.7 to 689.6 ps (skew 26.9 ps) and the
readout lane's at 691.8 to 719.9 ps (skew 28.1 ps). The lane holds 13,014
hold buffers in 450,004 standard cells (2.9%) and the readout lane 7,132
in 444,389 (1.6%), against 65,551 (16.2%) and 88,982 (16.8%) in the
release. The small build's top holds 24,241 in 197,811 (12.3%), with a
skew of 529.7 ps, and counted with its blocks the small build holds 57,401
hold buffers in 1,542,208 standard cells (3.7%).

Small build
~~~~~~~~~~~

The top's clock tree is balanced on its own registers and the block pins,
without the blocks' insertion delays (``CTS_ARGS`` of the top in
``syn/config.mk``), and reaches them in 781 to 878 ps (skew 97 ps). The
repairs add 22,104 hold buffers. Layers M6 and M7 are blocked over the
three blocks after the supply grid is built (``syn/top_obstructions.tcl``),
so that no signal wire crosses a block and long nets go round the blocks
through the channels, where repair can buffer them. The routed netlist is
proved equal to the reference of the boxed top, with the three blocks and
four memories compared at their pins, in 37 s.

These two settings came from two earlier attempts on the same RTL. The
first balanced the top's tree against the clock latency that the blocks'
timing models carry. That put the top's registers 601 to 1,503 ps behind
the clock port (skew 902 ps). Input ports, timed against the ideal edge,
then needed chains of hold buffers of about 1,600 ps, and paths into the
blocks missed setup at 1,180 endpoints (worst -848.4 ps, from
``u_host.tb_load_q[30]`` through 24 buffers across the die into
``g_lane[1].u_lane/host_tb_value_i[30]``), because the blocks' models ask
for their inputs up to 2,098 ps before the clock edge at the block pin.
The second built the tree on the top's own registers and met setup and
hold at both corners, but left 59 pins over the slew limit (worst 537 ps
against 320 ps). Each was the input of a buffer at the end of a net of
about 420 to 480 um that ran straight across a block, where no buffer can
be placed. The obstructions over the blocks cleared them.

Units of the large build
~~~~~~~~~~~~~~~~~~~~~~~~

On the present constraints, ``tmg_fetch``, ``tmg_sched``, ``tmg_exec``,
``tmg_host`` and ``tmg_fb`` pass every check with the repair margins of
``syn/config.mk`` (Constraint checks gives each run and its commit). Hold
at the fast corner ends between 33.0 and 36.0 ps in every unit, just under
the 40 ps kept in hand through the earlier repairs. To keep that margin,
the repairs added from 877 hold buffers (``tmg_sched``) to 9,860
(``tmg_fb``). In every unit run, ``tmg_xt`` included, the repair after
detailed routing added no hold buffer. The routed fetch unit
holds 16 integrated clock gates, one for each instruction memory macro,
and its equivalence check compared the 16 macros at their pins. ``tmg_sched`` needs a die wider than its cells do for its 3,482
pins, so ``syn/config.mk`` lowers its utilization, as it does for
``tmg_host``.

Equivalence
-----------

Every routed netlist is checked against its RTL. For ``tmg_fetch``,
``tmg_sched``, ``tmg_exec``, ``tmg_host`` and ``tmg_fb``, and for the small
build's top with its blocks as boxes, one check compares the routed netlist
with the reference that synthesis writes from the RTL, guided by the
intermediate netlists (stages) of the same synthesis run. ``make
equiv-synth UNIT=<name>`` runs the same check on a unit's synthesized
netlist.

``tmg_lane`` and ``tmg_ro`` are proved module by module. Their unit runs keep
the modules below whole, with the ports of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - modules kept whole
   * - ``tmg_lane``
     - ``tmg_env``, ``tmg_env_slot`` (2 instances in ``tmg_env``),
       ``tmg_env_interp`` (2 instances in ``tmg_env``), ``tmg_frame``,
       ``tmg_mix``, ``tmg_pd``, ``tmg_pd_sample`` (8 instances in
       ``tmg_pd``), ``tmg_tq``, ``tmg_nco_table`` (32 instances),
       ``tmg_ram_sp`` (4 instances in ``tmg_env``)
   * - ``tmg_ro``
     - ``tmg_frame``, ``tmg_tq``, ``tmg_nco_table`` (64 instances)

``tmg_nco`` and ``tmg_ro_tone`` stay in the unit's top, because they take
gated clocks at their ports. A module with two clock inputs can be compared
alone only without the control rule, while in the top their registers sit
behind the same clock gate cells as in the RTL. The envelope slot and
interpolator take the slot's gated clock as well, but they are kept, because
flattened into ``tmg_env`` they stop the proof of ``tmg_env`` (below). Their
own proofs run without the control rule, and the gate and its enable are
proved in ``tmg_env``. ``tmg_pd`` takes the free clock and holds its own
gate, as ``tmg_mix`` does. The products, sums, rounding and saturation of
each of its eight output samples sit in a ``tmg_pd_sample`` of their own,
which is kept, so that each of its checks holds the 24 products of one
sample. The check of ``tmg_pd`` then holds the history, gate, sets and
output register, with the eight instances compared at their pins. A sample
module takes the predistorter's gated clock at its one clock port, and the
gate and its enable are proved in ``tmg_pd``. On commit 23877f8 ``tmg_pd``
was kept whole, with all 192 products, and its proof ended undecided
(Results below). The RAM wrapper is kept in the lane because, flattened into
``tmg_env``, the check's guide through the stages stopped on the clock gates
of the four envelope memories, which it could not pair one to one, and the
proof of ``tmg_env`` went on without the guide for over 15 minutes before it
was stopped. Kept, each memory gate is proved with its wrapper alone. The
readout lane's weight memory is proved within its top.

The check builds every kept module and the unit's top once more on its
own, with the kept modules below it as black boxes, which gives the
reference and the stages of that module (the netlists of these builds are
not used). These builds make each operator as the unit's run made it,
from a record that the unit's run writes. It then proves each module of the
unit's netlist against its RTL, with the kept modules below it compared at
their pins, and last the routed netlist against the synthesized one, gate
for gate. Each of these proofs has an hour of its own, and the unit passes
only when all of them pass.

Keeping the modules costs little. The layout estimate of ``make synth
UNIT=lane`` on the RTL of commit 2102017, which is that of 9f55fb3, met the
clock with 40 ps to spare (280,544 cells, area 49,433 um2) with six modules
kept, and with 18 ps (285,066 cells, area 49,614 um2) with the envelope slot
and interpolator kept as well. The lane's layout takes this netlist. The
estimate of ``make synth UNIT=ro`` met the clock with 8 ps. Flat, on the RTL
before the memory clock gates and the split of the frame unit, the lane and
the readout lane met it with 11 ps and 24 ps.

Cause of the open points
~~~~~~~~~~~~~~~~~~~~~~~~

The clock tree did not change the gates. The routed lane and readout lane of
commit ec8f408 hold as many integrated clock gate cells as their RTL has
gates (5 and 26), and the flat check of the synthesized lane, which has no
clock tree, did not reach a verdict either. That check follows the synthesis
stages from the RTL to the netlist, and this guide alone took 5.7 GB for the
flat lane and about 11 GB for the flat readout lane, on a shared machine of
24 GB. Where less memory was free, the check dropped the guide after about 5
minutes and started again without it, and one run was killed (signal 9)
while the machine had no memory free. Without the guide the datapath has to
be matched to the RTL unaided. With the guide, the points still open after
its first step were the registers behind the NCO's sine and cosine tables,
the NCO's correction products and the mixer's products. The open points are
therefore in the datapath, and they come from the size of the flat unit, not
from the clock gates. The largest proof of a module took 3.6 GB (the readout
lane's top).

Module by module, two proofs of the lane stayed open until the envelope
slot and interpolator were kept and the builds alone followed the unit's
operators:

* ``tmg_env``, with the slots and interpolators flattened into it. The
  guide's first step, from the reference to the first stage of the build
  alone, refuted the next state of both slots' ``next_state_q`` and of
  ``turn_q`` and ``bank_active_q``. These registers form one loop through
  the slots' read requests and ``slot_env_announced_o``. Synthesis removes
  the low five bits of ``fetch_need_q``, which are constant from reset,
  and then the low bits of ``fetch_limit_q``, which only the comparison
  with them read. The guide found no partner for five bits of slot 0's
  ``fetch_limit_q`` and one of slot 1's. The proof went on without the
  guide and was stopped undecided after 16, 9 and 46 minutes in earlier
  runs. A reset in the job (``rst_n`` held for two clocks) and the keys
  for clock gates and their copies left the guide as it was. With the
  slot and interpolator kept, the step has no such loop. ``tmg_env``
  proves in seconds, and the slot's own guide runs through with only the
  five bits of ``fetch_limit_q`` left to the search.
* ``tmg_mix``. A module alone was built for the port delays of
  ``syn/tmg.sdc``, while the unit's run builds a kept module for the times
  of its place in the lane. The mixer's products came out as other adder
  trees, and the guide's last step, from the build alone to the lane's
  module, left 224 points open (the next values of ``mix_term_q1`` and
  ``mix_lane_data_o``). Run again in this way, the job used its hour and
  ended without a verdict, with 483 compare points open. Built alone with
  the operators of the unit's run, the mixer still differs from the lane's
  in its cells, but the step closes.

What a pass does not claim
~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks let the following off, and the equivalence check names each of
them in its pass line. The settings behind them are listed in the Tools
manual.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - not claimed
   * - free registers, one-way power-up
     - Registers are not paired one to one. A pass means that every
       power-up state of the netlist behaves as some power-up state of the
       RTL.
   * - word-level reference
     - The form of the RTL's clock, enable and reset logic, such as logic
       that cancels, is not judged.
   * - dropped cells
     - Tap, filler and decap cells are not compared.
   * - boxes compared at their pins
     - Nothing inside a box is claimed by the proof of the level above it.
       A kept module is proved by a job of its own, so the claim for a unit
       rests on every job passing.
   * - clock crossings
     - Crossings between clocks are not signed off. Every unit has one
       clock.
   * - no control rule (small build's top with blocks as boxes,
       ``tmg_env_slot`` and ``tmg_env_interp``)
     - Glitches on clocks and resets are not looked for. In the two
       envelope modules the gated clock enters at a port, and the proof of
       ``tmg_env`` covers the gate and its enable, but not a glitch that
       the netlist of the slot or interpolator might put on a clock or
       reset of its own.

Results
~~~~~~~

The checks below are those of the release run of ``make pnr`` on commit
9f55fb3, which proves each kept module of the synthesized netlist against
its RTL and then the routed netlist against the synthesized one, gate for
gate. Times are the wall times of each proof, as the run's
``equiv/summary.txt`` gives them, and do not include the builds of the
modules alone. Registers count the flip-flops and clock gates of the
synthesized module, and boxes count kept modules and macros.

.. list-table::
   :header-rows: 1
   :widths: 22 22 14 14 14 14

   * - unit
     - module
     - registers
     - boxes
     - verdict
     - time
   * - ``tmg_lane``
     - ``tmg_lane`` (top)
     - 3,748
     - 36
     - equal
     - 48 s
   * - ``tmg_lane``
     - ``tmg_tq``
     - 4,925
     - 0
     - equal
     - 1 min 17 s
   * - ``tmg_lane``
     - ``tmg_env``
     - 15
     - 8
     - equal
     - 2 s
   * - ``tmg_lane``
     - ``tmg_env_slot``
     - 5,169
     - 0
     - equal
     - 35 s
   * - ``tmg_lane``
     - ``tmg_env_interp``
     - 936
     - 0
     - equal
     - 10 s
   * - ``tmg_lane``
     - ``tmg_frame``
     - 7,183
     - 0
     - equal
     - 1 min 12 s
   * - ``tmg_lane``
     - ``tmg_mix``
     - 706
     - 0
     - equal
     - 21 s
   * - ``tmg_lane``
     - ``tmg_nco_table``
     - 0
     - 0
     - equal
     - 2 s
   * - ``tmg_lane``
     - ``tmg_ram_sp``
     - 1
     - 8
     - equal
     - under 1 s
   * - ``tmg_ro``
     - ``tmg_ro`` (top)
     - 24,339
     - 74
     - equal
     - 2 min 48 s
   * - ``tmg_ro``
     - ``tmg_tq``
     - 4,925
     - 0
     - equal
     - 41 s
   * - ``tmg_ro``
     - ``tmg_frame``
     - 20,128
     - 0
     - equal
     - 1 min 17 s
   * - ``tmg_ro``
     - ``tmg_nco_table``
     - 0
     - 0
     - equal
     - 3 s

On commit 23877f8, with the predistorter, every module of the lane but
``tmg_pd`` and every module of the readout lane is proved equal to its RTL,
and both routed blocks to their synthesized netlists. The lane's checks
took 4 s (``tmg_env``, ``tmg_nco_table``) to 2 min 39 s (``tmg_frame``), and
the routed lane 34 s. The readout lane's took 3 s to 3 min 7 s (its top),
and the routed readout lane 18 s. These figures come from the lane's check
run again on the routed lane of ``make pnr-tmg_lane`` by a copy of the
module script that leaves out ``tmg_pd``, after ``make pnr`` was stopped,
and from ``make pnr-tmg_ro``. The proof of ``tmg_pd`` was run by
``tools/equiv.sh`` on the lane's synthesized netlist, which is the one laid
out. It ended undecided after 3,593 s on two threads at 4.7 GB, with 3,303
of its compare points open, the hardest over about 2,100 gates and 106
inputs and registers. A second run, with a budget
of 9,000 s on four threads, was stopped after 3,840 s without a verdict,
because the layouts and CI that ran beside it needed its memory. The
module holds 5,355 registers and 192 products of 16 by 16 bits between
them. No routed netlist of that RTL with the predistorter is therefore
fully proved equal to it. The crossbar, a unit of its own in the large build, and
the small build's top, which holds it, are proved in one check each. The
per-sample modules split this proof into a check for each of the two
variants of one sample, and both ended equal in the lane's layout of the
present RTL (Closure runs).

The release's checks follow. Both synthesized netlists are proved equal to
their RTL, module by module. The synthesized netlist of ``tmg_fetch``, which has clock gates on
its instruction memory, was proved equal to its RTL in one check of 36 s by
``make equiv-synth UNIT=fetch``, with its 16 memory macros compared at
their pins. That check was not run again on commit 9f55fb3, whose ``make
pnr`` proves the routed fetch unit equal to its RTL in 13 s.

The step from the routed to the synthesized netlist, gate for gate, passed
on both blocks as the last step of their layout runs, in 17 s each. Every
module proof of these runs passed as well, so both routed blocks are
proved equal to their RTL. The routed netlists of the five other units are
proved equal to their RTL in one check each, in 5 to 27 s, and the routed
netlist of the small build's top is proved equal to the reference of the
boxed top, with the blocks and memories as boxes compared at their pins
(see Layout).

Timing cases
============

Earlier estimates missed the clock by 224 ps (small build) and 276 ps
(large build). At commit ec8f408 the closest paths of the small build's
estimate, by ``make synth-small``, were those below, with the closest of
the large build, by ``make synth-large``. At commit 9f55fb3 the closest
are those named under Synthesis (+110 ps large, +8 ps small).

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - build
     - path
     - slack (ps)
     - unit
   * - small
     - ``u_env.g_slot[0].u_slot.s2_entry_lo_q`` to
       ``slot_interp_diff_i_o`` in an output lane
     - +9
     - ``tmg_env_slot``
   * - small
     - ``u_host.timebase_q`` to ``u_frame.u_out.busy_until_q`` in the
       readout lane
     - +37
     - ``tmg_host``, ``tmg_frame``
   * - small
     - ``u_sched.issue_q`` to ``u_exec.entry_time_q2``
     - +42
     - ``tmg_sched``, ``tmg_exec``
   * - large
     - ``u_tq.tq_release_valid_q`` to
       ``u_frame.g_tone.u_tone.tone_delta_q1`` in a readout lane
     - +157
     - ``tmg_tq``, ``tmg_frame``

Power
=====

``make power`` measures the power target on the synthesized ``tmg_lane`` and
``tmg_ro``, each synthesized flat with no module kept. Every block is
measured and judged against the limit, also after the other has failed,
and a summary of both ratios ends the run.

The lane's testbench ``dv/power/tb.sv`` holds three instances of the netlist
side by side, with one timebase, one host memory port and the same lane
enable and bank select. All get the same envelope rows in bank 1, which is
then made active. One lane then plays continuously. Each of its two slots starts a
64-sample pulse every 8 cycles, on frames 0 and 1 with interpolation 1 and 2,
and every pulse is retuned once mid-pulse (a ``vz`` on frame 0, a ``freq`` on
frame 1). The entries enter the lane's queue port 48 cycles ahead of their
word, one per cycle at most. The second lane gets no entry. These two keep
the identity set. The third lane takes the playing lane's entries in the
same cycles and plays through a non-identity set (see Predistorting lane).
The testbench stands in for the crossbar's register between the three.

The readout lane's testbench ``dv/power/tb_ro.sv`` holds two instances of
its netlist in the same way, with one timebase, one host memory port, one
ADC word and the same shift and discriminator settings. Both get the same
256 weight rows, each tone's weights a gain of 8,000 to 14,000 over the
rows turned by a phase of its own. The ADC word carries eight tones of 700
LSB each, tone k at about (k + 1) x 40 MHz on the frequency of tone frame
k, with up to 20 LSB of noise. One readout lane sets its eight tone frames
a word ahead of its first window and then acquires all eight tones in
back-to-back windows of 200 words, each from its own weight start row.
The other gets no entry. The testbench checks that the busy lane integrates
in every cycle of the window and gives every window a result on all eight
tones at the window's result time, each within 5% of the magnitude that
its tone amplitude and weights give. The idle lane must never integrate,
drop a window or post a result.

Over a window of 2,000 cycles, which opens once playback is steady (cycle
600) or once acquisition results come out (cycle 1,000), the
simulator writes the activity of every net of every instance in SAIF. A
flop toggle is a change of the output of a flop cell (``DFFHQN*`` and
``DFFASRHQN*``). The memory macros and the testbench are not counted. Flop
cells start from values drawn from the seed, so a flop that is never loaded
still holds a defined value and does not count as unknown.

The same activity, copied onto the pins of every cell, drives
``report_power`` at the typical corner (TT, RVT) with the clock of
``syn/tmg.sdc``, an ideal clock and no wire parasitics. The report runs in
the layout tool, whose ``report_power`` is OpenROAD's. OpenSTA on its own
(``sta``) had not finished the first of the two reports on the flat lane
netlist after 40 minutes, where the layout tool took under 10 minutes for
both on a loaded machine. The clock network's part is that of the clock
gates, since the synthesized netlist has no clock tree, and the clock pins
of the flops count as sequential power.

On commit 9f55fb3, the input commit of release 1.0, ``make power`` passed
in under three minutes. Each lane has 28,786 flops. The playing lane
toggles 3,502.4 flops a cycle and the idle lane 5.25, a ratio of 0.150%
against the limit of 3%. The idle lane's toggles all come from copies of
the timebase: ``lane_timebase_q`` and ``u_tq.tq_insert_limit_q1`` (2.0 a
cycle each) and ``u_tq.tq_step_limits_q1`` (1.25). ``report_power`` gives
39.22 mW for the playing lane and 9.21 mW for the idle lane, with every
part as in the "after" columns under Memory clock gates.

Lane and readout lane
---------------------

The clock gates on the queue entries, the frame unit's banks, the envelope
slots' control, the lane's output register and the readout lane's word
control (Clock gates of the lanes) were measured by ``make power`` on
commit 258c8f2, against the release on commit 9f55fb3. ``make power`` now
measures both blocks as one command, with the readout lane's testbench
``dv/power/tb_ro.sv`` beside the lane's, and passed for each in about seven
minutes on eight cores shared with other jobs. The release had no readout
lane measurement. The predistorter and its crossbar are not part of the
lane measured here. Powers are in mW.

.. list-table::
   :header-rows: 1

   * - figure
     - lane playing, 9f55fb3
     - lane idle, 9f55fb3
     - lane playing, 258c8f2
     - lane idle, 258c8f2
     - readout acquiring, 258c8f2
     - readout idle, 258c8f2
   * - flops
     - 28,786
     - 28,786
     - 28,792
     - 28,792
     - 48,810
     - 48,810
   * - flop toggles per cycle
     - 3,502.4
     - 5.25
     - 3,502.4
     - 5.25
     - 7,748.7
     - 3.25
   * - idle against busy
     -
     - 0.150%
     -
     - 0.150%
     -
     - 0.042%
   * - internal power
     - 24.95
     - 5.03
     - 22.39
     - 0.168
     - 20.12
     - 0.322
   * - switching power
     - 10.12
     - 0.011
     - 10.61
     - 0.033
     - 13.54
     - 0.032
   * - leakage power
     - 4.16
     - 4.17
     - 4.16
     - 4.17
     - 1.07
     - 1.09
   * - total power
     - 39.22
     - 9.21
     - 37.16
     - 4.37
     - 34.74
     - 1.44
   * - of which sequential
     - 13.76
     - 5.03
     - 11.20
     - 0.147
     - 12.58
     - 0.310
   * - of which combinational
     - 13.19
     - 0.050
     - 13.25
     - 0.091
     - 17.90
     - 0.090
   * - of which clock network
     - 1.24
     - 0.0011
     - 1.67
     - 0.0034
     - 1.50
     - 0.0098
   * - of which memory macros
     - 11.04
     - 4.12
     - 11.04
     - 4.12
     - 2.75
     - 1.03

The gates take the idle lane's sequential power from 5.03 mW to 0.15 mW and
its total from 9.21 mW to 4.37 mW, of which 4.12 mW is the leakage of its
32 memory macros. The playing lane draws 2.1 mW less, because the queue's
empty groups and the frame unit's idle banks stop between pulses. The clock
network's part grows by the new gates. Both idle blocks toggle only copies
of the timebase. In the idle lane these are ``lane_timebase_q`` and
``u_tq.tq_insert_limit_q1`` (2.0 a cycle each) and
``u_tq.tq_step_limits_q1`` (1.25), and in the idle readout lane the same
two registers of its queue. The idle readout lane's memory power is the
leakage of the eight macros of its weight memory.

With the predistorter in the lane, ``make power`` on commit 3869597
passed again: the lane has 34,146 flops, the playing lane toggles 3,922.9
flops a cycle and the idle lane 5.25 (0.134%), and ``report_power`` gives
44.53 mW playing (sequential 13.56, combinational 17.89, clock network
2.04, memory macros 11.04) and 4.55 mW idle (sequential 0.32). Both lanes
hold the identity set, so the predistorter's products multiply mostly zero
taps. The readout lane's figures are unchanged.

The flop counts include flops whose netlist names hold a dollar sign (the
lane's fault and mute flags and ten single-bit registers of the readout
lane), which ``scripts/power.py`` left out before. The release run's
``report_power`` left 15 pins without activity, as many as these three
flops of the lane have, and the run of commit 258c8f2 leaves none. None of
the three toggles in either lane.

Predistorting lane
------------------

The third lane of ``dv/power/tb.sv`` commits its set once, right after
reset, before any entry. Its own filter is a line equalizer with every one
of its 16 taps nonzero: main tap h4 = 1.155, pre-cursor taps h0 to h3 with
h3 = -0.065, post-cursor taps from h5 = -0.100 decaying to h15 = 0.001. Its
gain is 0.95 at DC, 0.96 and 1.01 at the two carriers (102 and 256 MHz) and
1.30 at its peak near 983 MHz. Source 1 is enabled on the playing lane
with four nonzero taps (-0.003, -0.029, 0.013 and -0.006, g1_0 the
pre-cursor tap), and source 2 is off. The coefficients are the
testbench's ``EQUALIZER_TAP`` and ``CANCEL_TAP``. The neighbour plays the
same entries as the lane, so the source's words equal the lane's own words.

The testbench checks every output word of this lane from the end of the
bank swap on against the sample rule (Interface manual, Predistortion),
computed from the lane's own and its source's mixer words at the crossbar
ports, bit for bit. It also checks that the lane returns the same queue
credits as the playing lane in every cycle, that it has no fault and that
it drives a nonzero word in at least 90% of the window.

``make power`` on the RTL of commit 836a1d4 (run on commit 2e4149c)
passed for both blocks in 6 min 20 s, with 5.7 GB in its largest process,
on eight cores. Every one of the 2,518 checked words of the predistorting
lane met the sample rule and none had a clipped sample, and the acquiring
readout lane gave 10 results in the window, each within 1.8% of its
expected magnitude. The lane has 34,273 flops and the readout lane 59,782.
Against commit c8f5c88 the lanes' toggle counts moved by under 0.2 a
cycle and their powers by up to 0.21 mW, and the readout lane, with 10,972 flops more than on commit 258c8f2, toggles 6,598.1
flops a cycle while acquiring instead of 7,748.7. Powers are in mW.

.. list-table::
   :header-rows: 1

   * - figure
     - lane playing, identity set
     - lane playing, predistorting
     - lane idle
     - readout acquiring
     - readout idle
   * - flop toggles per cycle
     - 3,923.12
     - 5,594.74
     - 5.25
     - 6,598.07
     - 3.25
   * - idle against busy (limit 3%)
     - 0.134%
     - 0.094%
     -
     - 0.049%
     -
   * - internal power
     - 26.45
     - 28.85
     - 0.351
     - 21.02
     - 0.410
   * - switching power
     - 14.12
     - 16.82
     - 0.054
     - 13.51
     - 0.047
   * - leakage power
     - 4.17
     - 4.17
     - 4.18
     - 1.08
     - 1.09
   * - total power
     - 44.74
     - 49.84
     - 4.58
     - 35.60
     - 1.55
   * - of which sequential
     - 13.61
     - 14.39
     - 0.318
     - 13.55
     - 0.390
   * - of which combinational
     - 18.05
     - 22.37
     - 0.138
     - 17.56
     - 0.120
   * - of which clock network
     - 2.04
     - 2.04
     - 0.0036
     - 1.74
     - 0.0103
   * - of which memory macros
     - 11.04
     - 11.04
     - 4.12
     - 2.75
     - 1.03

The set adds 1,671.6 flop toggles a cycle and 5.10 mW (11.4%) to a playing
lane, all of it in the predistorter, whose registers toggle 2,104.9 times a
cycle instead of 433.2. Every register outside ``u_pd`` toggles exactly as
in the identity-set lane. Most of the increase is in the product terms
(``sum_term_q3``, 74.1 to 1,340.3) and the group sums (``sum_group_q4``,
81.1 to 407.3), and the source's history (``xt_word_q`` and ``xt_tail_q``)
adds 79.4. Both lanes drive a nonzero word in every cycle of the window,
so the predistorter's gate stays open under both sets and the clock
network's part is the same. The extra power is in the multipliers and
adders and in the flops' own toggles. A lane with both sources enabled was
not measured and would draw more.

Synthesized flat for this measurement, the lane meets the clock with 0 ps
to spare in synthesis's layout estimate, on the pre-cursor path from
``xt_lane_precursor_i`` into the predistorter's sum, and the readout lane
with 4 ps. The toggle counts do not depend on it, because the simulation
has no timing, and ``make synth-tmg_lane``, with its modules kept, meets
the estimate by 13 ps (Results, Synthesis).

Register clock gates
--------------------

The lane was measured before and after the clock gates of its registers,
each by ``make power`` on the RTL named below, which has no gates on its
memories. Powers are in mW.

.. list-table::
   :header-rows: 1

   * - figure
     - playing, before
     - idle, before
     - playing, after
     - idle, after
   * - flops in a lane
     - 28,404
     - 28,404
     - 28,777
     - 28,777
   * - flop toggles per cycle
     - 3,331.7
     - 5.25
     - 3,502.7
     - 5.25
   * - internal power
     - 45.40
     - 38.75
     - 45.60
     - 32.57
   * - switching power
     - 8.94
     - 0.014
     - 10.09
     - 0.011
   * - leakage power
     - 4.16
     - 4.16
     - 4.16
     - 4.17
   * - total power
     - 58.50
     - 42.93
     - 59.85
     - 36.75
   * - of which sequential
     - 13.51
     - 11.21
     - 13.74
     - 5.03
   * - of which memory macros
     - 31.70
     - 31.67
     - 31.70
     - 31.67
   * - of which clock network
     - 0
     - 0
     - 1.21
     - 0.0006

"Before" is the RTL of main before the clock gates were added (commit
cc58531), and "after" that of commit 2eb61c4. The "before" run of ``make
power`` had its report step in OpenSTA's ``sta``, which was stopped, so its
report was made afterwards by ``scripts/power.py`` of the present ``make
power`` on the same netlist and activity. The idle lane toggles 0.158%
(before) and 0.150% (after) as many flops per cycle as the playing lane,
against a limit of 3%, so both pass. All of its toggles come from copies of
the timebase, which advance every cycle whether the lane plays or not:
``lane_timebase_q`` and the three word limits of the queue,
``u_tq.tq_insert_limit_q1``, ``u_tq.tq_due_limit_q1`` and
``u_tq.tq_late_limit_q1``. Per-register figures of a run are written to
``build/power/<block>/busy_registers.txt`` and
``build/power/<block>/idle_registers.txt``, where the block is ``lane`` or
``ro``, and those of the predistorting lane to
``build/power/lane/predistorting_registers.txt``.

The gates take 6.2 mW (55%) off the sequential power of an idle lane, which
is the clock pins of the flops behind them. On that RTL the idle lane still
drew 36.7 mW, of which 31.7 mW was its 32 memory macros. The fakeram
library charges the same energy at every clock edge of a macro whether or
not it is enabled, so the idle lane paid 27.5 mW of internal power for
memories it never read.

Memory clock gates
------------------

Every memory behind the RAM wrapper now takes its clock through a clock
gate whose enable is the memory's request, so a macro is clocked only in a
cycle in which it is read or written. The table compares two runs of
``make power``. "Before" is the RTL with the register clock gates and
without the memory gates, and "after" is the RTL of commit 9f55fb3, with the
memory gates, the frame unit's phase pipeline in a module of its own and
the lane's credit return at an abort. The lane is synthesized flat for this
measurement. Both netlists have 28,786 flops a lane, and
the toggle count of every register was the same in the two runs, in both
lanes. Powers are in mW.

.. list-table::
   :header-rows: 1

   * - figure
     - playing, before
     - idle, before
     - playing, after
     - idle, after
   * - flop toggles per cycle
     - 3,502.4
     - 5.25
     - 3,502.4
     - 5.25
   * - internal power
     - 45.60
     - 32.58
     - 24.95
     - 5.03
   * - switching power
     - 10.10
     - 0.011
     - 10.12
     - 0.011
   * - leakage power
     - 4.16
     - 4.17
     - 4.16
     - 4.17
   * - total power
     - 59.86
     - 36.75
     - 39.22
     - 9.21
   * - of which sequential
     - 13.75
     - 5.03
     - 13.76
     - 5.03
   * - of which memory macros
     - 31.70
     - 31.67
     - 11.04
     - 4.12
   * - of which clock network
     - 1.21
     - 0.0006
     - 1.24
     - 0.0011

The memory gates take 20.6 mW off the playing lane and 27.5 mW off the idle
lane, all of it internal power of the macros. The idle lane clocks no
macro in the window, and its 4.12 mW of memory power is the leakage that the fakeram
library gives its 32 macros. A clock gate cannot remove leakage, so this
part is set by the memories' own library and by whether they can be put in
a low-leakage state, and it should be measured with that library before a
power per qubit is quoted. The playing lane still clocks its active bank in
the cycles in which the slots read it. The clock network's part grows by
the four memory gates of the lane, added to the five of its registers.

Clock gates of the lanes
------------------------

The data banks of the lanes and their larger control banks sit behind
``tmg_clk_gate`` instances, so an idle lane clocks none of them. A gate
passes the clock in every cycle in which a register of its bank can load,
and each register keeps its own load condition, so an extra edge changes
nothing. Banks with an asynchronous reset also take the clock while
``rst_n`` is low, because a simulation that starts in reset gives the
asynchronous clear no edge, and the clear then comes from the clock.

No enable uses the timebase load strobe. Every lane, readout lane and the
feedback unit forms that strobe itself from the host's registers
``host_tb_load_now_o`` and ``host_tb_armed_o`` and the block's ``sync_i``
(an immediate load, or ``sync_i`` while armed). The strobe is therefore
combinational from ``sync_i`` inside each unit, but no path runs from
``sync_i`` through the host into another unit.

The tables give the gates of the output lane (``tmg_lane``) and the readout
lane (``tmg_ro``) with the flop count of each bank, taken from the widths
of the elaborated RTL. Synthesis trims unread bits, so its counts are
slightly lower. A "registered" enable is a flop loaded one cycle ahead from
the lane's word pipeline. The enable of the memory port's read data is a
flop, or an AND of flops, that marks the cycle in which the memory's data
for a read beat are ready, and the others are ORs of flops and of ports
driven by flops.

Timestamp queue
~~~~~~~~~~~~~~~

The entries of each queue (``tmg_tq``) are clocked through four gates, one
for each group of eight places. A group's valid bits, late flags and
entries are written together and share one gate. The late flags and
entries of the release register load only from the two head places or from
the insert of the same cycle, so they take the gate of group 0. A release
loads only the places that hold an entry, and an insert loads its own
place, the entries behind it and the first free place. An empty group is
therefore written only by an abort or a reset, and its gate stays closed
in every other cycle in which no insert can reach it. The valid bits keep
their asynchronous reset, which clears them with the gate closed. The
reset term of each enable keeps the gated clock running in reset, because
a simulation that starts with ``rst_n`` already low sees no falling edge
and clears the valid bits only at a clock edge. The group size is the
parameter ``GATE_ENTRIES`` (8), which the formal proofs set to 2.

.. list-table::
   :header-rows: 1
   :widths: 14 38 12 36

   * - gate
     - registers
     - flops
     - enable
   * - group 0
     - places 0 to 7 (valid bit, late flag, entry), late flags and entries
       of the release register
     - 1,408
     - ``!rst_n || host_seq_abort_i || lane_tq_insert_i || tq_valid_q[0]``
   * - group g (1 to 3)
     - places 8g to 8g + 7 (valid bit, late flag, entry)
     - 1,128 each
     - ``!rst_n || host_seq_abort_i || tq_valid_q[8g] ||
       (lane_tq_insert_i && tq_valid_q[8g - 1])``

Of the queue's 4,929 flops, 4,792 are behind the gates. The valid bits of
the release register and the three word limits (137 flops) stay on the
free clock, and an idle lane's queue clocks only these.

Frame unit
~~~~~~~~~~

The frame unit of every output and readout lane takes the clock of each
register bank through a ``tmg_clk_gate`` with its test enable tied low,
placed in the module that holds the bank. An enable is an OR of flops and of
ports driven from flops (the queue's release register, the abort register of
the host). No enable uses the timebase load strobe, which each lane forms
from ``sync_i`` (above). Every flop keeps its own load condition, so a gate
only removes edges in cycles in which no flop of its bank loads, and an
extra edge is harmless. The three banks with an asynchronous reset (frame
state, phase state and word registers) have ``!rst_n`` in their enable.
Their flops clear with the gate closed, and the reset term only keeps the
gated clock running through reset. It is needed in simulation, where the
reset can start low and never fall, and an edge-triggered clear then never
acts.

The state of a slot and of the tone window is split in two. The flag
``used`` and a slot's change counts stay on the free clock with their reset,
and an abort, a timebase load or the end of the pulse clears them. The
frame, the start and stop times and a slot's change words have no reset and
load only with an allocation outside a clear cycle. They are read only while
the slot or window is used or counts changes, and a slot or window that is
not used counts no changes, so the outputs are the same as with the cleared
values. A load in an idle lane therefore leaves the data gates closed.

A readout tone's changes wait for their word by ADC sample class (one class
for each ADC sample and one for offset 7), each class holding the last
change of the word that reaches it, so a tone takes any number of changes
in a word. Every on-time frame operation is written, also outside a
window, because an acquire later in queue order can still start in its
word. The readout words show the changes only of tones that a window
covers. The tone unit saves, per tone, the frequency and reference time
before the tone's first operation of a word on time, and the phase before
it at commit, and an acquire of that word starts its tones from them.

Flops are RTL register bits. The second tone stage opens on an acquire in
the front stage whether the window allocator accepts it or not
(``alloc_candidate_i``), because the accept itself comes through the
window compare.

.. list-table::
   :header-rows: 1
   :widths: 15 30 15 40

   * - gate
     - bank
     - flops (output lane, readout lane)
     - enable
   * - front (``tmg_frame``)
     - ``frame_freq_q``, ``frame_tref_q``, ``front_q1``, ``front_mul_a_q1``,
       ``front_mul_b_q1``
     - 2,058, 1,416
     - reset, abort, or an entry on the release port
   * - multiplier (``tmg_frame_mul``), two a lane and 16 tone multipliers
       in a readout lane
     - ``partial_q1``, ``product_q2``
     - 280 each
     - operands valid, or ``valid_q1``
   * - slot data (``tmg_frame_slot``)
     - ``relation_q1``, ``pair_q1``, ``slot_data_q``, ``prefetch_word_q``,
       ``prefetch_row_q``
     - 444, none
     - an entry on the release port or in the front stage
   * - phase stage 2 (``tmg_frame_phase``)
     - ``side_q2``, ``small_q2``, ``collision_index_q2``
     - 368, 390
     - an entry in the front stage
   * - phase stage 3
     - ``side_q3``, ``small_q3``, ``collision_index_q3``
     - 368, 390
     - ``side_valid_q2`` or ``collision_q2``
   * - phase stage 4
     - ``side_q4``, ``sum_x_q4``, ``sum_y_q4``, ``forward_q4``,
       ``collision_index_q4``
     - 449, 471
     - ``side_valid_q3`` or ``collision_q3``
   * - phase state
     - ``frame_phase_q``
     - 640, 320
     - reset, abort, or a frame operation at commit
   * - pending buffer, one a slot (``tmg_frame_out``)
     - ``pending_q`` of the slot
     - 1,032 each, none
     - a commit that writes the slot
   * - word register, one a slot
     - ``word_q`` (``frame_word_o``), ``busy_until_q``
     - 308 each, none
     - reset, abort, the cut word after a load, a commit to the slot, a
       pulse running (``busy_q``), a change pending for the slot, or an
       active or cut word on the port
   * - tone changes, one a tone (``tmg_frame_window``)
     - ``pending_q`` and ``pending_start_q`` of the tone
     - none, 1,604 each
     - a commit that writes the tone
   * - tone word register, one a tone
     - ``word_q`` (three channel words of ``frame_word_o``)
     - none, 780 each
     - reset, abort, the cut word after a load, a window start of the tone
       waiting or at commit, the tone in the running window, or an active
       or cut word on the port
   * - window starts
     - ``start_tones_q``, ``start_length_q``, ``busy_tones_q``,
       ``busy_until_q``
     - none, 152
     - a window start at commit or in the word read out
   * - tone stage 1 (``tmg_frame_tone``)
     - ``tone_freq_q1``, ``tone_delta_q1``, ``use_base_q1``
     - none, 1,296
     - an on-time acquire on the release port
   * - tone stage 2
     - ``tone_freq_q2``, ``use_base_q2``, ``thread_q2``, ``acq_q2``,
       ``word_q2``
     - none, 828
     - an acquire in the front stage
   * - tone stage 3
     - ``tone_freq_q3``, ``use_base_q3``, ``thread_q3``, ``acq_q3``,
       ``word_q3``
     - none, 828
     - ``acquire_q2``
   * - tone stage 4
     - ``tone_freq_q4``, ``use_base_q4``, ``thread_q4``, ``acq_q4``,
       ``word_q4``, ``tone_sum_q4``, ``tone_forward_q4``
     - none, 1,476
     - ``acquire_q3``
   * - saved tone state
     - ``base_word_q``, ``base_freq_q``, ``base_tref_q``
     - none, 1,000
     - an on-time frame operation on the release port
   * - saved tone phase
     - ``base_phase_q``, ``step0_q4``
     - none, 360
     - a tone's first operation of its word in the third or fourth phase
       stage
   * - notice
     - ``notice_q``, ``walk_thread_q``, ``walk_tones_q``
     - none, 359
     - ``acquire_q4``, or a notice waiting for its word
   * - window data (``tmg_frame_window``)
     - ``window_tones_q``, ``window_start_q``, ``window_stop_q``
     - none, 104
     - an entry in the front stage
   * - drop FIFO
     - ``drop_fifo_q``
     - none, 768
     - a drop record entering the FIFO

An output lane's frame unit has 12 of these gates over 7,567 flops, and a
readout lane's has 49 over 34,270. The valid bits, slot and window flags,
prefetch and collision flags, the busy and pending flags of each slot and
tone, the flags of the window starts and saved states, the notice flags,
the walk count, the window port, the drop registers and the FIFO pointers
stay on the free clock with their reset.

Lane datapath and readout pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Output lane
   :header-rows: 1
   :widths: 18 34 10 38

   * - gate
     - bank
     - flops
     - enable
   * - NCO, one per slot
     - running phase and frequency, the five NCO stages
     - 1,784
     - the slot's word is active or in the first four NCO stages
   * - envelope data, one per slot
     - pulse parameters, stream ring, next-pulse row pair, sample select
       and operand registers, the three interpolation stages
     - 5,980
     - the slot's word is active or its pulse continues, the four cycles
       after, a waveform read of the slot returns
   * - envelope control, one per slot
     - pulse state, stream ring pointers, fetch row and limits, next-pulse
       state, read in flight, the valid bits of the slot and its
       interpolator
     - 154
     - the slot's word is active or its pulse continues, the five cycles
       after, a read returns, a start is announced or waits for its read,
       a cut word, abort, reset
   * - mixer
     - products and the lane sum
     - 688
     - a valid envelope sample, a valid product, or the cycle after the
       last product
   * - mixer word register
     - ``mix_pd_word_q``
     - 128
     - a word in the last two stages of the activity pipeline, abort, reset
   * - predistorter
     - history and output registers of ``tmg_pd``, term and group
       registers of its eight ``tmg_pd_sample`` instances
     - 4,952
     - a nonzero own or source input, the seven cycles after, reset (see
       Predistorter)
   * - memory port read data (``tmg_env``)
     - ``host_rsp_rdata_q``
     - 128
     - the cycle after the access of a read beat that is not refused,
       reset
   * - waveform memory, one per bank and half
     - macro
     - none
     - the memory's request

.. list-table:: Readout lane
   :header-rows: 1
   :widths: 18 34 10 38

   * - gate
     - bank
     - flops
     - enable
   * - NCO, one per tone
     - the two stages of the phase encoder and its carry, running phase and
       frequency, the five NCO stages
     - 1,456
     - registered: an ``acquire`` on the tone released or waiting for its
       first word, the tone's word active or in the phase encoder or the NCO
   * - word, one per tone
     - NCO output delay, mixer products, decimation, the tone's weights,
       weighted terms and accumulators
     - 924
     - registered: a word of a window on the tone in these stages
   * - result, one per tone
     - scale, saturation, discriminator and the tone's result register
     - 724
     - registered: the last word of a window on the tone in these stages
   * - ADC capture
     - the ADC word register
     - 56
     - registered: a word of a window on ``adc_data_i``
   * - result time
     - the result time M from its second stage on, and the result time of
       the result register
     - 912
     - registered: the last word of a window in the pipeline
   * - word control
     - window row, tones, thread, no-wake flag and end, the 19 word control
       stages, the first stage of the result time
     - 593
     - a window notice, a window being walked, a word in the control
       pipeline, abort, reset
   * - memory port read data
     - ``host_rsp_rdata_q``
     - 128
     - the cycle after the access of a weight read beat that is not
       refused (a flop), reset
   * - weight memory
     - macro
     - none
     - the memory's request

Each gate has a bound checker (``tmg_gate_chk``) that asserts that every
load of its bank falls in a cycle with the enable high and that no register
of the bank changes while the enable is low. The gated banks with an
asynchronous reset (mixer word register, envelope control, word control)
are also asserted to be zero from the second cycle of a reset, and so is
``lane_dac_data_o``, the predistorter's output register. The read data of
the memory port are asserted to be zero in the first cycle after a reset
and to hold between read beats.

What an idle lane still clocks on the free clock, counted the same way,
is 761 flops in an output lane and 923 in a readout lane.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - registers
     - output lane
     - readout lane
     - reason
   * - timebase copy ``lane_timebase_q``
     - 48
     - none
     - advances every cycle
   * - queue word limits and release valid bits (``tmg_tq``)
     - 137
     - 137
     - the limits reload every cycle so that an insert in any cycle is
       judged against the current word
   * - frame unit control, valid bits and faults (``tmg_frame``)
     - 88
     - 422
     - small banks with reset, cleared by loads and aborts
   * - frame unit drop registers (``tmg_frame_window``)
     - none
     - 156
     - load every cycle from the drop records of the same cycle, which a
       timebase load forms combinationally
   * - lane control: activity pipeline, collision delay, faults, mute,
       zero flag of the mixer word, credits
     - 35
     - none
     - control with reset, a few flops each
   * - predistorter active set, commit register, capture select, zero
       flags, flush counter and clip (``tmg_pd``)
     - 413
     - none
     - the sets load only on a commit, and the rest is control with reset
   * - readout control: gate enables and their history, accumulate
       controls, window walk, weight lock and its status flag, result
       valid bits, faults, host port and its ready and error answers
     - none
     - 128
     - the enables of the gates above and the control that forms them
   * - NCO, phase encoder and mixer valid bits
     - 25
     - 80
     - drive the gate enables of their own data
   * - envelope read turn, bank select, host port and its ready and error
       answers (``tmg_env``)
     - 15
     - none
     - change with host accesses and bank swaps, one flop or two each

The remaining banks are a few flops each, and a gate on one of them would
cost about as much clock power as it saves.

Netlist checks
==============

``make netlist`` runs two checks on the synthesized netlist of the small
build, simulated with the PDK's cell models and the behavioral models of
the fakeram macros in ``rtl/macros``.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - target
     - check
     - result
   * - ``make netlist-case``
     - The chain case (``dv/tests/cases/chain.tmg`` in the small build:
       host load, timed play, acquire, result branch and conditional
       play) runs on the netlist, with the flops started from values drawn
       from the seed, and its DAC words, result records, branch outcome
       and status registers match the reference model exactly.
     - pass
   * - ``make netlist-reset``
     - Every flop and memory starts unknown. In the last two of ten reset
       cycles and the 64 cycles after the block leaves reset,
       the ready, valid and response outputs of both AXI ports, the
       stream's valid and last, ``irq_o`` and ``timebase_o`` are known, and
       after reset ``dac_data_o`` is zero.
     - pass

Both passed on the netlist of ``make synth-small`` of the RTL of commit
836a1d4 (run on commit 2e4149c), in 12 s together at 2.3 GB, as they did at
commit 9f55fb3, the input commit of release 1.0, at commits ec8f408,
eb70b13, cceb909 and 2eb61c4, and before the clock gates at commit
cc58531. The netlist keeps no hierarchy, so the testbench's dispatch probe
of the share measurement sees a stub that never issues. The chain case does
not use it.

Predistorter
============

Every output lane places a predistorter (``tmg_pd``) between its mixer and
``lane_dac_data_o``, and the top places one crossbar (``tmg_xt``) that
carries each lane's mixer word to the lanes that cancel it. The predistorter
adds 5 cycles (``PD_LATENCY``) from the mixer to the DAC port. The
synthesis and layout figures under Results hold both units, with
``tmg_pd`` as one module and the crossings of the lane's ports as they
stood at commit 23877f8. The per-sample modules and the registered
crossings below are laid out in the closure runs (Layout, Closure runs).

Lane and top
------------

The register that held the DAC word, with mute, ``LANE_EN`` and abort
applied, is now the mixer word register ``mix_pd_word_q``, with the same
clock gate and enable. It drives the predistorter's ``mix_pd_word_i`` and
the lane's ``lane_xt_word_o`` to the crossbar. Beside it, on the free
clock, the zero flag ``mix_pd_zero_q`` is loaded in every cycle with "muted
or ``LANE_EN`` clear" for the word of that cycle, and leaves reset set. It
is the predistorter's ``mix_pd_zero_i``. The flag loads in every cycle, not
only with the word register, because a lane that is idle and disabled or
muted must still refuse its source words. ``lane_dac_data_o`` is the
predistorter's output register, and its ``pd_clip_o`` goes to the host as
``lane_host_clip_o``.

The lane keeps its own time 40 samples (five words) ahead of ``timebase_o``.
``lane_timebase_q`` leaves reset at 40, steps to ``host_timebase_i`` + 48,
and loads ``host_lane_tb_value_o``, which the host forms with the 40 samples
already added, in the cycles of the load strobe that the lane forms from
``sync_i`` and the host's registers (Clock gates of the lanes). The queue,
the frame unit and the envelope work in lane time with their leads unchanged
(a release lead of 16 cycles, a slack of 3, a command lead of 8), so word W
is in the mixer word register in the cycle in which ``timebase_o`` equals
W - 40, and on ``dac_data_o`` five cycles later, in its own cycle. Against
``timebase_o`` the release lead of an output lane is therefore 21 cycles,
and every step that the lane times against its own time (bank swaps, load
cuts, slot retirement) comes five cycles earlier than before. Readout lanes
and the feedback unit keep ``timebase_o`` and ``host_tb_value_o``.

The host adds the 40 samples to the load value, because an add in the lane
would sit ahead of the queue's load-limit compare, already a long path. It
keeps a second load register, ``tb_lane_load_q``, which the same
``TB_LOAD_LO`` and ``TB_LOAD_HI`` writes load with the word of the new value
plus 40. A copy registered from ``tb_load_q`` would be one cycle late for a
``sync_i`` in the cycle after the write.

``tmg_lane`` has no parameters, so that one block still serves every lane
of both builds. Its ``tmg_pd`` is therefore given no lane number (``LANE``
is ``MAX_OUT_LANES``), and the rule that no source names its own lane is
asserted on the host's shadow sets, which every commit copies.

``tmg_top`` connects every lane's ``lane_xt_word_o``, ``lane_xt_select_o``
and ``lane_xt_source_o`` to ``tmg_xt``, and returns the selected words,
their nonzero flags, the pre-cursor samples and the nonzero flags of the
pre-cursor samples' lanes (``xt_lane_source_nonzero_i``) to the lane. Each
lane also takes its shadow set and commit pulse from the host.

Host registers
--------------

``tmg_host_pd`` holds the registers of the interface manual's Predistorter
registers, and ``tmg_host`` keeps the AXI4-Lite handshake, the response
rules and the read data register. For the addresses of the write and the
read of the current cycle the module tells ``tmg_host`` whether they name
its registers and whether the write's value is refused. ``tmg_host`` then
answers OKAY, SLVERR for a bad strobe or a refused value, or DECERR as for
any other address, and passes the taken write back (``host_pd_wr_i``).

A ``PD_COMMIT`` write is held back for one cycle (``pd_host_wr_hold_o``).
The module decodes it in a cycle in which it is presented and the write
response channel will be free in the next, sets ``commit_ready_q``, and
loads ``commit_q`` with the written bits when the strobes are whole. The
port takes the held write in the next cycle h, because the master keeps it
presented and the response channel is then free, so the commit pulse leaves
a register in the handshake cycle. Every other write keeps its timing.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - register
     - flops
     - use
   * - ``shadow_q``
     - 394 a lane
     - shadow sets, identity after reset, kept by an abort, read back
   * - ``commit_ready_q``
     - 1
     - a ``PD_COMMIT`` write decoded in the cycle before, taken in this
       cycle
   * - ``commit_q``
     - N_OUT
     - ``PD_COMMIT`` bits in the cycle of the write's handshake, to each
       lane's ``host_pd_commit_i``
   * - ``clip_clear_q``
     - N_OUT
     - ``PD_CLIP`` clears in the cycle after the write
   * - ``clip_q``
     - N_OUT
     - sticky ``CLIP``, set by ``lane_host_clip_i``, which wins over a
       clear in the same cycle
   * - ``tb_lane_load_q`` (in ``tmg_host``)
     - 48
     - load value of the output lanes' time

A ``PD_SRC`` write with ``ENABLE`` set is refused when its ``LANE`` field
is the lane of its address or N_OUT or more. Offsets 0x2C and 0x3C of a
lane and the lanes at or above N_OUT are not decoded, so they get DECERR.
``CLIP`` shows in ``PD_CLIP`` from the cycle after the one in which its
word is on ``dac_data_o``, and ``IRQ_EN`` bit 4 adds it to ``irq_o`` one
cycle later, as for the fault groups. The shadow sets take 3,152 flops in
the large build and 788 in the small build.

Paths across the lane's ports
-----------------------------

Every path of the predistorter across the lane's ports starts at a
register. The commit pulse ``host_pd_commit_i`` is ``commit_q`` of the host.
The word select ``lane_xt_select_o`` is the lane's ``capture_select_q`` and
the pre-cursor select ``lane_xt_source_o`` comes from ``active_set_q``. Each
runs through the crossbar's AND-OR trees, which choose among the crossbar's
word registers, back into ``xt_word_q`` or the gate enable of the lane. The
gate enable takes the crossbar's two nonzero flags, each a flag register
behind a select mux, and compares no crossbar data. The longest of these
paths is the pre-cursor sample, which runs on into the multipliers of
sample 7 in the same cycle. Each of them has a stated budget (Constraints,
Select paths).

Pipeline
--------

The mixer word X(w) of a lane is on ``mix_pd_word_i`` in cycle c, the source
words A(w) of the same cycle reach the lane one cycle later through the
register of ``tmg_xt``, and the output word Y(w) is on ``pd_dac_data_o`` in
cycle c + 5. The table gives the registers loaded at the end of each cycle
for word w. The sum registers of cycles c + 2 and c + 3, and the adds and
saturation of c + 4, are those of the eight ``tmg_pd_sample`` instances
(``g_sample[j].u_sample``, ``LAST`` set for sample 7), which take the clock
of the predistorter's gate. The other registers are in ``tmg_pd``.

.. list-table::
   :header-rows: 1
   :widths: 10 38 52

   * - cycle
     - registers loaded
     - logic before them
   * - c
     - ``own_word_q[0]`` = X(w), ``zero_q1``
     - X(w) is forced to zero when its zero flag is set
   * - c + 1
     - ``own_word_q[1]``, ``own_word_q[2]``, ``own_tail_q``,
       ``xt_word_q`` = A(w), ``xt_tail_q``, ``zero_q2``
     - A(w) from the crossbar, forced to zero when word w is muted or
       disabled (``zero_q1``)
   * - c + 2
     - ``sum_term_q3``, ``sum_precursor_q3`` (sample 7), ``zero_q3``
     - 192 products and the first adds
   * - c + 3
     - ``sum_group_q4``, ``sum_precursor_q4`` (sample 7), ``zero_q4``
     - sums of four terms
   * - c + 4
     - ``pd_dac_data_o``, ``pd_clip_o``
     - last sum with the rounding constant, shift, saturation, zeroing by
       ``zero_q4``
   * - c + 5
     - none
     - Y(w) on ``pd_dac_data_o``

In cycle c + 2 the own history holds samples 5 to 7 of X(w - 2)
(``own_tail_q``), X(w - 1), X(w) and X(w + 1), of which the products take
x(8w - 11) to x(8w + 11). Each source holds samples 6 and 7 of A(w - 1)
(``xt_tail_q``) and A(w), and takes a(8w + 8), sample 0 of A(w + 1),
straight from ``xt_pd_precursor_i``, forced to zero when word w + 1 is
muted or disabled.

Output samples 0 to 6 add their 24 products in 12 pairs in cycle c + 2.
Sample 7 adds 22 of them in 11 pairs and registers its two pre-cursor
crosstalk products alone, because their operand arrives at the port with
the input delay of the unit and leaves time for the multiply only. Cycle
c + 3 adds the terms in fours, to three group sums a sample, and carries
the second pre-cursor product of sample 7 beside them. Cycle c + 4 adds the
groups and 2^13, shifts right by 14 bits and saturates. Every stage keeps
full precision. A product takes 32 bits, a pair 33, a group 35 and the sum
36, because 24 products of at most 2^30 in magnitude sum to less
than 2^35. Each stage has at most one multiply and one add, or two levels
of adds, in its path.

A ``PD_COMMIT`` write with its handshake in cycle h reaches the lane as
``host_pd_commit_i``, high in h. At the end of h the lane loads the capture
select ``capture_select_q`` with the sources of the shadow set, and its own
``commit_q``, which is high in the commit cycle k = h + 1. At the end of k
the active set (``active_set_q``) is loaded with the shadow set. Both loads
see the same shadow set, because the port takes no other write in h and a
write taken in k stores its fields only at the end of k. In k,
``pd_xt_select_o``, the capture select, already names the new sources, so
``xt_word_q`` takes the new lane's word, and ``xt_tail_q`` of a source whose
select changes is loaded with zero. The products of cycle k + 1 use the new
set, and their word is the one on ``pd_dac_data_o`` in cycle k + 4.
``pd_xt_source_o``, the pre-cursor select, follows the active set, so the
pre-cursor sample of cycle k, which belongs to the last word of the old set,
still comes from the old lane. In every other cycle the two selects are
equal.

Clock gate
----------

One ``tmg_clk_gate`` clocks the history, term, group and output registers.
Its enable is

   pd_clk_en = not rst_n or own_nonzero or xt_nonzero or (flush_count_q != 0)

where ``own_nonzero`` is a nonzero ``mix_pd_word_i`` with its zero flag
clear, and ``xt_nonzero`` is either source's ``xt_pd_nonzero_i`` or
``xt_pd_source_nonzero_i`` while ``zero_q1`` is clear. The counter
``flush_count_q`` (3 bits) is loaded with 7 in a cycle with ``own_nonzero``,
``xt_nonzero`` or an abort, and otherwise counts down to zero. Reset sets it
to 7. Reset also holds the gate open, as in the other gates of the lane,
because a simulation that starts in reset gives the asynchronous clears no
edge. Unlike the banks of the other gates, the predistorter's registers have
no load condition of their own. They load in every cycle that the gate
passes, which is safe because every input of the pipeline is zero from the
cycle after the last nonzero word on.

The depth covers the longest stay of a word. X(w) is last used by word
w + 2, whose output register is loaded at the end of cycle c + 6, and that
register is loaded with zero at the end of c + 7, the last edge that a load
in cycle c opens. The gate is therefore closed from cycle c + 8 when no
reload follows, and every gated register then holds zero, the output
register included. A source word needs two edges fewer.

In a commit cycle that moves a source, ``xt_pd_nonzero_i`` already shows the
new lane while the pre-cursor sample comes from the old one.
``xt_pd_source_nonzero_i`` is the crossbar's flag of the old lane's word, so
a nonzero word of the old lane reloads the counter by itself, because a
closed gate would otherwise drop the old lane's last pre-cursor product. The
flag covers the whole word, so it also reloads the counter when only samples
other than sample 0 are nonzero, which keeps the gate open longer and
changes no output. In every other cycle both flags belong to the same lane
and the source flag adds no reload. Both flags are crossbar registers behind
a select mux, so the enable compares no crossbar data.

A muted or disabled word is forced to zero at the own input, and the
source words and pre-cursor samples taken for it are forced to zero by
``zero_q1``, so a muted or disabled lane reloads nothing and its gate
closes eight cycles after its last unmuted nonzero input. Nothing needs to
be cleared when it opens again.

The history and output registers have an asynchronous reset, so that
samples from before the reset count as zero whether or not the clock runs
during it. The term and group registers have none. The zero flags leave
reset set, so the output register takes zero at the first four edges after
the reset, and by then the term and group registers hold sums of the
cleared history.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 38 12 22 28

   * - registers
     - flops
     - clock
     - reset value
   * - ``active_set_q``
     - 394
     - free, loaded by a commit
     - identity set
   * - ``commit_q``
     - 1
     - free
     - zero
   * - ``capture_select_q``
     - 10
     - free, loaded by the host's commit pulse
     - both sources off
   * - ``zero_q1`` to ``zero_q4``
     - 4
     - free
     - one
   * - ``flush_count_q``
     - 3
     - free
     - 7
   * - ``pd_clip_o``
     - 1
     - free, loaded while the gate is open
     - zero
   * - ``own_word_q``, ``own_tail_q``
     - 432
     - gated
     - zero
   * - ``xt_word_q``, ``xt_tail_q``
     - 320
     - gated
     - zero
   * - ``sum_term_q3``, ``sum_precursor_q3`` (``tmg_pd_sample``)
     - 3,200
     - gated
     - none
   * - ``sum_group_q4``, ``sum_precursor_q4`` (``tmg_pd_sample``)
     - 872
     - gated
     - none
   * - ``pd_dac_data_o``
     - 128
     - gated
     - zero
   * - total
     - 5,365
     - 4,952 gated
     -

A lane computes 192 signed 16 x 16 products a cycle (8 samples of 16 own
and 2 x 4 crosstalk taps), 95 pair adds of 33 bits, 24 sums of four terms
and 8 final sums of 36 bits with their saturation. Each ``tmg_pd_sample``
holds the products, pair adds, group sums, final sum and saturation of one
sample, with its term and group registers.

``tmg_xt`` holds every lane's mixer word and its nonzero flag, 129 flops a
lane (1,032 in the large build, 258 in the small build), with an
asynchronous reset to zero. A lane's register is loaded while the new word
or the held word is nonzero, so it stays still while the lane is silent.
The selects follow the register as AND-OR trees. Each source of each lane
takes the word and flag of the lane named by its ``pd_xt_select_i`` entry
(``xt_pd_word_o``, ``xt_pd_nonzero_o``), and sample 0 and the flag of the
lane named by its ``pd_xt_source_i`` entry (``xt_pd_precursor_o``,
``xt_pd_source_nonzero_o``), with zero for a disabled source or a lane at
or above N_OUT.

Checks
------

The bound checkers ``tmg_pd_chk``, ``tmg_xt_chk``, ``tmg_lane_chk``,
``tmg_host_pd_chk`` and ``tmg_top_chk`` hold these assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - rule
   * - gate
     - The gate is never closed while a gated register holds a nonzero
       value. The enable follows its rule and is never unknown. The
       counter is 7 after reset and after a reload, and otherwise one less
       or zero.
   * - commit
     - The host's commit pulse is never high in two consecutive cycles, and
       the shadow set holds still in the cycle after it. ``commit_q`` is
       the pulse of the cycle before. The active set changes only at the
       end of a cycle with ``commit_q`` and then equals that cycle's shadow
       set. Where the instance is given its lane (in the unit testbench),
       no enabled source names the lane itself. A source whose select a
       commit changes has an empty tail in the next cycle.
   * - selects
     - The word select is ``capture_select_q``. It equals the shadow select
       of the host's pulse in the commit cycle and the active set's select
       in every other cycle, and changes only in the cycle after a pulse.
       The pre-cursor select is the active set's and changes only in the
       cycle after a commit cycle.
   * - own lane
     - For every lane of the build and both of its sources, neither the
       select of a commit, nor the select on the crossbar's word port, nor
       the select in force on its pre-cursor port is enabled with a lane
       number equal to the lane's own or at or above N_OUT
       (``tmg_top_chk``, bound into ``tmg_top``). The lane block does not
       know its index, so this rule is asserted where the lanes are
       instantiated.
   * - crossbar inputs
     - A disabled source, or one at or above N_OUT, brings no nonzero flag
       on the word port, and a zero pre-cursor sample and no source flag on
       the pre-cursor port.
   * - output
     - The output is zero in the first five cycles after reset and five
       cycles after a zero-flagged word. With the identity set active and
       no commit or reset in the last seven cycles, the output equals the
       mixer word of five cycles earlier. A clip comes with a full-scale
       sample in the word.
   * - ``tmg_xt``
     - Each lane's register holds the lane's word of the previous cycle, or
       zero in the first cycle after reset, and its flag is set exactly
       when the register is nonzero. A zero word that finds the flag clear
       leaves register and flag unchanged. Each selected word and
       pre-cursor sample is the named lane's word of the previous cycle,
       or zero for a disabled source, a lane at or above N_OUT, or the
       first cycle after reset. The selected word and its flag, and the
       pre-cursor sample and the source flag, are those of the named
       lane's register and flag. The nonzero flag matches the selected
       word, and the source flag is set exactly when the word of the lane
       that the pre-cursor select names was nonzero in the previous
       cycle.
   * - lane
     - The lane's time equals ``timebase_o`` + 40, loads included. A muted
       word has its zero flag set, a zero-flagged mixer word is zero, and
       so is the word on ``lane_dac_data_o`` five cycles later. A word cut
       by a load reaches the mixer word register as zero. The mixer word
       register keeps the rules of its gate, and ``lane_dac_data_o`` is
       zero from the second cycle of a reset. The load strobe that each
       lane, readout lane and the feedback unit forms equals the host's in
       every cycle (``tmg_top_chk``).
   * - host
     - A refused write is not taken, and no shadow register changes
       without a taken write to a predistorter register. Write and read
       hits follow the register map, with the two holes of a lane and the
       lanes at or above N_OUT left out. A source write is refused exactly
       when it is enabled and names its own lane or one at or above N_OUT,
       and only a source write is refused. A taken write to a tap, source
       or crosstalk tap register stores its fields in the next cycle, and
       every register reads back its fields, ``PD_COMMIT`` zero and
       ``PD_CLIP`` the clip bits. A ``PD_COMMIT`` write is held until the
       cycle after one in which it is presented with the port free in the
       next cycle, and is still presented then. No other write is held.
       Its commit pulse comes in the cycle of its handshake with the
       written bits, or with none for a partial strobe, and lasts one
       cycle, and the shadow sets hold still in that cycle and the next. A
       ``PD_CLIP`` clear pulse comes in the cycle after its write. No
       enabled shadow source names its own lane or one at or above N_OUT.
       ``CLIP`` is set in the cycle after a clip, held without a clear,
       cleared by a clear without a clip, and set by nothing else. At the
       port, a write to any other address is taken in the first cycle in
       which it is presented with no response offered, and a ``PD_COMMIT``
       write in the first such cycle that follows a cycle in which it was
       presented. A commit with a partial strobe gets SLVERR. The output
       lanes' load value is the load value plus 40 (``tmg_host_chk``).

Covers are placed on a gate closing eight cycles after a nonzero own word,
a reload by a source word while the own word is zero and the counter has
run out, a commit that changes a source while the source word is nonzero,
a commit cycle in which only the old source's flag reloads the counter,
and a clip.

Synthesis of the unit
---------------------

``tmg_pd`` was synthesized alone at commit 50b3778 with the script,
constraints and slow-corner cells of the unit runs, from the large build's
file list with the unit added, before the lane instantiated it. The run took
10 s and peaked at 0.64 GB. The lane with the predistorter of commit
23877f8, before the per-sample modules and the registered crossings, is
synthesized, laid out and proved as given under Results.

.. list-table::
   :header-rows: 1

   * - cells
     - registers
     - area (um2)
     - worst setup (ps)
     - layout estimate (ps)
   * - 85,632
     - 5,353
     - 13,179
     - -352.6
     - +5

The layout estimate meets the clock. Its latest path runs from a coefficient
of the active set (``active_set_q[257]``), which drives the multipliers of
all eight samples, through a product pair into ``sum_term_q3`` (+5 ps). The
worst paths with an ideal clock start at ``xt_pd_precursor_i``, where the
input delay of the unit's ports leaves time for the multiply alone, and the
estimate gives them +134 ps. Synthesis kept one register fewer than that RTL
holds (5,354), because the top bit of sample 7's single pre-cursor term
repeats its sign bit. The unit alone was not laid out, and its power is
measured within the lane (Power).

Not run
=======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - step
     - reason
   * - layout of the large build whole
     - Not run. At about three million cells it is laid out unit by unit.
   * - one ``make pnr`` on one commit
     - Not run on the present RTL. Each layout was run alone, on the
       commit named with it. The RTL of ``tmg_sched`` is unchanged since
       commit f62317b and that of ``tmg_exec``, ``tmg_host``, ``tmg_fb``
       and ``tmg_xt`` since commit 0aefcfb, so every run is of the
       present RTL.
   * - routed netlist simulation
     - Not run. ``make netlist`` runs on the synthesized netlist of the
       small build.
   * - hold before layout
     - Synthesis times setup only.
   * - ``report_power`` with a clock tree and wire parasitics
     - Not run. The figures under Power are of the synthesized netlist with
       an ideal clock.

The figures above are of the commit named with them, and those of the
release sections of commit 9f55fb3. Units edited since must be measured again with ``make synth``
and ``make pnr``.
