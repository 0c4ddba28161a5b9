============
Verification
============

The block is checked against the interface manual at three levels. Unit
testbenches drive one unit at its own ports and compare it with a model
written from the manual. Top-level cases are programs in the assembler
syntax, encoded by ``dv/encoder/tmg_asm.py`` and run on ``tmg_top``, and every
DAC word, result record and fault register is compared bit for bit with the
transaction-level model in ``dv/model``. Formal proofs cover what random
simulation reaches least easily: queue order, share guarantees, event
counting and the closed-form frame phase. Line and branch coverage and
mutants measure how much of the RTL the tests really check.

Flow
====

=============== ================================================ ====================================
target          runs                                             passes when
=============== ================================================ ====================================
``test``        every unit testbench and top-level case in the   every test prints ``PASS`` and no
                simulator, from a random start state             error
``formal``      every ``dv/formal/*/*.sby``, each task a proof   every proof passes within
                                                                 ``FORMAL_TIMEOUT`` (1,200 s)
``coverage``    the tests of ``make test`` again in Verilator    every run passes, lines and branches
                with line, branch and user coverage              each reach 90%, every cover point hit
``mutants``     the rows of ``dv/mutants/table.csv`` whose unit  every run mutant is killed or waived
                is in ``MUTANT_UNITS``
=============== ================================================ ====================================

``make formal`` prints one line a proof, with its mode and depth, and
``N passed, N failed``. A bounded proof is named as such with its depth. A
proof that fails, errors or is undecided at the time-out fails the target.

``make coverage`` runs each testbench through ``scripts/cov_sim.sh``, which
builds it in Verilator (``--coverage-line --coverage-user``, no toggle
coverage) and starts it from random register values. The top-level cases
reach it through ``dv/run_case.py``, which takes the script in place of the
simulator. The data are merged by ``verilator_coverage`` and
``scripts/coverage.py`` writes the figures per RTL file to
``build/coverage/report.txt``. Every file of ``rtl/tmg_common.f`` is counted
except the package and the bound checkers. Lines left out are listed in
``dv/coverage_exclude.txt``, one range a line with its reason. A cover point
is a ``cover property`` in a bound checker or testbench, and each must be hit
at least once.

``make mutants`` is described in ``dv/mutants/README.rst``.

Features and rules
==================

Each row names the test or proof that checks the rule. The result column
gives the outcome of the latest run of that test.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or rule
     - checked by
     - result
   * - Reset: every ready and valid output low in reset, an access in the
       first cycle after it
     - top ``reset_mid`` (directed), ``dv/unit/fb``
     - directed test passes (simulator), ``dv/unit/fb`` passes
   * - Timebase advance, ``LOAD_NOW`` and ``ARM_SYNC`` loads
     - top ``timebase_load`` (directed)
     - passes (simulator), not yet in ``make test``
   * - Register map, SLVERR and DECERR rules
     - top ``axi_decerr``, ``axi_slverr``, ``share_sum`` (directed)
     - passes (simulator), not yet in ``make test``
   * - Memory port refusals (instruction memory while running, active or
       pending bank, weights during a window)
     - top ``busy_refusals`` (directed), ``dv/unit/fetch``, ``dv/unit/env``,
       ``dv/unit/ro``
     - all pass, the directed test in the simulator only
   * - Bundle decoding, ALU, time operations, branches and illegal bundles
     - ``dv/unit/exec``
     - passes
   * - Static prediction, redirect and flush of the mispredicting thread only
     - ``dv/unit/exec``, ``dv/unit/sched``, ``dv/unit/fetch``
     - passes
   * - Instruction window refill by level and share
     - ``dv/unit/fetch``
     - passes
   * - Share classes, round robin and the share of every thread in every
       window
     - ``dv/unit/sched``, proofs ``sched@prove2``, ``sched@prove3``,
       ``sched@bmc``
     - testbench passes, the three proofs pass
   * - Pending-event counts, saturation at 15 and ``EVENT_OVERFLOW``, no
       event lost while its thread runs
     - ``dv/unit/sched``, proofs ``sched@*``
     - testbench passes, the three proofs pass
   * - ``wait`` and ``brr`` resolution, outstanding acquisitions per thread
       and tone
     - ``dv/unit/sched``, top case ``chain``
     - passes
   * - Woken thread issues within 4 cycles, eight simultaneous wakes
     - ``dv/unit/sched``
     - passes
   * - Lane queue credits, two entries reserved per thread
     - ``dv/unit/sched``
     - passes
   * - Queue order by time, thread and insertion, nothing early or twice,
       every late entry flagged, two releases per cycle, the 2(n + 3) burst
       rule
     - ``dv/unit/tq``, proof ``tq``
     - testbench passes, proof undecided at the time-out
   * - Frame state, closed-form phase, ``freq``, ``phase`` and ``vz``
     - ``dv/unit/frame``, proofs ``frame@prove``, ``frame@bmc``
     - testbench passes, both proofs pass
   * - Slot choice, retunes and the three collision rules
     - ``dv/unit/frame``
     - passes
   * - Envelope interpolation, amplitude, bank swap at an idle word
     - ``dv/unit/env``
     - passes
   * - NCO table, Taylor correction and quadrants
     - ``dv/unit/nco``
     - passes
   * - Lane output sum, saturation and mute
     - top cases ``chain``, ``example``, ``purity``
     - passes
   * - Readout demodulation, integration, discriminator, window collisions
     - ``dv/unit/ro``
     - passes
   * - Result routing, records, FIFO overflow, stream held until ready,
       timers and triggers
     - ``dv/unit/fb``
     - passes
   * - Abort: threads, queues and windows restart, offered record kept
     - top ``abort_mid``, ``stream_abort`` (directed), ``dv/unit/tq``,
       ``dv/unit/ro``, ``dv/unit/fb``
     - all pass, the directed tests in the simulator only
   * - A timestamp equal to the current time
     - top case ``late_now``
     - passes
   * - A pulse at offset 7 that straddles a word
     - top case ``offset7``, ``dv/unit/frame``
     - passes
   * - A frequency change in the middle of a pulse
     - top case ``freq_mid``, ``dv/unit/frame``
     - passes
   * - Two threads queuing equal timestamps to one lane
     - top case ``equal_time``, ``dv/unit/frame``
     - passes
   * - Eight tones waking eight threads in one cycle
     - top case ``wake_eight``
     - fails, in the known-failures list (the last wake misses M + 41 words)
   * - Back-to-back acquisitions, and a ``wait`` loop over results
     - top cases ``acquire_pair``, ``wait_loop``, ``example_shots``
     - passes
   * - Feedback within 48 cycles
     - ``make feedback``
     - not set up, not run
   * - Purity: SFDR of 90 dBc and 1.5 LSB rms
     - ``make purity``
     - not set up, not run
   * - Power: idle lane toggles at most 3% of a playing lane
     - ``make power``
     - not set up, not run

Design review
=============

The rows of the design review table are checked as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - case
     - checked by
     - result
   * - Feedback over 48 cycles with every thread busy
     - ``make feedback``
     - not set up, not run
   * - Woken thread with its share used, late wake, owed-slot accounting
     - ``dv/unit/sched``
     - passes
   * - Eight simultaneous wakes
     - ``dv/unit/sched``
     - passes
   * - Four entries at one timestamp on one lane
     - ``dv/unit/tq`` (bursts at and past the limit)
     - passes
   * - Far-ahead entries of one thread lock another out
     - ``dv/unit/sched`` (credits)
     - passes
   * - Branch on a stale result, outstanding marks per thread and tone
     - top case ``chain``, the model's own cases
     - passes
   * - Per-sample slot allocation
     - ``dv/unit/frame``
     - passes
   * - Waveform reads at interpolation 1
     - ``dv/unit/env`` (back-to-back pulses at the spacing)
     - passes
   * - Loop reaches its share through static prediction
     - ``dv/unit/sched``, ``dv/unit/exec``
     - passes
   * - Fault clear unmutes mid-pulse
     - ``dv/unit/frame``, cover point on the lane checker
     - passes, lane level not run
   * - ``wait`` on a mispredicted path
     - ``dv/unit/sched``
     - passes
   * - Event leak of the example program (no-wake bit)
     - ``dv/unit/fb`` (no-wake routing)
     - passes
   * - Abort withdraws an offered record
     - ``dv/unit/fb`` (abort with a stalled record), top ``stream_abort``
     - passes

Cover points
============

The corner cases of the requirements and the events that random traffic
reaches least often are cover points. Each must be hit in ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - cover point
     - where
     - state
   * - A play, frame or acquire whose time equals the current time
     - not written (case ``late_now`` drives it)
     - open
   * - A pulse at sample offset 7 that straddles a word
     - not written (case ``offset7`` drives it)
     - open
   * - A frequency change in the middle of a pulse
     - not written (case ``freq_mid`` drives it)
     - open
   * - Two threads queuing equal timestamps to one lane
     - not written (case ``equal_time`` drives it)
     - open
   * - Eight tones waking eight threads in one cycle
     - not written (case ``wake_eight`` drives it)
     - open
   * - A queue full, and a late entry
     - not written
     - open
   * - A frame collision
     - ``tmg_frame_chk``
     - hit
   * - A lane unmuting after a fault clear
     - ``tmg_lane_chk``
     - not hit
   * - The result FIFO full, and a record held while ``m_axis_tready`` is
       low
     - not written
     - open
   * - An event that finds the pending count at 15
     - not written
     - open

Results
=======

All figures below come from one run of each target on the current RTL.

Tests
-----

``make test`` ran 10 unit testbenches and 11 top-level cases. All pass
except ``wake_eight``, which is in the known-failures list. The eight
directed top-level tests (``dv/run_case.py --directed``) pass in the
simulator but are not yet part of ``make test``, so coverage does not
count them.

Formal
------

================== ======================================== ==========================
proof              kind                                     result
================== ======================================== ==========================
``frame@prove``    k-induction at depth 4                   pass
``frame@bmc``      bounded, depth 12                        pass
``sched@prove2``   k-induction at depth 24, 2 threads       pass
``sched@prove3``   k-induction at depth 24, 3 threads       pass
``sched@bmc``      bounded, depth 24, 2 threads             pass
``tq``             bounded, depth 10                        undecided at 1,200 s
================== ======================================== ==========================

``make formal`` therefore fails on ``tq``. The queue proof must be made
smaller or split before the target can pass.

Coverage
--------

=================== ================ ================
scope               lines            branches
=================== ================ ================
all counted RTL     3131 / 3218      723 / 762
                    (97.3%)          (94.9%)
``tmg_host.sv``     82.4%            68.2%
``tmg_host_mem.sv`` 79.3%            71.7%
``tmg_lane.sv``     88.3%            94.4%
=================== ================ ================

Every other file reaches 90% of its lines and branches. The host files fall
short because the directed tests that exercise the register and memory port
errors are not yet in the run. Of the two cover points written, the lane
unmute in ``tmg_lane_chk`` is not hit, and ``wake_eight`` fails in Verilator as in
the simulator, so ``make coverage`` fails. Most cover points of the list
above are not written yet. The clock gate wrapper is excluded because no
build instantiates it.

Mutants
-------

The table holds 30 rows drawn with seed 1, 15 on control lines and 15 on
datapath lines, in the units env, exec, fb, fetch, frame, nco, ro, sched
and tq. Every unit testbench passed when they were drawn, so every row is
active. The table has not been run yet, because it must be committed first.
