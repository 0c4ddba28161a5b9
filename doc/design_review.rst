=============
Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan, and a second set of cases was worked
through the plan later. Each row gives the failing case, its severity, the
change made, and the test or run that covers it.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Feedback over 48 cycles with every thread busy: the woken thread's
       branch-target bundle waited behind seven owed threads, and the insert
       fell in the release cycle.
     - high
     - A woken thread keeps top priority until its first timed operation.
       Wait and result branches complete in the scheduler, and the taken
       path is prefetched. One cycle is budgeted for inserting before
       release.
     - ``make feedback``, top-level case ``wake_eight``
   * - A woken thread that used its share early waits for the next window.
     - high
     - Owed slots are spread evenly over the window, and only owed issues
       were charged. Superseded by the second review's case 4.
     - ``dv/unit/sched``
   * - Eight simultaneous wakes cannot all issue within 4 cycles.
     - high
     - Waits and result branches of every woken thread complete in the wake
       cycle. The fifth to eighth wakes are a stated known limit, covered by
       the feedback budget.
     - ``dv/unit/sched`` (simultaneous wakes), case ``wake_eight``
   * - Four entries at one timestamp on one lane: the fourth misses its
       release slack.
     - high
     - Two releases per cycle, two closed-form multipliers per lane with
       forwarding inside a pair, slack of 3, and the 2(n + S) burst rule.
     - ``dv/unit/tq`` (bursts at and past the limit), case ``equal_time``
   * - One thread's far-ahead entries lock another out of a lane queue.
     - high
     - Two entries reserved per thread per lane, credits counting in-flight
       inserts.
     - ``dv/unit/sched`` (credits)
   * - The example program branches on a stale result.
     - high
     - Acquisitions mark their tones outstanding, and a result branch waits
       for them and loads M.
     - cases ``chain`` and ``example``
   * - Per-word slot allocation refuses legal two-pulse programs.
     - high
     - Slots are allocated per sample, and a slot takes two changes per
       word.
     - ``dv/unit/frame``, cases ``offset7`` and ``freq_mid``
   * - Waveform reads have no margin at interpolation 1.
     - high
     - Banks split into even and odd rows, two rows per read, row-aligned
       starts and a stated spacing rule of 32 samples per slot.
     - ``dv/unit/env`` (back-to-back pulses at the spacing)
   * - A loop cannot reach its share because the thread stalls at each
       branch.
     - high
     - Static prediction with dispatch on the predicted path and a flush of
       only the mispredicting thread.
     - ``dv/unit/sched``, ``dv/unit/exec``
   * - Clearing a fault unmutes in the middle of a pulse.
     - medium
     - Unmute only at the first word with both slots idle.
     - ``dv/unit/frame`` and the unmute assertion of the lane checker

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A ``wait`` completed on a mispredicted path consumes an event, and the
       thread then hangs on the real ``wait``.
     - high
     - A ``wait`` or result branch never completes while an older bundle of
       its thread is in flight.
     - ``dv/unit/sched``, case ``wait_loop``
   * - One outstanding mark per tone lets a result branch read the result of
       an earlier acquisition, or a drop clears a mark another acquisition
       still needs.
     - high
     - Outstanding acquisitions are counted per thread, lane and tone, each
       result or drop subtracts one, and the branch waits for zero.
     - case ``acquire_pair``
   * - The customer's example leaks one pending event per shot and
       eventually raises EVENT_OVERFLOW.
     - high
     - ``acquire`` has a no-wake bit, so its results are not posted to the
       issuing thread.
     - ``dv/unit/fb`` (no-wake routing), case ``example_shots``
   * - Owed-slot accounting misses the wake latency (a thread of share 2
       waits 30 cycles) and the share (a thread that wakes late takes every
       slot).
     - high
     - Every issue is charged while c < s, woken threads with c < s come
       first, then owed threads, then threads with c < s, then any thread.
       Woken threads that have not yet issued since the wake come first of
       all, so simultaneous wakes do not queue behind one another.
     - ``dv/unit/sched``, ``make share``
   * - ``CTRL.ABORT`` withdraws a result record offered on the stream while
       ``TREADY`` is low.
     - medium
     - The stream's output register is kept out of the abort, so an offered
       record stays until it is accepted.
     - ``dv/unit/fb`` (abort with a stalled record), directed test
       ``stream_abort``
