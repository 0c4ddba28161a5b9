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
``test``        every unit testbench, top-level case and         every test prints ``PASS`` and no
                directed top-level test (both builds) in the     error
                simulator, from a random start state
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
     - top ``timebase_load`` (directed, both builds)
     - passes
   * - Register map, SLVERR and DECERR rules
     - top ``axi_decerr``, ``axi_slverr``, ``share_sum`` (directed, both
       builds)
     - passes
   * - Memory port refusals (instruction memory while running, active or
       pending bank, weights during a window)
     - top ``busy_refusals`` (directed), ``dv/unit/fetch``, ``dv/unit/env``,
       ``dv/unit/ro``
     - all pass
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
     - ``dv/unit/sched``, ``make share``
     - passes, at most 3 cycles
   * - Lane queue credits, two entries reserved per thread
     - ``dv/unit/sched``
     - passes
   * - Queue order by time, thread and insertion, nothing early or twice,
       every late entry flagged, two releases per cycle, the 2(n + 3) burst
       rule, all of them across timebase loads and the wrap
     - ``dv/unit/tq``, proofs ``tq@prove``, ``tq@far``, ``tq@prove6``
       (unbounded) and ``tq@bmc`` (bounded, depth 14)
     - testbench passes, the four proofs pass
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
     - all pass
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
     - top cases ``wake_eight`` (M + 41 words) and ``wake_eight_wait``
       (every thread runs ``wait`` first, M + 42 words)
     - passes
   * - Back-to-back acquisitions, and a ``wait`` loop over results
     - top cases ``acquire_pair``, ``wait_loop``, ``example_shots``
     - passes
   * - Feedback within 48 cycles
     - ``make feedback``
     - 34 cycles with seven threads busy, 41 for the last of eight wakes
   * - Purity: SFDR of 90 dBc and 1.5 LSB rms
     - ``make purity``
     - 107.8 dBc or more, 0.31 LSB rms or less
   * - Power: idle lane toggles at most 3% of a playing lane
     - ``make power``
     - 0.16%; the report_power totals were not produced
   * - Lane unmute after a fault clear, at an idle word
     - top case ``unmute``
     - passes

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
     - ``make feedback``, top cases ``wake_eight``, ``wake_eight_wait``
     - passes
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
     - ``dv/unit/frame``, top case ``unmute``, cover point on the lane
       checker
     - passes
   * - ``wait`` on a mispredicted path
     - ``dv/unit/sched``, top case ``wait_loop``
     - passes
   * - Two acquisitions outstanding on one tone, and a dropped one
     - top case ``acquire_pair``
     - passes
   * - Event leak of the example program (no-wake bit)
     - ``dv/unit/fb`` (no-wake routing), top case ``example_shots``
     - passes
   * - Abort withdraws an offered record
     - ``dv/unit/fb`` (abort with a stalled record), top ``stream_abort``
     - passes

Cover points
============

The corner cases of the requirements and the events that random traffic
reaches least often are cover points in the bound checkers. Each must be
hit in ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - cover point
     - where
     - driven by
   * - A timed operation whose time the timebase has already reached at
       dispatch
     - ``tmg_exec_chk`` ``c_time_now``
     - case ``late_now``
   * - A pulse at sample offset 7, longer than one sample
     - ``tmg_frame_chk`` ``c_offset7_straddle``
     - case ``offset7``
   * - A retune of a playing slot (frequency, phase or virtual Z)
     - ``tmg_frame_chk`` ``c_retune_mid_pulse``
     - case ``freq_mid``
   * - Two threads with equal timestamps on one lane
     - ``tmg_tq_chk`` ``c_equal_time``
     - case ``equal_time``
   * - An event posted to every thread in one cycle
     - ``tmg_sched_chk`` ``c_every_thread_woken``
     - case ``wake_eight_wait``
   * - A queue full, and a late entry
     - ``tmg_tq_chk`` ``c_queue_full``, ``c_late_entry``
     - ``dv/unit/tq``
   * - A frame collision
     - ``tmg_frame_chk``
     - ``dv/unit/frame``
   * - A lane unmuting after a fault clear
     - ``tmg_lane_chk``
     - case ``unmute``
   * - The result FIFO full, and a record held while ``m_axis_tready`` is
       low
     - ``tmg_fb_chk`` ``c_fifo_full``, ``c_record_held``
     - ``dv/unit/fb``
   * - An event that finds the pending count at 15
     - ``tmg_sched_chk`` ``c_event_at_15``
     - ``dv/unit/sched``

Results
=======

The figures below come from one run of ``bash .ci/run`` on a clean clone,
which ran ``make lint test elab coverage formal mutants`` in about eleven
minutes on eight cores.

Tests
-----

``make test`` ran 11 unit testbenches, 13 top-level cases and the eight
directed tests on both builds, 39 in all, and every one passed. The
known-failures list is empty.

Formal
------

================== ======================================== ======
proof              kind                                     result
================== ======================================== ======
``frame@prove``    k-induction at depth 4                   pass
``frame@bmc``      bounded, depth 12                        pass
``sched@prove2``   k-induction at depth 24, 2 threads       pass
``sched@prove3``   k-induction at depth 24, 3 threads       pass
``sched@bmc``      bounded, depth 24, 2 threads             pass
``tq@prove``       k-induction at depth 4, 4 entries        pass
``tq@far``         k-induction at depth 4, 4 entries, any   pass
                   insert times
``tq@prove6``      k-induction at depth 4, 6 entries        pass
``tq@bmc``         bounded, depth 14, 8 entries             pass
================== ======================================== ======

The queue proofs run ``tmg_tq`` with its times cut to 10 bits, so that the
timebase wraps every 128 cycles (12 bits and 512 cycles in
``tq@prove6``). The timebase
either steps one word a cycle or, after the load strobe, takes any
word-aligned value. The harness can mark one inserted entry and a later one
in their data fields. The proofs show that no entry leaves before its
release cycle, that the late flag is set exactly when the entry was
inserted in or after its release cycle or leaves after R + 3, that a marked
entry leaves once and is never lost, that a pair leaves in key order, that
no entry left in the queue comes before one released, and that the later
of two marked entries with one key never leaves first. The queue's own
invariants are asserted as well: valid entries first, each entry in order
with the one ahead of it, stored late flags, and the limit registers
against the timebase. With them the properties are inductive at depth 4.
The smtbmc engine with Bitwuzla runs the unbounded proofs and ABC's
``bmc3`` the bounded one.

The order properties need every inserted time to lie within a quarter of
the range of every queued time, since the rule orders times further apart
around a circle. ``tq@prove``, ``tq@prove6`` and ``tq@bmc`` assume this.
``tq@far`` drops the assumption and proves the other properties, which
shows that times too far apart to order still lose and duplicate no
entry.

Coverage
--------

All counted RTL reached 3172 of 3202 lines (99.1%) and 711 of 732 branches
(97.1%), and all 12 cover points were hit. The lowest files are
``tmg_nco.sv`` (90.0% of branches), ``tmg_host.sv`` (93.9% of lines and
90.9% of branches) and ``tmg_host_mem.sv`` (91.3% of branches). The clock
gate wrapper is excluded because no build instantiates it. Coverage counts
the top-level tests of the large build only, since the Verilator model of
the top level is built once.

Mutants
-------

The table holds 30 rows, 15 on control lines and 15 on datapath lines. Of
them 28 were killed and 2 survived, both waived with their reasons in the
table (rows 02 and 06). Rows 04, 08 and 10 left the table because their
lines were rewritten, and rows 31 to 33 were drawn in their place. Row 06
has since been killed by the blocked-head case of ``dv/unit/tq`` (``make
mutants MUTANT_UNITS=tq``), so row 02 is the only waiver left.
