=============
Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan, and a second set of cases was worked
through the plan later. A third review took the later changes to the plan:
modular time and the 48-bit wrap, timebase loads, clock gating of the lane
datapaths and the memory port at one beat per cycle. A fourth review took
the dispatch of woken threads that have used their share and the clock
gates of the memories. A fifth review took the predistorter and its
crossbar (the architecture's Predistortion section) before their design
began. The closure of the predistorter's layout and proofs found the faults
of the Predistorter closure table, and a review of the laid-out design
against the interface manual and the constraints found those of its own
table. A last review took the flux lanes (the architecture's Flux lanes
section), which are not built. Each row gives the failing case, its
severity, the change made, and the tests or runs that check it.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - Feedback over 48 cycles with every thread busy. The woken thread's
       branch-target bundle waited behind seven owed threads, and the insert
       fell in the release cycle.
     - high
     - A woken thread keeps top priority until its first timed operation.
       Wait and result branches complete in the scheduler, and the taken
       path is prefetched. One cycle is budgeted for inserting before
       release.
     - ``make feedback`` (test ``target/feedback``, a result-branching thread
       beside seven busy threads, 39 cycles), top-level case ``wake_eight``
   * - A woken thread that used its share early waits for the next window.
     - high
     - Owed slots are spread evenly over the window, and only owed issues
       are charged. Superseded by the owed-slot accounting row of the second
       review. The case as given, with shares summing to 64, is not fixed.
       Such a table leaves no spare slot, so the woken thread that has spent
       its share waits while any thread below its share is eligible (a known
       issue).
     - ``dv/unit/sched`` (dispatch and charge predicted cycle by cycle,
       directed cases 0 and 4 wake threads that have used their share, with
       shares summing to less than 64), ``target/feedback-spent-full``
       (shares summing to 64, 88 cycles, listed in
       ``dv/known_failing.txt``)
   * - Eight simultaneous wakes cannot all issue within 4 cycles.
     - high
     - Waits and result branches of every woken thread complete in the wake
       cycle. The fifth to eighth wakes are a stated known limit, and their
       conditional pulses are held to the feedback target.
     - ``dv/unit/sched`` (up to six wakes in one cycle), case
       ``wake_eight``, ``make share`` (eight timer wakes in one cycle)
   * - Four entries at one timestamp on one lane, of which the fourth
       misses its release slack.
     - high
     - Two releases per cycle, two closed-form multipliers per lane with
       forwarding inside a pair, slack of 3, and the 2(n + S) burst rule.
     - ``dv/unit/tq`` (bursts at and past the limit), case ``equal_time``
       (four entries in one word on each of two lanes)
   * - One thread's far-ahead entries lock another out of a lane queue.
     - high
     - Two entries reserved per thread per lane, credits counting in-flight
       inserts.
     - ``dv/unit/sched`` directed case 5 (one thread holds every shared
       entry of a lane), case ``queue_reserve``
   * - The example program branches on a stale result.
     - high
     - Acquisitions mark their tones outstanding, and a result branch waits
       for them and loads M.
     - cases ``chain`` and ``example``
   * - Per-word slot allocation refuses legal two-pulse programs.
     - high
     - Slots are allocated per sample, and a slot takes two changes per
       word.
     - ``dv/unit/frame`` (an end and a start in one word on one slot, a
       change in the first word of a pulse), case ``slot_same_word``
   * - Waveform reads have no margin at interpolation 1.
     - high
     - Banks split into even and odd rows, two rows per read, row-aligned
       starts and a stated spacing rule of 32 samples per slot.
     - ``dv/unit/env`` (32-sample pulses back to back on both slots at
       interpolation 1)
   * - A loop cannot reach its share because the thread stalls at each
       branch.
     - high
     - Static prediction with dispatch on the predicted path and a flush of
       only the mispredicting thread.
     - directed test ``loop_share`` (share 48 in an eight-bundle loop, both
       builds), ``dv/unit/fetch`` (predicted path), ``dv/unit/sched``
       (dispatch behind a branch in flight), ``dv/unit/exec`` (redirect
       only on a misprediction)
   * - Clearing a fault unmutes in the middle of a pulse.
     - medium
     - Unmute only at the first word with both slots idle.
     - case ``unmute_mid_pulse`` (clear in the middle of pulses on both
       slots) and the unmute assertion of the lane checker, bound in every
       top-level run

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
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

Third review
============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - Eight threads of share 8 are woken by one result, and the one that
       used its share earlier in the window dispatches only in the next
       window, so its conditional pulse is 87 cycles late.
     - high
     - None in the scheduler. The feedback figure is stated for a woken
       thread with c < s, and the case of a spent share is a known limit.
       The requirement stays unmet for it. The fourth review later placed
       fresh spent wakes in class 2.
     - ``make feedback-spent``. Test ``target/feedback-spent-full`` (shares
       summing to 64) misses the target at 88 cycles and is listed in
       ``dv/known_failing.txt``, and ``target/feedback-spent`` (shares
       summing to 56) meets it at 39 cycles
   * - A timebase load cuts released pulses and drops open windows with no
       fault, so a ``brr`` then branches on an earlier shot's bit unflagged.
     - high
     - A load that cuts a pulse still playing or not yet started, drops a
       window, or suppresses a collision sets the lane's ``LATE`` in cycle
       L + 8, and the output lane mutes from the first cut word.
     - ``dv/unit/frame``, ``dv/unit/ro``, cases ``load_jumps``,
       ``load_window`` and ``load_twice``
   * - The feedback budget leaves out the refetch of a taken ``brr`` whose
       target is outside the instruction window.
     - medium
     - None needed. The target of a waiting ``brr`` is read into a target
       buffer before the branch completes, and the manual states it and the
       refill after other mispredictions.
     - ``make feedback`` (test ``target/feedback``, eight wakes with seven
       of the eight targets outside the window, 46 cycles)
   * - Two loads less than nine cycles apart compare times of two counts.
     - medium
     - Cuts are stated in cycles. An entry released before a load plays at
       most through the word of cycle L + 8, whatever later loads do.
     - ``dv/unit/frame`` (loads five cycles apart), case ``load_twice``
   * - A readout window that gives no result never ends the weight lock or
       its clock gates.
     - medium
     - The weight lock is stated per window for on-time, refused, late,
       cut, dropped and aborted windows, and every gate enable has a stop
       for each.
     - ``dv/unit/ro`` (weight beats probed at the edges of each lock)
   * - The memory port's write-first rule conflicts with one read beat per
       cycle, and the cycle in which a beat is judged is not given.
     - medium
     - One memory access per cycle, writes first, reads up to four beats
       ahead of ``RREADY``. Each refusal is judged in the access cycle.
     - directed tests ``mem_read_ahead``, ``mem_mixed`` and ``mem_rate``
   * - Instruction beats around ``RUN`` and ``ABORT`` have no defined
       outcome.
     - medium
     - The running interval is stated in cycles from each handshake.
     - directed test ``imem_edges``
   * - Consecutive one-word windows leave more accepted windows than the
       readout lane was said to hold.
     - medium
     - The frame unit holds every accepted window (at most 17), and the
       manual says so.
     - ``dv/unit/ro`` (twenty one-word windows in a row), ``dv/unit/frame``
       (two in a row)
   * - The timer firing cycle is given two ways, and a re-arm in the firing
       cycle has no stated outcome.
     - low
     - One rule in Events, wait and result branches, with the re-arm
       outcome.
     - ``dv/unit/fb`` (loads around armed timers, re-arms)
   * - Times exactly 2^47 apart are each before the other, and loads of
       about 2^47 make the on-time and queue rules disagree.
     - low
     - Wording corrected. Loads and programs past 2^46 samples are a
       stated known limit.
     - ``dv/formal/tq`` task ``far`` (nothing lost or duplicated for any
       times)
   * - ``TB_CTRL`` bits and ``sync_i`` in one cycle have no stated outcome.
     - low
     - Four rows in Where requests meet, from the design's behavior.
     - directed test ``tb_requests``
   * - A bank swap at the word a load cuts depends on starts that the load
       cancels.
     - low
     - The cut word also ends the announcement of a cut start. Swap
       decisions on the words of L to L + 8 see pulses as without the load.
     - ``dv/unit/env`` (three swaps held across loads)

Fourth review
=============

The memory clock gates were worked through reads whose data is used in the
next cycle, read-modify-write merges, host and slot accesses in one cycle,
bank swaps, refused beats, and reset and abort in either clock phase. No
fault was found in them beyond the reset case in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - With the spent woken threads placed right after the owed threads and
       no limit, take shares 6, 0 and 2 in a window of 8. Thread 1 takes an
       unowed slot early, thread 2 wakes and takes the last two cycles
       ahead of the owed class, and thread 0 ends with 5 of its 6 issues.
     - high
     - Spent woken threads pass over threads below their share only in the
       window's spare slots, 64 minus the sum of the shares.
     - ``dv/formal/sched`` tasks ``prove2`` and ``prove3``, ``dv/unit/sched``
       directed case 3
   * - Seven threads of share 9 and a spent thread wake on one result. The
       seven sit in the classes of woken threads with share left for most
       of the window, so the spent thread's pulse misses every delay tried.
     - high
     - A woken spent thread that has not dispatched since its wake comes
       right after the fresh woken threads with share left (class 2).
     - ``make feedback-spent`` (test ``target/feedback-spent``, 39 cycles),
       case ``wake_spent``, ``dv/unit/sched`` directed case 4
   * - Shares 49 and seven of 1. Thread 7 spends its slot at window cycle
       4, wakes at cycle 5 and waits behind thread 0, owed until cycle 33,
       for a feedback of 62 cycles.
     - high
     - As above, class 2 comes ahead of the owed threads and takes a spare
       slot at once.
     - ``dv/unit/sched`` directed case 4 (a fresh spent wake ahead of an
       owed thread)
   * - Shares summing to 64 with every thread busy leave no spare slot, and
       a woken thread of share 0 never dispatches.
     - medium
     - None in the dispatch order, because any slot given to it would be
       owed to another thread. Stated in the Known limits of the interface
       manual, with the wait of a thread whose share is not zero bounded by
       its window.
     - ``make feedback-spent`` (test ``target/feedback-spent-full``, a
       listed miss), ``dv/model/test_model.py`` (spent wakes once the
       spare slots are gone)
   * - A woken thread of share 0 that runs on without a timed operation
       takes every spare slot of each window, and a later spent wake waits
       for the next window.
     - medium
     - A fresh spent wake (class 2) comes ahead of the spent threads that
       run on (class 5), so it takes the first spare slot of the next
       window. The wait up to the window's end is a stated known limit.
     - ``dv/unit/sched`` exact per-cycle prediction,
       ``dv/model/test_model.py`` (spent wakes once the spare slots are
       gone)
   * - Window cycle 0 and the round-robin pointer after reset and after an
       abort are not given, although dispatch cycles show through ``tnow``
       and through lateness.
     - medium
     - Both stated in Scheduling, with the spare count taken from the
       shares in force and the pointer moved by every dispatch.
     - ``dv/unit/sched`` exact per-cycle prediction from reset and from an
       abort in each of its five random seeds
   * - An abort in the last words of a window meets a host weight write
       whose first beat follows the abort, while aborted words could still
       read the weights.
     - medium
     - The abort ends every weight read of its windows in the cycle in
       which it acts, and the manual says so under Weight lock.
     - directed test ``abort_weights``
   * - ``rst_n`` falls in the access cycle of a write beat, and the gated
       memory clock can give the addressed row a short pulse.
     - low
     - The manual states that such a write leaves the addressed word
       undefined and that earlier writes are kept.
     - directed test ``reset_burst``

Fifth review
============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - A flat-top pulse with identity taps ends with word L. A gate keyed to
       the taps stops once they hold zero, while the output register still
       holds word L, so the DAC repeats it. The same follows an abort, and
       after a reset the enable comes from unreset data.
     - high
     - The gate's enable is a counter loaded with the full depth (7) by any
       nonzero own word, any nonzero source word after the crossbar, reset
       and abort, so every gated register holds zero when the clock stops.
     - case ``pd_flat_top``, the predistorter's checker (gate closed only
       with every gated register at zero), ``dv/unit/pd`` (gate drain after
       a one-word pulse)
   * - Eight threads each run ``wait``, ``brr`` and a play at M + 41 + D.
       The eighth play is inserted at M + 25, its release cycle, so it is
       late.
     - medium
     - The shortest delay after M is 42 + D, 47 cycles, and ``make
       feedback`` measures the eight-wake ``wait`` and ``brr`` program.
     - case ``pd_wake_eight`` and ``wake_eight_wait`` at M + 47, ``make
       feedback`` (47 cycles against the target of 48)
   * - Lane 1 is disabled, its source is lane 0, and lane 0 plays. About
       1,500 flops toggle in lane 1's predistorter for a zeroed output.
     - medium
     - A muted or disabled word counts as zero on every input of its lane's
       predistorter, so the counter runs out and the gate stays closed. An
       idle lane is one whose slots are idle and whose sources are off or
       idle.
     - cases ``pd_disabled_small`` and ``pd_victim_off``, in which the
       predistorter's checker asserts the gate enable from the zero-flagged
       words, and ``dv/unit/pd`` (zero-flagged words, closed-gate cycles)
   * - Lane 0 takes a LATE fault at word c while lane 1 cancels it. A mute
       after the sum zeroes lane 0's DAC from c, but its mixer words c to
       c + D - 1 still reach lane 1.
     - low
     - Mute and ``LANE_EN`` act once, at the mixer, and the zeroing after
       the sum is that mute delayed by D, so an aggressor's DAC words and
       its victims' inputs stop at the same word.
     - case ``pd_aggressor_mute``
   * - Lane 0's source 1 moves from lane 1 to lane 2 while both play. The
       first word with the new set needs lane 2's words around it, which
       the crossbar carried from lane 1.
     - low
     - A commit that changes a source's lane or enable clears that source's
       history at the boundary, the crossbar registers every lane's word
       before its selects, and the manual states the boundary.
     - case ``pd_commit_move``, ``dv/unit/pd`` (commits that move sources
       between playing lanes)

Predistorter closure
====================

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - The lane's netlist keeps ``tmg_pd`` as one module with 192 products
       between registers. Its equivalence check ran out of its hour with
       3,303 compare points open, so the lane could not be proved equal to
       its RTL.
     - high
     - The products, sums, rounding and saturation of each output sample sit
       in a module of their own, ``tmg_pd_sample`` (24 products), which
       synthesis keeps whole, so each check holds one sample. History, gate,
       sets and output register stay in ``tmg_pd``.
     - ``make pnr-tmg_lane`` (every kept module proved against its RTL),
       ``dv/unit/pd_sample``, ``dv/unit/pd``, every ``pd_*`` case
   * - A commit's source select ran from the host's commit register through
       the lane to the crossbar's mux and back into the lane's history
       register in one cycle, and a 16-bit compare of the crossbar's
       pre-cursor sample fed the predistorter's gate enable. In the large
       build such a path crosses three unit boundaries and is timed on port
       budgets alone.
     - medium
     - The port takes a ``PD_COMMIT`` write a cycle after it is presented,
       so the host sends the lanes a commit register that is high in the
       handshake cycle. The lane loads the crossbar's capture select from
       it and registers the commit itself, so the boundary is unchanged.
       The gate enable takes the crossbar's registered nonzero flags. The
       pre-cursor sample, from the crossbar's register through its mux to
       the lane's multiplier, has a stated budget in the constraints.
     - predistorter checker (selects and enable from registers), formal
       proofs ``host_pd`` and ``xt``, directed ``lite_full_rate``,
       ``pd_shadow_rate``, ``pd_commit_idle``, ``pd_commit_strobe``,
       ``pd_mute_rate``, ``pd_abort_rate`` and ``reset_access``, cases
       ``pd_commit_wake``, ``pd_commit_steps``, ``pd_commit_ring``,
       ``pd_commit_idle``, ``pd_commit_unmute``, ``pd_commit_enable`` and
       ``pd_mutual_small``, seeds tagged ``rate``, ``make corners-small``
       (pre-cursor slack)
   * - The lane's memory read data left ``tmg_env`` straight from the RAM
       macros, and its swap-pending status was formed from a host input.
       The small build's top missed the 320 ps slew limit at
       ``lane_host_status_o[0]`` (468.3 ps) and ``lane_host_mem_o[116]``
       (338.1 ps).
     - medium
     - Every memory answers the host from registers, a cycle later, and the
       memory port still streams one beat per cycle. The lane reports its
       active bank alone and the host forms the pending bit. Every output of
       the lane and readout lane blocks comes from a register, and the
       blocks' runs limit the load and slew of their outputs so that the
       last cell stands at the pin.
     - ``dv/unit/env``, ``dv/unit/ro``, ``dv/unit/fetch``, directed
       ``mem_rate``, ``mem_read_ahead``, ``abort_access`` and
       ``reset_access``, seeds tagged ``host``, ``make pins-small``
   * - The timebase load strobe left ``tmg_host`` as an OR of its registers
       with the block's ``sync_i`` input, so the path from ``sync_i`` through
       the host into each lane missed setup by 207 ps in the small build's
       layout once the top's ports were timed from its own tree.
     - medium
     - The host sends its arm state and its immediate load as registers,
       and each lane, readout lane and the feedback unit forms the strobe
       from them and ``sync_i`` itself, with unchanged timing.
     - directed ``timebase_load``, cases ``load_*``, ``make pnr-small``

Review of the laid-out design
=============================

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - A ``phase`` on a readout tone frame at T + 2 ahead of an ``acquire``
       at T + 5 in queue order acted on every sample of the window's first
       word (I = 0, Q = -8000 against 2000 and -6000). The tones started
       from the frame state at the acquire's release, which already held
       every operation ahead of it.
     - high
     - An acquire starts its tones from the frame state before the
       operations of its first word, and every on-time frame operation of
       that word reaches the tone at its own sample.
     - cases ``ro_frame_ahead``, ``ro_frame_ahead_sweep``,
       ``ro_frame_behind`` (each also ``_small``), seeds tagged ``frames``,
       ``dv/unit/ro``, model checks
   * - A third frame operation on one readout tone inside one word of a
       window raised ``COLLISION`` and was lost, with the wrong record sent
       to the stream and the threads.
     - high
     - Every on-time frame operation reaches its tone's word by ADC sample,
       so a tone takes any number of changes in a word, and a readout lane
       raises ``COLLISION`` only for an overlapping ``acquire``.
     - cases ``ro_frame_three``, ``ro_frame_three_later``,
       ``ro_frame_many`` (each also ``_small``), seeds tagged ``frames``,
       ``dv/unit/ro``
   * - A thread at share 50 in a two-bundle loop beside seven one-bundle
       loops issued about 9 bundles a window, and a thread alone at 64 in
       such a loop 42, because fetch read rows, spent a read on every
       predicted-taken branch and gave its reads by window level alone.
     - high
     - The scheduler sends its owed flags to fetch on a register, and fetch
       reads owed threads first. A read brings a pair of bundles at either
       alignment, and each read goes on from the pair that the thread's
       previous read brought, so no taken branch costs a read, jumps to
       jumps included.
     - ``dv/unit/fetch`` (share runs of 15 loop configurations a build),
       ``target/share-loops``, ``target/share-loops-small``, cases
       ``share_loop_a``, ``share_loop_b``, ``share_loop_b_small``,
       ``share_loop_jumps``, ``share_loop_jumps_odd``,
       ``share_loop_jumps_beside``
   * - One thread filling its allowance of a lane's queue with two
       identical ``play`` entries at one time failed ``a_watched_count`` of
       the queue checker, although every output matched the model.
     - low
     - A watch starts only on an insert with no identical copy in the queue
       or on the release ports, and the follower of a watched entry counts
       the copies ahead of it.
     - ``dv/unit/tq``, cases ``queue_copies``, ``queue_copies_small``,
       ``queue_copies_rounds``, ``queue_copies_rounds_small``,
       ``queue_copies_between``
   * - The false path from ``rst_n`` left the synchronized reset untimed in
       every block and unit run, where the port carries the synchronizer's
       output to asynchronous clears and clock-gate enables.
     - medium
     - Only the path into the synchronizer is false, in the top. Layout
       times ``rst_n`` of every other run as data, and the corners report
       gives recovery and removal at both corners and fails a run on a
       violation or a missing section.
     - ``make corners-<run>`` in every layout run
   * - The unit runs assumed inputs held for 300 ps and made outputs hold
       for 20 ps, both from the ideal edge, so no run timed hold across a
       unit boundary.
     - medium
     - Every unit run times its ports from one of its own registers, with
       one hold figure on both sides of a port.
     - ``make pnr-<unit>`` of each unit
   * - The crossbar's select outputs into the lanes, and the scheduler's
       grant outputs into the fetch window, kept the default port budgets,
       so their two runs together allowed about 4.9 ns on a 3.125 ns path.
     - high
     - Each such path has split budgets that add up to the cycle, as the
       pre-cursor sample has, and the corners report gives their slack.
     - ``make corners-tmg_xt``, ``make corners-tmg_sched``, ``make
       corners-tmg_fetch``, ``make corners-tmg_lane``
   * - With the mended readout frames, the readout lane's equivalence job of
       ``tmg_frame`` ran out of its hour with 864 compare points open in
       the partial products of the tone multipliers, which sit behind the
       source selects of the tone frame unit.
     - high
     - The readout lane's synthesis keeps ``tmg_frame_mul``, so that each
       multiplier is proved alone and the frame unit's job meets it at its
       pins.
     - ``make pnr-tmg_ro`` (jobs ``tmg_frame`` and ``tmg_frame_mul``)
   * - An abort in the release cycle of a frame operation on a readout tone
       failed the tone frame checker's ``a_base_state``, with every DAC word
       and record right. The assertion looked one cycle on, and its disable
       reads the abort only after the edge that acts on it.
     - low
     - The antecedents that look one cycle on leave the abort cycle out, in
       the tone frame, readout and scheduler checkers.
     - case ``ro_frame_abort_release``, seeds tagged ``frames`` and
       ``tones`` with ``-abort``

Flux lane review
================

The flux lanes are not built, so no test checks these fixes yet. Each fix
is a rule of the plan that the flux lane's design and its tests must meet.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - checked by
   * - Poles committed on an idle flux lane, whose corrector gate is
       closed, are derived only once a play opens the gate. The 60 or more
       products on one multiplier outlast a 60 ns pulse, which is corrected
       with the old set, and the gate can close in mid-derivation.
     - high
     - The derivation and both coefficient sets run on the free clock,
       outside the gate, and a status bit shows a commit pending or a
       derivation running.
     - none, not built
   * - The one-term inverse of a sampled step response s(n) = 1 + A a^n is
       not exact. A double-precision model leaves 286 LSB at full scale for
       a 10-sample term with A = 0.1.
     - medium
     - The sampling convention is stated, with the exact pair
       a' = (a + A) / (1 + A) and c = A / (a + A).
     - none, not built
   * - Computing each term's samples and then its gain product takes six
       stages after the input word, 19 cycles from release against 18, and
       about 570 products of 16 x 16 bits a lane.
     - medium
     - The terms fold into one 8-tap in-word FIR and one state coefficient
       per term and sample, about 108 products in about five stages.
     - none, not built
   * - A pole commit 0.5 us into the tail of a 1 us term (c = 0.1) after a
       2 us flat top at 16,384 clears a state of about 8,590, and the DAC
       word drops by about 860 LSB in one sample.
     - medium
     - A commit keeps every state, and the one look-ahead step across the
       boundary uses a_new^8 a_old^8.
     - none, not built
   * - With truncation alone, a pole of 1 - 2^-20 and 32 fractional state
       bits, a state of 1 LSB takes about 1.5 million words (4.8 ms) to
       reach zero, so a lane in a shot loop never gates.
     - medium
     - Poles above 1 - 2^-20 are refused with SLVERR, and a state below a
       stated threshold under the output's resolution is set to zero while
       the input is zero.
     - none, not built
