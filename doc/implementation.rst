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
   * - ``make synth-small``, ``make synth-large``
     - Synthesis of one build whole.
   * - ``make pnr``
     - Layout of ``tmg_lane`` and ``tmg_ro`` as blocks, then of the small
       build from its top with the blocks placed as macros (``pnr-small``),
       then of ``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host`` and
       ``tmg_fb`` alone. Each routed netlist is then checked for
       equivalence against its RTL.
   * - ``make pnr-<run>``, ``make pnr UNIT=<name>``
     - Layout and equivalence check of one run (``small`` or a unit).
       ``make pnr-small`` takes the abstracts that the last runs of
       ``pnr-tmg_lane`` and ``pnr-tmg_ro`` left.
   * - ``make netlist``
     - The netlist checks of the small build (``netlist-case`` and
       ``netlist-reset``), on the netlist of ``make synth-small``.
   * - ``make power``
     - Flop toggles and ``report_power`` of an idle and a playing
       ``tmg_lane``.
   * - ``make equiv-synth UNIT=<name>``
     - Synthesis of one unit and the equivalence check of its synthesized
       netlist, module by module for ``tmg_lane`` and ``tmg_ro``.

Every synthesis and layout run starts afresh. Results go to
``build/synth/<run>`` and ``build/pnr/<run>``. All layout runs take the same
``syn/config.mk`` and ``syn/tmg.sdc``, with settings per design chosen by
``DESIGN_NAME``. A layout run passes when the final report has no setup or
hold violation at either corner and no max slew, capacitance or fanout
violation, the router leaves no DRC violation and has taken every net of
the design, and the routed netlist is proved equal to the RTL. An
equivalence check that runs past its hour fails.

Small build
-----------

The small build, about a million cells flat, is laid out hierarchically.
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
     - The blocks route on M2 to M5. The top routes on M2 to M7 and crosses
       the blocks on M6 and M7.
   * - supply
     - The blocks have a ring and straps on M4 and M5, whose M5 straps are
       the block's supply pins. The top's M6 straps cross the blocks and
       connect to these pins (``syn/pdn_top.tcl``). The top's memory
       macros connect on M4 and M5, as in the unit runs.
   * - pins
     - Block pins are placed on M4 and M5 at the block edge, where the top
       reaches them on the same layers.
   * - utilization
     - The blocks are placed at 30%, because four routing layers carry
       about three quarters of what six carry. The top is placed at 55%,
       counted with its blocks.
   * - macro placement
     - The macro placer places the blocks and the top's memories, with a
       halo of 10 um around each.

Repair after placement, after the clock tree and after global routing
aims below the library's slew and capacitance limits, by 35% and 20%
(``SLEW_MARGIN``, ``CAP_MARGIN``), and keeps 40 ps of hold in hand
(``HOLD_SLACK_MARGIN``), because routed wires add load and move hold. A
last repair of hold, setup and these limits runs after detailed routing
(``POST_DETAIL_ROUTE_TCL``), on the extracted parasitics that the final
report times.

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

Slacks are at the slow corner with ideal clocks and unbuffered nets, which
is pessimistic on nets of high fan-out. The layout estimate of synthesis
(its log line is named in ``tools/README.rst``) adds buffers, wires and a clock tree, and is the
figure that the whole builds must meet. Hold is not timed in synthesis.
Areas include the macros.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - RTL
     - cells
     - registers
     - area (um2)
     - worst setup (ps)
     - layout estimate (ps)
   * - large build
     - ``make synth-large``
     - ec8f408
     - 3,118,192
     - 356,084
     - 564,210
     - -166
     - +157
   * - small build
     - ``make synth-small``
     - ec8f408
     - 1,013,621
     - 124,623
     - 179,573
     - -311
     - +9
   * - large build
     - ``make synth-large``
     - eb70b13
     - 3,111,402
     - 355,994
     - 563,495
     - -255
     - +89
   * - large build
     - ``make synth-large``
     - cceb909
     - 3,114,149
     - 355,994
     - 563,660
     - -329
     - +154
   * - small build
     - ``make synth-small``
     - eb70b13
     - 1,012,617
     - 124,596
     - 179,311
     - -388
     - +14
   * - small build
     - ``make synth-small``
     - cceb909
     - 1,012,017
     - 124,596
     - 179,258
     - -314
     - +7
   * - small build
     - ``make synth-small``
     - 2eb61c4
     - 1,015,924
     - 124,194
     - 179,536
     - -314
     - +29
   * - ``tmg_lane``
     - ``make pnr-tmg_lane``
     - 2eb61c4
     - 277,517
     - 28,780
     - 49,189
     - -265
     - +17

The RTL of commit ec8f408 is the last on which the whole builds were
synthesized. The RTL that lands adds the memory clock gates, the split of
the frame unit, the seven-class dispatch and a gate in the lane's credit
return. The latest path of the layout estimate at ec8f408 runs in the
small build from
``g_lane[0].u_lane.u_env.g_slot[0].u_slot.s2_entry_lo_q`` to
``slot_interp_diff_i_o`` of the same envelope slot (+9 ps), and in the
large build from ``g_ro[1].u_ro.u_tq.tq_release_valid_q`` to
``g_ro[1].u_ro.u_frame.g_tone.u_tone.tone_delta_q1`` (+157 ps). Both builds
meet the clock in the estimate. The earlier rows show how the margin moved
with the changes of the day.

Layout
------

The final RTL is that of commit 8a9c526, which adds clock gates on every
memory and moves the frame unit's phase pipeline into a module of its own.
Of the two blocks, only ``tmg_lane`` has been laid out on it. The table
gives each finished layout of that RTL. The setup slack and the hold slack at the slow corner
are those of the final report. The hold slack at the fast corner was
timed afterwards on the same routed database and parasitics. The
violation counts are those of the final report's ``report_check_types``.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - standard cells
     - macros
     - setup, WC (ps)
     - hold, BC (ps)
     - hold, WC (ps)
     - DRC
     - unrouted
     - slew
     - capacitance
     - fanout
     - equivalence
   * - ``tmg_lane``, second attempt
     - ``make pnr-tmg_lane``
     - 376,324
     - 32
     - +344.1
     - +16.1
     - -26.2
     - 0
     - 0
     - 3
     - 0
     - 0
     - not run
   * - ``tmg_lane``, third attempt
     - ``make pnr-tmg_lane``
     - 387,540
     - 32
     - +332.9
     - +34.7
     - -8.5
     - 0
     - 0
     - 0
     - 0
     - 0
     - not run

The lane's runs on this RTL were these.

#. The first attempt took the flow's own block supply grid, which has no
   grid for macros. Every net was routed with no DRC violation left
   (setup +334.6 ps and hold +0.1 ps after global routing, no slew,
   capacitance or fanout violation), but the final report stopped at its
   supply check, because the 32 memory macros, whose supply pins are on
   M4, were cut off from VDD. ``syn/pdn_block.tcl`` adds a grid for them
   that joins M4 to M5.
#. The second attempt finished with the figures in the table. The clock
   tree and global routing added 41,470 and 4,586 hold buffers. After
   detailed routing hold is met at the fast corner, but 76 endpoints miss
   it at the slow corner, by up to 26.2 ps. The worst path runs from a memory macro behind its new clock
   gate, whose clock arrives at 346 ps, to a slot's ``ring_q`` register,
   whose clock arrives at 816 ps. The 3 slew violations are on buffers
   that setup repair inserted (``rebuffer*``), at 331 to 385 ps against
   the library's 320 ps. Repair had left them within its 20% margin
   after global routing, and detailed routing added the rest.
#. The third attempt keeps a 35% slew margin and 40 ps of hold in hand
   through repair (``SLEW_MARGIN``, ``HOLD_SLACK_MARGIN``), which are now
   the settings of every run. It ends with no slew, capacitance or fanout
   violation and with every net routed and no DRC violation, and meets
   setup at the slow corner and hold at the fast one. Hold after global
   routing was +40.0 ps at both corners, yet after detailed routing 7
   endpoints miss it at the slow corner by up to 8.5 ps (33.5 ps in all).
   They are registers of a slot (``next_pair_q``) fed by a memory macro.
   The macro's clock comes through its gate at 339 ps and the register's
   through the slot's gate at 781 ps, and routing changed that skew by
   more than the margin. So the run still fails its checks, and its
   equivalence check did not run. A gated memory clock balanced against
   the slot's gated clock, or a larger hold margin, is the next step.

The earlier RTL had 27 slew violations in the lane, with no margin, and
hold met at +18.1 ps, because the memories were not yet behind clock
gates.

``tmg_ro`` and the small build's top have not been laid out on the final
RTL, and neither has the top from blocks on any RTL. Their synthesis ran
(below). The synthesized netlist of the boxed top was proved equal to its
reference, with both blocks compared at their pins, by ``tools/equiv.sh``
run on that netlist as if it were routed. The check took about four
minutes. It drops the control rule for runs with boxes, because the reset
synchronizer that drives the blocks' resets otherwise stops the check
without a verdict.

.. list-table::
   :header-rows: 1

   * - run
     - target
     - cells
     - registers
     - area (um2)
     - worst setup (ps)
     - layout estimate (ps)
   * - ``tmg_lane``
     - ``make synth-tmg_lane``
     - 277,056
     - 28,789
     - 49,135
     - -190
     - +25
   * - ``tmg_ro``
     - ``make synth-tmg_ro``
     - 376,967
     - 48,780
     - 63,453
     - -211
     - +11
   * - small build's top with boxes
     - ``make synth-small_top``
     - 83,377
     - 18,520
     - 17,739
     - -18
     - +20

The abstract step ran on the lane's second attempt, although the run
fails its checks, to try it on a routed block. It wrote a LEF block of
408.955 um square with its 661 signal pins on M4 and M5, its supply pins
on M5 and every layer up to M5 blocked over the whole block, and one
Liberty model per corner with buses and the clock tree's latency (820 to
955 ps at the slow corner, by input slew and load). Each model took about
5.5 minutes. Clock tree synthesis balances a tree with the insertion
delays of its sinks unless told not to, so the top's tree is expected to
balance its registers against those inside the blocks. This is untried.

Units of the large build on the RTL that lands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host`` and ``tmg_fb``
were laid out on the RTL of commit 9fd7f02, which has the clock gates on
the fetch unit's instruction memory and the scheduler's seven-class
dispatch. The flow kept the repair margins of the lane's third attempt and
ran the repair after detailed routing. Each unit was run by
``NUM_CORES=2 make pnr-<unit>``, one after another, while other layouts
shared the machine. All five passed every check at the first attempt, so
no setting was changed for them.

The setup slack at the slow corner and the hold slack at the fast corner
are those of the final report, whose worst hold path lies at the fast
corner in every run. The hold slack at the slow corner was timed
afterwards on the same routed database and parasitics, one corner at a
time. The violation counts are those of the final report's
``report_check_types``.

.. list-table::
   :header-rows: 1

   * - unit
     - target
     - standard cells
     - macros
     - setup, WC (ps)
     - hold, BC (ps)
     - hold, WC (ps)
     - DRC
     - unrouted
     - slew
     - capacitance
     - fanout
     - equivalence
   * - ``tmg_fetch``
     - ``make pnr-tmg_fetch``
     - 46,724
     - 16
     - +836.5
     - +37.4
     - +76.7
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
     - +38.3
     - +95.0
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
     - +38.2
     - +89.2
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
     - +38.1
     - +87.5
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
     - +39.3
     - +93.9
     - 0
     - 0
     - 0
     - 0
     - 0
     - equal

The times below are wall times with two threads on the loaded machine.
The layout runs from the synthesized netlist to the final report, and the
whole run of ``make pnr-<unit>`` also contains synthesis and the
equivalence check.

.. list-table::
   :header-rows: 1

   * - unit
     - layout
     - equivalence check
     - whole run
   * - ``tmg_fetch``
     - 7 min 27 s
     - 52 s
     - 9 min 16 s
   * - ``tmg_sched``
     - 3 min 8 s
     - 57 s
     - 4 min 48 s
   * - ``tmg_exec``
     - 2 min 47 s
     - 13 s
     - 3 min 35 s
   * - ``tmg_host``
     - 2 min 6 s
     - 12 s
     - 2 min 43 s
   * - ``tmg_fb``
     - 6 min 0 s
     - 52 s
     - 7 min 58 s

The repair after detailed routing changed nothing in any of the five
units, because each already met setup, hold and the slew and load limits
on its extracted parasitics. Hold at the fast corner ends between 37.4 and
39.3 ps in every unit, just under the 40 ps kept in hand through the
earlier repairs. To keep that margin, the repair after the clock tree and
after global routing added from 318 hold buffers (``tmg_sched``) to 6,008
(``tmg_fetch``). The routed fetch unit holds 16 integrated clock gates, one
for each instruction memory macro, and its equivalence check compared the
16 macros at their pins.

Units of the large build on the RTL of commit ec8f408
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit of the large build was laid out alone by ``make pnr UNIT=<name>``
on the RTL of commit ec8f408, with the flow as it was then (no blocks, six
routing layers, no repair margins). Each run met setup at the slow corner
and hold at the fast corner after routing, with every net routed and no
router DRC violation. The equivalence check proved the routed netlists of
``tmg_fetch``, ``tmg_sched``, ``tmg_exec``, ``tmg_host`` and ``tmg_fb``
equal to their RTL. For ``tmg_lane`` and ``tmg_ro``, the two units with
clock gates, it reached no verdict within its hour.

.. list-table::
   :header-rows: 1

   * - unit
     - standard cells
     - macros
     - worst setup (ps, WC)
     - worst hold (ps, BC)
     - DRC
     - unrouted
     - equivalence
   * - ``tmg_lane``
     - 335,128
     - 32
     - +508.5
     - +18.1
     - 0
     - 0
     - undecided in 1 hour
   * - ``tmg_ro``
     - 451,889
     - 8
     - +333.1
     - +10.5
     - 0
     - 0
     - undecided in 1 hour
   * - ``tmg_fetch``
     - 42,963
     - 16
     - +709.4
     - +17.6
     - 0
     - 0
     - equal
   * - ``tmg_sched``
     - 24,057
     - 0
     - +204.2
     - +25.1
     - 0
     - 0
     - equal
   * - ``tmg_exec``
     - 24,482
     - 0
     - +600.7
     - +23.7
     - 0
     - 0
     - equal
   * - ``tmg_host``
     - 18,749
     - 0
     - +1,291.8
     - +18.5
     - 0
     - 0
     - equal
   * - ``tmg_fb``
     - 76,126
     - 0
     - +1,127.8
     - +21.2
     - 0
     - 0
     - equal

``tmg_sched`` needs a die wider than its cells do for its 3,482 pins, so
``syn/config.mk`` lowers its utilization, as it does for ``tmg_host``.

Two earlier attempts laid out the small build flat, at about a million
cells. The first reached timing repair after global placement and the
second the floorplan, and both were stopped for lack of free memory. The
small build is therefore laid out from its blocks.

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
       ``tmg_mix``, ``tmg_tq``, ``tmg_nco_table`` (32 instances),
       ``tmg_ram_sp`` (4 instances in ``tmg_env``)
   * - ``tmg_ro``
     - ``tmg_frame``, ``tmg_tq``, ``tmg_nco_table`` (64 instances)

``tmg_nco`` and ``tmg_ro_tone`` stay in the unit's top, because they take
gated clocks at their ports. A module with two clock inputs can be compared
alone only without the control rule, while in the top their registers sit
behind the same clock gate cells as in the RTL. The envelope slot and
interpolator take the slot's gated clock as well, but they are kept,
because flattened into ``tmg_env`` they stop the proof of ``tmg_env``
(below). Their own proofs run without the control rule, and the gate and
its enable are proved in ``tmg_env``.
The RAM wrapper is kept in the lane because, flattened into ``tmg_env``,
the check's guide through the stages stopped on the clock gates of the
four envelope memories, which it could not pair one to one, and the proof
of ``tmg_env`` went on without the guide for over 15 minutes before it was
stopped. Kept, each memory gate is proved with its wrapper alone. The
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
UNIT=lane`` on the RTL that lands met the clock with 40 ps to spare
(280,544 cells, area 49,433 um2) with six modules kept, and with 18 ps
(285,066 cells, area 49,614 um2) with the envelope slot and interpolator
kept as well. The lane's layout takes this netlist. The estimate of
``make synth UNIT=ro`` met the clock with 8 ps. Flat,
on the RTL before the memory clock gates and the split of the frame unit,
the lane and the readout lane met it with 11 ps and 24 ps.

Cause of the open points
~~~~~~~~~~~~~~~~~~~~~~~~

The clock tree did not change the gates. The routed lane and readout lane
of commit ec8f408 hold as many integrated clock gate cells as their RTL
has gates (5 and 26),
and the flat check of the synthesized lane, which has no clock tree, did
not reach a verdict either. That check follows the synthesis stages from
the RTL to the netlist, and this guide alone took 5.7 GB for the flat lane
and about 11 GB for the flat readout lane, on a machine of 24 GB shared
by eight engineers. Where less memory was free, the check dropped the
guide after about 5 minutes and started again without it, and one run was
killed (signal 9) while the machine had no memory free. Without the guide
the datapath has to be matched to the RTL unaided. With the guide, the points
still open after its first step were the registers behind the NCO's sine
and cosine tables, the NCO's correction products and the mixer's products.
The open points are therefore in the datapath, and they come from the size
of the flat unit, not from the clock gates. The largest proof of a module
took 3.6 GB (the readout lane's top).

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
them in its pass line. The settings behind them are listed in
``tools/README.rst``.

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

The runs below are of the RTL that lands (last changed in commit
2102017), by ``make equiv-synth UNIT=<name>`` on the netlist of ``make
synth UNIT=<name>``, with 2 threads on the loaded machine. Times
are wall times of each proof and do not include the builds of the modules
alone (about 2 minutes each). Registers count the flip-flops and clock
gates of the synthesized module, and boxes count kept modules and macros.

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
     - 1 min 4 s
   * - ``tmg_lane``
     - ``tmg_tq``
     - 4,925
     - 0
     - equal
     - 1 min 45 s
   * - ``tmg_lane``
     - ``tmg_env``
     - 15
     - 8
     - equal
     - 3 s
   * - ``tmg_lane``
     - ``tmg_env_slot``
     - 5,169
     - 0
     - equal
     - 3 min 15 s
   * - ``tmg_lane``
     - ``tmg_env_interp``
     - 936
     - 0
     - equal
     - 29 s
   * - ``tmg_lane``
     - ``tmg_frame``
     - 7,183
     - 0
     - equal
     - 2 min 9 s
   * - ``tmg_lane``
     - ``tmg_mix``
     - 706
     - 0
     - equal
     - 1 min 37 s
   * - ``tmg_lane``
     - ``tmg_nco_table``
     - 0
     - 0
     - equal
     - 19 s
   * - ``tmg_lane``
     - ``tmg_ram_sp``
     - 1
     - 8
     - equal
     - 2 s
   * - ``tmg_ro``
     - ``tmg_ro`` (top)
     - 24,339
     - 74
     - equal
     - 10 min 10 s
   * - ``tmg_ro``
     - ``tmg_tq``
     - 4,925
     - 0
     - equal
     - 4 min 37 s
   * - ``tmg_ro``
     - ``tmg_frame``
     - 20,128
     - 0
     - equal
     - 3 min 35 s
   * - ``tmg_ro``
     - ``tmg_nco_table``
     - 0
     - 0
     - equal
     - 6 s

Both synthesized netlists are proved equal to their RTL, module by
module. The synthesized netlist of ``tmg_fetch``, which has clock gates on
its instruction memory, is proved equal to its RTL in one check of 36 s by
``make equiv-synth UNIT=fetch``, with its 16 memory macros compared at
their pins.

The step from the routed to the synthesized netlist has run on no routed
netlist yet. Tried on the readout lane's synthesized netlist as flattened
by OpenROAD, in the way the layout flattens it, it passed in 42 seconds.

Timing cases
============

Earlier estimates missed the clock by 224 ps (small build) and 276 ps
(large build). Both builds now meet it in the layout estimate. The closest
paths of the small build's estimate at commit ec8f408, by ``make
synth-small``, are listed below with the closest of the large build, by
``make synth-large``. They are the paths to watch when the whole builds are
laid out.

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
simulator writes the activity of every net of both instances in SAIF. A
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
``build/power/play_registers.txt`` and ``build/power/idle_registers.txt``.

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
without the memory gates, and "after" is the RTL that lands, with the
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
     - 24.94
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

Both passed on the netlist of ``make synth-small`` at commit ec8f408, as
they did at commits eb70b13, cceb909 and 2eb61c4, and before the clock
gates at commit cc58531. They have not been run on the RTL that lands. The netlist keeps no
hierarchy, so the testbench's dispatch probe of the share measurement sees
a stub that never issues. The chain case does not use it.

Not run
=======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - step
     - reason
   * - layout of the small build from its blocks
     - Not run. It needs the abstracts of ``tmg_lane`` and ``tmg_ro`` from
       the final RTL, and the lane had not passed its own checks.
   * - layout of ``tmg_lane`` and ``tmg_ro`` on the RTL that lands
     - Not run. The lane was laid out on the RTL of commit 8a9c526, synthesized
       flat. The RTL that lands adds one gate to the lane's credit return at
       an abort, and both units are now synthesized with their modules kept.
       The lane's netlist also keeps the envelope slot and interpolator now,
       which moves the layout estimate from 40 ps to 18 ps of spare time.
       The readout lane could not share the machine with the lane's runs.
   * - equivalence check of the routed ``tmg_lane`` and ``tmg_ro``
     - Not run. No routed netlist of the netlists that keep their modules
       exists yet, and ``make pnr-tmg_lane`` stops at the layout checks
       first. The step that compares a routed netlist with the synthesized
       one was tried on the readout lane's synthesized netlist flattened by
       OpenROAD, as the layout flattens it, and passed in 42 seconds.
   * - synthesis of the whole builds and the netlist checks on the RTL
       that lands
     - Not run. The last whole-build synthesis and netlist checks are of
       commit ec8f408.
   * - hold before layout
     - Synthesis times setup only.
   * - ``report_power`` with a clock tree and wire parasitics
     - Not run. The figures under Power are of the synthesized netlist with
       an ideal clock.

The figures above are of the RTL named with each. Units edited since must
be measured again with ``make synth`` and ``make pnr``.
