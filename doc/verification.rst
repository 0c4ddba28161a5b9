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
counting, the closed-form frame phase, the predistorter's crossbar and its
registers. Line and branch coverage and
mutants measure how much of the RTL the tests check.

Flow
====

=============== ================================================ ====================================
target          runs                                             passes when
=============== ================================================ ====================================
``lint``        Verilator ``-Wall`` and slang ``-Wextra`` on     neither tool reports a warning
                each build alone, on each build with its         that is not waived
                checkers bound under the top-level testbench,
                and on every unit testbench
``test``        the model's own checks, the measured targets,    every test prints ``PASS`` and no
                and every unit testbench, top-level case,        error, or is listed in
                directed top-level test (both builds) and        ``dv/known_failing.txt``
                random seed in the simulator, from a random
                start state
``formal``      every ``dv/formal/*/*.sby``, each task a proof   every proof passes within
                                                                 ``FORMAL_TIMEOUT`` (1,200 s)
``coverage``    the tests of ``make test`` again in Verilator    every run passes or is listed in
                with line, branch and user coverage              ``dv/known_failing.txt``, lines and
                                                                 branches each reach 90%, every
                                                                 cover point hit
``mutants``     the rows of ``dv/mutants/table.csv`` whose unit  every run mutant is killed or waived
                is in ``MUTANT_UNITS``
=============== ================================================ ====================================

``make lint`` runs both tools three ways: on the file list of each build
with ``tmg_top`` as the top, which holds no checker and no testbench, on
``dv/tb/tb.f`` with the parameters of each build, which binds every checker
of ``rtl/tmg_chk.f`` into the design it checks, and on the ``tb.f`` of every
unit testbench with the checkers of its unit. The testbench runs give every
file the testbenches' timescale, since the RTL has none. Waivers are kept
in ``rtl/lint/`` for the RTL and the checkers, in ``dv/lint/`` for the
testbenches, or in ``lint_off`` comments around the lines they cover, each
with its reason beside it. A tool that is missing or stops fails the
target. The formal harnesses of ``dv/formal`` are not linted.

``make formal`` prints one line a proof, with its mode and depth, and
``N passed, N failed``. A bounded proof is named as such with its depth. A
proof that fails, errors or is undecided at the time-out fails the target.

``make coverage`` runs each testbench through ``scripts/cov_sim.sh``, which
builds it in Verilator (``--coverage-line --coverage-user``, no toggle
coverage, compiled at ``-O0``) and starts it from random register
values. The top-level cases, directed tests and random seeds of both builds
reach it through ``dv/run_case.py`` and ``dv/gen/run_seed.py``, which take
the script in place of the simulator. The top-level model is built once per
build and shared by its runs. Every seed of ``dv/tests/random_seeds.txt``
runs, and a run that has not ended after an hour (``COV_TIMEOUT``) fails.
The model's own checks and the measured targets run in ``make test`` only.
The data are merged by ``verilator_coverage`` and
``scripts/coverage.py`` writes the figures per RTL file to
``build/coverage/report.txt``. Every file of ``rtl/tmg_common.f`` is counted
except the package and the bound checkers. Lines left out are listed in
``dv/coverage_exclude.txt``, one range a line with its reason. A cover point
is a ``cover property`` in a bound checker or testbench, and each must be hit
at least once.

The mutant table and ``make mutants`` are described in the Mutants manual
(Table, Drawing and Running).

Unit testbenches
================

Each folder of ``dv/unit`` holds the testbench of one unit, ``tmg_<folder>``,
with its top ``tb`` and a ``tb.f`` that lists the unit's RTL files and bound checkers. A module that
several units share is checked through the checker of each unit that holds
it, as it is bound into that unit. The registered host answer
``tmg_mem_answer`` has the clock gate check of its read data bound to the
module itself, and its ready and error flags are checked at the ports by the
fetch, envelope and readout checkers. The pending-collision buffer
``tmg_frame_collision`` is checked by the checkers of the output and
readout frame units. ``make unit UNIT=<folder>`` runs one
testbench and prints its log.

``SEED`` (default 1) selects the random stimulus of every testbench that
draws one. ``make unit`` passes a ``SEED`` other than 1 to the simulation
as ``+seed=<SEED>``, and ``make coverage`` does the same. Seed 1 goes
without the plusarg, so ``make test`` runs the stimulus below.

=============================== ==============================================
testbench                       stimulus for ``SEED`` n
=============================== ==============================================
``frame``, ``nco``, ``tq``      random stimulus from seed n
``env``, ``mix``                random stimulus from seed n, and from the
                                simulator's own fixed seed for n = 1
``fb``, ``ro``                  random stimulus from a fixed seed of the
                                testbench (7 and 11) plus n - 1
``fetch``, ``sched``            the testbench's fixed seeds (3, 17 and 2024;
                                1, 7, 42, 1,234 and 99,991), each plus n - 1
``pd``, ``pd_sample``           vectors of seeds n to n + 3, written by the
                                folder's ``vectors.py`` before the simulation
``exec``                        directed sequences only, the same for every n
=============================== ==============================================

Random programs
===============

``dv/gen/tmg_gen.py`` writes a random program in the assembler syntax for
either build from a seed, and ``dv/gen/run_seed.py`` runs it. Every thread of
the build takes part. The generator lays the whole program out in absolute
time before it writes any code, so it knows the time of every entry, window,
event and reaction, and it keeps each time where the model decides it
exactly. Every bundle before a thread's first sleep is dispatched by a bound
D, four cycles per bundle of all threads after ``RUN``, because dispatch is
one bundle a cycle and goes to any eligible thread. Every on-time entry of
that part lies at least 48 cycles past D. A reaction to an event is placed
at M + 48 words or later, in a part of the program where no other thread
is busy. The runner refuses a program in which the model gives an on-time
entry less than 6 cycles of margin, or a late one less than 40 cycles of
lateness, and reports it as a generator fault.

The generator counts every entry that it places on a lane as queued for
the rest of the program. It places a group of entries only where the
lane's queue holds them all, with two entries reserved for each thread and
the entries of every thread in the group counted together against the
shared part, so a group that mixes two threads never relies on room that
one of them alone would leave. No n consecutive words of a lane (n up to
16) hold more than 2n + 4 entries. The frame operations of a window in seeds
tagged ``tones`` may fill such words to 2(n + 3), the most that the queue
releases on time.

A program holds the following.

* Shares drawn at random for every thread, summing to at most 64 (to exactly
  64 in half of the programs), some of them zero, and wake masks. A thread
  that waits has exactly the sources it waits for in its mask. Every other
  thread may have random sources, whose events it only counts, so a busy
  tone can drive it to ``EVENT_OVERFLOW``.
* Three to five envelopes on every lane, with interpolation 1 to 16 (one at
  16 and one at 1), random shapes and lengths.
* Player blocks on random enabled lanes, frames, sample offsets and
  amplitudes: a single pulse, an overlapping pair on one lane (same or
  another frame), ``freq``, ``phase`` and ``vz`` inside a pulse, entries of
  two threads at one time on one lane, amplitudes, offsets and ``vz`` steps
  from registers, ALU operations packed with a play, register compares that
  skip a play, and counted loops of plays with a register amplitude.
* Deliberately late entries (plays and ``vz``) whose lane is then cleared by
  the host or left muted, and deliberate collisions (a third pulse, or a
  pulse too soon after another on its slot), cleared or not.
* One reader thread per readout lane that sets the eight tone frames and
  issues two to five windows on random contiguous tone ranges (the
  assembler takes no tone list in ``acquire``), some back to back, plus
  a dropped acquire inside a window and now and then a late one. It then
  runs a chain of result branches, each followed by a play at M + 48 to 64
  words on either path.
* Waiter threads on a timer, a trigger input or one tone, with a play after
  each wake and sometimes a last ``wait`` that nothing ends.
* ADC shots with random states before every window, and random
  discriminator signs and result shifts.
* Now and then other shapes at the same rows of bank 0 and a ``BANK_SEL``
  write at a random cycle, so that the pulses after the swap play them. A
  seed cut by an abort has no swap in its first program, so the second one
  knows which bank is active.
* In seeds tagged ``load``, one to three timebase loads in mid-run, by
  ``LOAD_NOW`` or by ``ARM_SYNC`` and a ``sync_i`` pulse, that move the
  timebase 4 to 300 words forwards or backwards while entries are queued
  and pulses play. The player blocks are planned in the count of the
  timebase, and the writes, trigger pulses and ADC shots are moved to the
  cycles in which that count comes round after the loads. After a load the
  host now and then clears every ``LATE`` bit.
* In seeds tagged ``host``, four to eight groups of memory port bursts of
  one to four beats while lanes play and windows integrate. A waveform
  group writes rows of the inactive bank that no envelope uses and reads
  them back, or writes and reads the active bank, which must refuse both. A
  weight group writes rows 128 and up, which no window reads, and reads them
  back outside every lock, or writes such a row before a window, writes it
  again and reads it under the window's lock (both refused) and reads it
  after the lock, when it must still hold the first data. The tag turns off
  the bank swap, so the active bank stays as loaded, except on the lane of
  the ``BANK_SEL`` write below.
* Seeds tagged ``host`` also use the instruction memory. Before ``RUN`` the
  host loads the top 32 bundles with random data, and one 16-beat burst
  starts 1 to 10 cycles before the ``RUN`` handshake, so that its beats
  straddle it: a write of the top 16 bundles, or a read of the first 16
  bundles of the program. The top bundles lie outside the program, so the
  beats that the write takes are checked by the read-back below and never
  run. One to three bursts of 1 to 16 beats then write or read the first
  32 bundles while a thread surely waits for an event. Each of their beats
  must be refused, a read beat with zero data, and the program must play
  as if they had not been made. In a program cut by an
  abort, a 16-beat burst straddles the abort handshake (a write of the top
  16 bundles or a read of the program), and a read of the top bundles
  follows 30 cycles after the handshake.
* With ``host``, four programs in five that load bank 1 write ``BANK_SEL``
  in mid-run to move one lane to bank 0. Rows of bank 0 that no envelope
  uses are loaded 70 cycles earlier, and a 16-beat write or read of those
  rows starts 2 to 10 cycles before the write's handshake, so that its later
  beats meet the pending bank. Other shapes at the envelope rows of bank 0
  play after the swap. The lane's other waveform bursts start at least 120
  cycles before the write. A seed cut by an abort has no such write in its
  first program.
* After each program that no reset cuts, the testbench puts every lane back
  on the bank it was loaded with, reads the instruction bundles and the
  waveform rows of these bursts back, writes ``CTRL.ABORT`` and reads them
  again. In the first pass the instruction beats must be refused where a
  thread sleeps for good at the end of the program, and be done where every
  thread has halted. The second pass must be done. Both must return the data
  of every beat that was taken and none of the refused ones.

Two more tags add error cases, each with the knobs of its profile (as in
``large-200-overflow``).

* ``overflow`` gives every readout lane 12 to 16 windows, most of them on
  all eight tones, and holds ``m_axis_tready`` low for a stall long enough
  to fill the result FIFO. A stall starts when the FIFO is empty, holds
  back 70 to 110 records, and ends where the FIFO can drain before the next
  result. The host clears ``RESULT_OVERFLOW`` after about half of the
  stalls.
  A reader issues any window beyond the seventh on a tone after its player
  blocks, because an eighth outstanding ``acquire`` holds the thread until a
  result comes back.
* ``illegal`` places an illegal bundle at a random point of most player and
  waiter threads, of every kind that the interface manual lists for the
  build (bad control or timed opcode, ``wide`` without ``frame`` and the
  reverse, a lane, frame, tone mask or length out of range, a branch target
  or ``brr`` lane outside the small build, a timed operation in a ``wait``
  or ``brr`` bundle). Where the illegal bundle would otherwise be legal, its
  timed operation is a play on an enabled lane far enough ahead to sound if
  it leaked. Some threads also hold an illegal bundle on the path of a
  ``beq r0 r0`` that is predicted not taken and taken, which the flush must
  discard without a fault. A third of the ``play``, ``freq``, ``phase``,
  ``vz`` and ``acquire`` bundles carry random reserved bits (bundle bits
  [113:112] and the payload bits that their operation does not list), which
  must be ignored.

The ``pd`` tag (as in ``large-601-pd``) sets the knob ``pd``, with which a
program uses the predistorter. Before the run the host writes every lane's
own taps (a main tap h4 of 0.6 to 1.1 and up to six other taps within
±0.15), enables each of the two sources with probability ``pd_source`` on
another lane of the build with four taps within ±0.4, gives each enabled
lane a gain of 1.95 at h4 with probability ``pd_clip`` and then sets
``IRQ_EN`` bit 4 too, and commits every lane. One to three commits
(``pd_commits``) then fall in the middle of a pulse of an enabled lane, so
that the pulse plays its first words under the old set and the rest under
the new one. Each rewrites the lane's own taps, or with probability
``pd_move`` moves an enabled source to a third lane, or else rewrites a
source's taps, and its writes stand at least 12 cycles from every other
register write. Every word is compared with the model. With ``pd`` at 0 a
program is the same as without the knob, because these writes are drawn
from a random stream of their own. When a program uses the predistorter,
the testbench also reads
lane 0's ``PD_TAP`` at 0x408 as the first access after a reset cut and
expects the identity (0x0000_4000), and after an abort cut it writes the
identity into every lane, commits it and clears ``PD_CLIP``, since the
abort keeps both sets and the bits.

The ``rate`` tag (as in ``large-700-rate``) sets ``pd`` and ``rate``,
raises ``collision`` to 0.3 and ``collision_clear`` to 0.9, and adds
register writes at the port's rate, one every second cycle. Each burst
writes shadow registers of one lane back to back (own taps, the main pair
near one, or a source's taps) and commits the lane in the next cycle that
the port takes. Two to four bursts (``rate_bursts``) put the commit in the
middle of a long pulse of the lane, write one to three shadow registers
more from the second cycle after its handshake on, and commit again right
after them or 2 or 6 cycles later, so the first set shows only until the
second. With probability ``rate_mute`` a burst commits the lane of a
collision so that the commit acts 2 cycles before, in or 2 cycles after
the cycle in which the collision's mute acts, and another drops a lane
from ``LANE_EN`` in the middle of its pulse 2 cycles before or after the
lane's commit and enables it again 2 to 6 cycles after the later of the
two. With probability
``rate_clear`` a burst commits a lane 2 cycles before or after a
``LANE_FAULT`` write that clears its fault. Every burst keeps 12 cycles
from every other write. In a seed cut by an abort the runner adds shadow
writes of two lanes from 12 cycles before the abort's handshake, a commit
of the first lane 2 cycles before the handshake, one of the second lane 2
cycles after it, and a shadow write and a commit of the first lane 4 and 6
cycles after it. Their first words fall in the span that the abort leaves
free or later, so they are checked through their write responses and the
cycles of their handshakes. With ``rate`` at 0 a program is the same as
without the knob, because these writes are drawn from a random stream of
their own.

The ``frames`` tag (as in ``large-800-frames``) sets ``tone_ops`` to 0.9,
``windows`` to 2 to 4 and ``late_acquire`` to 0. For most windows the reader
then issues one to three groups of frame operations on the window's tones:
one just before the window, one to three in its first word (the first at
the acquire's own sample half the time, so that queue order decides), one
in a later word, three to six of one tone in one word, one or two each for
up to four tones in one word, or two to four on the window's last word or
the word after it. Each operation is a ``frame``, ``freq``, ``phase`` or
``vz`` with random values, placed just before or just after the window's
``acquire`` in the reader's program. A group is dropped when the reader's
queue room or the release rate would not hold it, and tones that no window
takes are not set up, to leave the reader room. With ``tone_ops`` at 0 a
program is the same as without the knob, because these operations are
drawn from a random stream of their own.

The ``tones`` tag (as in ``large-3131-tones``) sets the knobs of ``frames``
with ``windows`` at 1 to 3 and adds four of its own. With ``tone_threads``
at 0.4 an operation of a group is issued by a thread drawn at random in
place of the reader, at the end of that thread's program so far. With
``tone_crowd`` at 0.6 a window also takes a crowd of changes of one of its
tones in one word: two to four at one sample from threads drawn at random,
which fall on either side of the reader in queue order, and one to four at
other samples of that word from the reader or another thread. In seven
crowds of ten the word is the window's first and the sample is the
acquire's own. A crowd that the queue would not hold loses operations,
down to two. ``burst_extra`` at 2 lets these operations fill n words of
the lane to 2(n + 3) entries, eight in one word. With ``chain`` at 0.7 a
readout lane takes a chain of 17 to 20 windows back to back, 16 to 60
words after its last window, each on one or two tones and issued by a
thread drawn at random. The first 17 windows are one word long and the rest
one to four words. Because an ``acquire`` leaves the queue 16 cycles before
its first word, the chain reaches the 17 windows that a readout lane holds
open or accepted at once. No thread issues more than six acquires on one
tone, to stay clear of the seventh outstanding one, and a reader branches
on no window that another thread issued.

The ``loops`` tag (as in ``large-3208-loops``) puts a counted loop of plays
into every player thread (``loop`` at 1), and with ``loop_branches`` at 0.9
adds two to four of the following to each pass, each falling through to
the next: a ``jmp`` over a bundle, a ``jmp`` to a ``jmp`` that jumps back
to a third ``jmp``, a forward ``beq r0 r0`` that is always taken against
its prediction, and a branch to itself that is never taken. The bundles
that a jump skips and those behind a mispredicted branch are illegal, so a
thread that runs one faults and the comparison with the model fails. The
dispatch bound D allows for every pass of the loop, with the fetch that
each taken branch needs and the flush of each misprediction.

The ``overflow`` and ``illegal`` tags write ``IRQ_EN`` with random groups
in most programs, and ``irq_o`` is compared at the end of the run. A program in which no group
other than the predistorter clip is enabled also has ``irq_o`` compared in
every cycle (see Predistorter in the model).

The model takes the ``TREADY`` pattern of an ``overflow`` program as an
input (``stream ready`` and ``stall`` lines of the program) and runs the
FIFO and the stream cycle by cycle (``dv/model/stream.py``). It reads the
manual's 64 records as the FIFO alone, with the offered record held outside
them in the stream's output register, which an abort keeps, so 65 records
wait in a stall. An abort empties the FIFO and discards the records
finished after it, and the model follows both. The manual leaves open in
which cycle a record enters the FIFO and in which cycle the head moves to
the stream, so the model computes the outcome for five choices of both,
and the runner refuses a program on which they disagree as a generator
fault. Every delivered record is compared, and so are ``RESULT_LEVEL``,
``RESULT_DROPS`` and ``MISC_FAULT.RESULT_OVERFLOW``, both near the end of
each stall (read at a given cycle while the full FIFO waits) and after the
drain, and ``irq_o`` after the drain. A result branch whose record was
dropped by the full FIFO or discarded by an abort is checked by its reaction
alone.

.. list-table:: Generator knobs (``--knob NAME=VALUE``)
   :header-rows: 1
   :widths: 28 14 58

   * - knob
     - default
     - meaning
   * - ``saturated_shares``
     - 0.5
     - probability that the shares sum to exactly 64
   * - ``zero_share``
     - 0.15
     - probability per thread of share 0
   * - ``lane_disabled``
     - 0.15
     - probability that one output lane is left out of ``LANE_EN``
   * - ``blocks_per_thread``
     - 2 to 5
     - player blocks per thread
   * - ``pair``, ``equal_time``, ``retune``
     - 0.3, 0.15, 0.5
     - probability per block of an overlapping pair, an entry of a second
       thread at the same time, and frame operations inside the pulse
   * - ``register_operand``, ``packed_bundle``, ``compare_branch``
     - 0.2, 0.3, 0.2
     - probability per block of a register operand, an ALU operation in the
       play's bundle, and a compare that skips a play
   * - ``loop``
     - 0.3 (1 with ``loops``)
     - probability per player thread of a counted loop of plays
   * - ``late``, ``late_clear``
     - 0.2, 0.8
     - probability per thread of a late entry, and that the host clears it
   * - ``collision``, ``collision_clear``
     - 0.12, 0.7
     - probability per block of a collision, and that the host clears it
   * - ``windows``
     - 2 to 5
     - accepted windows per readout lane
   * - ``adjacent``, ``overlap``, ``nowake``, ``late_acquire``
     - 0.35, 0.3, 0.3, 0.1
     - probability of a back-to-back window, a dropped acquire inside a
       window (per lane), the no-wake bit, and a late acquire
   * - ``brr``
     - 0.8
     - probability per window of a result branch on one of its tones
   * - ``timer_waiter``, ``trigger_waiter``, ``result_waiter``
     - 0.7, 0.6, 0.6
     - probability of a waiter of each kind
   * - ``extra_wake``, ``overflow``
     - 0.5, 0.3
     - probability that a thread that never waits gets random wake sources,
       and that one such thread takes every result and trigger source
   * - ``bank_swap``
     - 0.25
     - probability of a mid-run swap to bank 0
   * - ``envelopes``, ``interp``, ``span_words``
     - 3 to 5, 1 to 16, 500 to 900
     - envelopes, their interpolation range, and the span of the player
       blocks in words
   * - ``loads``
     - 0 (1 to 3 with ``load``)
     - timebase loads per program
   * - ``load_sync``, ``load_back``, ``load_clear``
     - 0.5, 0.5, 0.7
     - probability per load of a load on ``sync_i``, of a backward load, and
       of a host write that clears ``LATE`` after it
   * - ``load_words``
     - 4 to 300
     - words that a load moves the timebase
   * - ``load_sounding``
     - 0 (0.5 with ``load``)
     - probability per load of a forward load placed to make an entry late
       on a lane that sounds in the words computed before it
   * - ``host_bursts``, ``host_refused``
     - 0 (4 to 8 with ``host``), 0.4 (0.5 with ``host``)
     - groups of host memory bursts per program, and probability per group
       of one that the active bank or a weight lock refuses
   * - ``host_imem``, ``host_imem_bursts``
     - 0 (1 with ``host``), 1 to 3
     - probability of instruction memory bursts across ``RUN`` and in
       mid-run, and the mid-run bursts wanted
   * - ``host_bank_sel``
     - 0 (0.8 with ``host``)
     - probability of a ``BANK_SEL`` write while a waveform burst to its
       lane is open
   * - ``stream_stall``, ``stalls``, ``stall_records``
     - 0 (1 with ``overflow``), 1 to 2, 70 to 110
     - probability of a ``TREADY`` pattern with stalls, the stalls wanted,
       and the records that one stall holds back
   * - ``overflow_clear``
     - 0.5
     - probability per stall that the host clears ``RESULT_OVERFLOW`` after it
   * - ``all_tones``
     - 0 (0.8 with ``overflow``)
     - probability that a window takes all eight tones
   * - ``irq_enable``
     - 0 (0.7 with ``overflow`` or ``illegal``)
     - probability that ``IRQ_EN`` is written with random groups
   * - ``illegal``, ``illegal_shadow``
     - 0, 0 (0.6, 0.4 with ``illegal``)
     - probability per player or waiter thread of an illegal bundle, and of
       one on a mispredicted path
   * - ``reserved_bits``
     - 0 (0.3 with ``illegal``)
     - probability per timed operation of random reserved bits
   * - ``rate``, ``rate_bursts``
     - 0 (1 with ``rate``), 2 to 4
     - probability of register writes at the port's rate, and the bursts
       with shadow writes on both sides of a commit
   * - ``rate_mute``, ``rate_clear``
     - 0.8, 0.8
     - probability of commits next to a collision's mute and next to a
       ``LANE_EN`` drop, and of one next to a fault clear
   * - ``tone_ops``, ``tone_groups``
     - 0 (0.9 with ``frames`` or ``tones``), 1 to 3
     - probability per window of frame operations of its reader on its
       tones, and the groups of them wanted
   * - ``tone_threads``, ``tone_crowd``
     - 0, 0 (0.4, 0.6 with ``tones``)
     - probability per operation that another thread issues it, and per
       window of a crowd of changes of one tone in one word
   * - ``burst_extra``
     - 0 (2 with ``tones``)
     - entries a word that the frame operations of a window may add on a
       readout lane to the generator's own limit of 2n + 4
   * - ``chain``, ``chain_windows``
     - 0 (0.7 with ``tones``), 17 to 20
     - probability per readout lane of a chain of back-to-back windows from
       several threads, and the windows in it
   * - ``loop_branches``
     - 0 (0.9 with ``loops``)
     - probability per counted loop of taken branches in every pass

A load is placed where the model decides every outcome exactly. Its span of
the count, from 40 cycles before the load to 40 cycles past the words that
it skips or repeats, holds no readout window, result, timer, trigger or host
write, so no window is dropped by a load, no thread dispatches near it, and
no event time is skipped. Programs never use ``tnow``.

A load drawn at random that makes a queued entry late does so only on lanes
that are silent in the words computed before it. With probability
``load_sounding`` a forward load is placed on purpose where such a lane
sounds. It acts in a cycle L in which a lane plays a pulse released before
L, and it moves the timebase past the word of a later entry of that lane by
at least 3 cycles of slack. That entry leaves the queue late in cycle L, and
the model mutes the lane from the mixer word of cycle L + 2, which is on
``dac_data_o`` in cycle L + 7, as the interface manual gives for every late
entry (Mute, faults and unmute). The ``load``
tag also sets ``windows`` to 1 to 3, ``span_words`` to 700 to 1,200, the
three waiter probabilities to 0.4, 0.4 and 0.3, which leaves room for the
loads, and ``load_sounding`` to 0.5. With ``load_sounding`` at 0 a program
is the same as without the knob, because the placed loads draw from a
random stream of their own.

The model judges each beat of a host burst in its access cycle, from its
own weight locks (from the release of an on-time ``acquire`` to 11 cycles
after its last ADC word, the release cycle and the eight after it for a
refused one, and the spans of the manual for windows that a load cuts or
drops), its active and requested bank of every lane, and the cycles in
which the sequencer runs. The manual does not fix when the memory port
raises its ready outputs, so the testbench records the case cycle of every
address, W and R handshake, and the runner judges the beats after the
simulation. A write beat accesses the memory in the cycle after its W
handshake. Read beats access it in burst order from the second cycle after
the AR handshake, one a cycle, skipping the cycles that write beats use,
and beat k (k of 4 or more) accesses it no earlier than the cycle after the
R handshake of beat k - 4. Since the memories answer from registers, a read
beat is offered from the third cycle after its access, or from the cycle
after the R handshake of the beat before it if that is later. The
testbench holds ``RREADY`` high in every case and seed, so four beats never
wait, and the runner checks that every R handshake falls exactly in the
cycle in which its beat is first offered, which is the fifth cycle after
the AR handshake for the first beat. ``test_read_beats_wait_for_their_r_handshake``,
``test_read_beats_offered_third_cycle_after_access`` and
``test_read_handshake_before_offer_is_a_violation`` check the access and
offer cycles with ``RREADY`` stalled and held high, with write beats in
between, and an R handshake before the offer or, with ``RREADY`` held
high, after it.

The seeds tagged ``host`` are the tests that check the cycle of every R
handshake. The directed tests ``mem_rate``, ``mem_mixed``,
``mem_read_ahead`` and ``imem_edges`` check rates, data and refusals but
not the cycle of a beat.

Before the simulation the model takes every beat as accessing the memory
within 10 + 2n cycles of the cycle in which the testbench puts the address
out (n beats), and 4 cycles either side. A burst whose outcome changes in
that span is an edge burst, and the cover points of the edges count only
such bursts. A burst that reads memory whose content the case does not set
is undecided, which the runner reports as a generator fault.

The sequencer runs from the cycle after ``CTRL.RUN`` acts until the first
cycle in which no thread is running, waiting or woken, and after an abort
until the second cycle after its handshake. The model knows when a thread
halts only from below, by its dispatch bound and by the last event or
result that it waits for. The end of a run that no abort ends is therefore
open to it, unless a thread sleeps for good, and an instruction beat in
that span is undecided. The generator ends the mid-run instruction bursts
60 cycles before the last event that a thread surely waits for, and the
runner adds the abort bursts only where the model has a thread running 24
cycles after the abort. The read-back after a program whose threads are
still running at its end without sleeping is not judged in its first
pass. The generator starts each burst that a lock must not refuse at
least 32 cycles before the lock or 16 cycles after it, a refused one from
8 cycles after the lock begins to 28 cycles before it ends, every burst 32
cycles from every other, and 48 cycles from the span of a load. A cut by
an abort also keeps 64 cycles after the start of every burst. A write that
changes a word that a pulse or window of the program reads stops the
model with an error, because its memories do not change over time. The runner
compares the write response of every burst and the response and data of
every read beat.

A seed is named ``<build>-<number>``, followed by tags that set knobs
(``-load``, ``-host``, ``-overflow``, ``-illegal``, ``-pd``, ``-rate``,
``-frames``, ``-tones``, ``-loops``, or several of them) and then by
``-reset`` or ``-abort``. A
program without tags is the same as without the tags, because what each
tag adds is drawn from a random stream of its own. A
seed named with ``-reset`` or ``-abort`` runs two programs. The first is
cut by ``rst_n`` or by a ``CTRL.ABORT`` write at a random cycle in which
the model has some lane playing, and the second starts on the block as the
cut left it. The runner writes the stimulus of a program cut by an abort
from its cut case, so the testbench drives the writes that the model takes,
the abort among them. After an abort the testbench clears
the shares and fault bits and the second program loads the other waveform
bank, since the banks and registers are kept. The testbench loads a
waveform bank that is active when loading starts (bank 0 after reset) only
after the program's ``BANK_SEL`` write has moved its lane to the other bank
and no swap is pending, as software must. The result stream sees random
``TREADY`` backpressure (ready three cycles in four), drawn by the testbench
or, in an ``overflow`` program, from the program's pattern, and the
simulator starts from the state drawn from the seed's number.

An uncut program is compared word for word with the model (every DAC word,
result record, result branch, fault register and thread state).

A program cut by an abort is compared in full as well. The model takes the
abort write in the cycle of its handshake H and acts from H + 1. No bundle
dispatches and no entry leaves a queue from then on, and no window, timer
or trigger gives a result or an event. The DAC words up to H must match.
The words of H + 1 to H + 15 are not compared, because the manual only
bounds the cycle by which the lanes fall silent, and every word from
H + 16 to the end of the program must be zero. The records must be exactly
those that the model finishes before the abort, less those that the abort
discards from the FIFO of a stalled stream, the fault registers must
hold the faults raised before it, and every thread must read IDLE. The
model lists for every fault, lost event and record the cycles in which the
design can raise or write it. The drawn cut is kept when no such span comes
within 8 cycles of it (64 cycles after a record, so that the stream
drains), and is otherwise moved to the nearest clear cycle in which a lane
plays. ``run_seed.py --cut CYCLE`` takes a given cycle instead.

A program cut by a reset is compared up to the cut. Its DAC words before
the cut must match, its records must be a prefix of the expected ones that
holds every record finished 64 cycles before the cut, every thread must
read IDLE after the reset and every fault register zero, and the host
bursts that start 64 cycles or more before the cut must match. Every lane
must output zero from the sixteenth cycle after the cut until the next
program starts. A program cut by a reset has no stall, because the records
that the reset empties from the FIFO would fail the prefix check.

The seeds run by ``make test`` are listed in ``dv/tests/random_seeds.txt``
and are only ever added to. ``make build/test/random/<seed>.result`` runs
one, and ``python3 dv/gen/run_seed.py <seed>`` runs one outside make, with
its programs, model output and simulator log in ``build/random/<seed>``.

Features and rules
==================

Each row names the tests or proofs that check the rule. Every test named
runs in ``make test`` and every proof in ``make formal``, and a test that
is known to fail is listed with its reason in ``dv/known_failing.txt``. The
measured targets are given under Results.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - feature or rule
     - checked by
   * - Reset: every ready and valid output low in reset, an access in the
       first cycle after it
     - top ``reset_mid`` (directed), ``dv/unit/fb``
   * - Reset in the middle of a write burst to a waveform bank, the weights
       and the stopped instruction memory, with every row read back from the
       first cycle after it, except the one beat whose access cycle the
       reset cuts
     - top ``reset_burst`` (directed, both builds)
   * - Reset while both slots of a lane play, entries wait in the queues and
       a window integrates, then an access on each port in the first cycle
       after it, silent lanes, and a program that plays and acquires on
       frames in their reset state, whose pulse pair is compared with the
       words of the output formulas
     - top case ``reset_busy``, top ``reset_playing`` (directed, both
       builds)
   * - Timebase advance, ``LOAD_NOW`` and ``ARM_SYNC`` loads
     - top ``timebase_load`` (directed, both builds)
   * - ``sync_i`` in the cycle in which ``ARM_SYNC`` or ``DISARM`` acts,
       both bits in one write, and a ``TB_LOAD`` write while armed or in
       the cycle of the load
     - top ``tb_requests`` (directed, both builds), top cases
       ``sync_arm_acts``, ``sync_arm_disarm``, ``sync_disarm_acts`` and
       ``sync_load_write``, the model's checks ``test_sync_*`` and
       ``test_load_now_with_arm_and_sync``
   * - Entries, pulses, windows and timers across a timebase load and the
       2^48 wrap
     - top cases ``wrap``, ``wrap_queue``, ``wrap_pulse``, ``wrap_window``,
       ``load_jumps``, ``load_window``, random seeds tagged ``load``
   * - A ``sync_i`` load while the lanes are idle, with plays queued before
       it at the first on-time word after it (cycle L + 13) and a timer wake
       in the new count
     - top case ``load_idle``
   * - Register map, SLVERR and DECERR rules
     - top ``axi_decerr``, ``axi_slverr``, ``share_sum`` (directed, both
       builds)
   * - Register port at its full rate: a write and a read every second
       cycle over every RW register, read-back from the cycle after the
       write, a read in the cycle of a write
     - top ``lite_full_rate`` (directed, both builds), random seeds tagged
       ``rate``
   * - ``PD_COMMIT`` taken one cycle after it is first presented at an idle
       port, with no cycle lost after another write, and after a reset
     - top ``pd_commit_idle`` and ``reset_access`` (directed, both builds)
   * - Accesses on both ports in the first cycles after an abort and after
       ``rst_n``, at rest and in mid-traffic
     - top ``abort_access`` and ``reset_access`` (directed, both builds)
   * - Memory port refusals (instruction memory while running, active or
       pending bank, weights during a window)
     - top ``busy_refusals``, ``imem_edges`` and ``mem_read_ahead``
       (directed), ``dv/unit/fetch``, ``dv/unit/env``, ``dv/unit/ro``,
       random seeds tagged ``host`` (active and pending bank, instruction
       memory across ``RUN``, in mid-run and across an abort, weight lock)
   * - Bundle decoding, ALU, time operations, branches and illegal bundles
     - ``dv/unit/exec``
   * - Execution past the last bundle goes on at bundle 0
     - top case ``imem_wrap`` (small build), the model's check
       ``test_run_past_last_bundle``
   * - Instruction memory that the case never loads has no content that
       the manual gives, so a thread that reaches it stops the model with
       an error
     - the model's check ``test_unloaded_bundle_stops_model``
   * - Static prediction, redirect and flush of the mispredicting thread only
     - ``dv/unit/exec``, ``dv/unit/sched``, ``dv/unit/fetch``, top
       ``loop_share`` (directed, both builds)
   * - Instruction window refill by level and share
     - ``dv/unit/fetch``
   * - Counted loops in every player thread with jumps, a jump to a jump,
       an always taken forward branch and a never taken branch to itself in
       every pass, with illegal bundles on the paths that must not run
     - random seeds tagged ``loops``
   * - Share of threads in loops of two to four bundles from even and odd
       bundles, at 50 and 64 slots beside busy loops or halted threads, and
       of a mix of loops with shares summing to 64
     - ``make share`` (tests ``target/share-loops`` and
       ``target/share-loops-small``), top cases ``share_loop_a``,
       ``share_loop_b``, ``share_loop_b_small``, ``share_loop_jumps``,
       ``share_loop_jumps_odd`` and ``share_loop_jumps_beside`` (see Share
       of threads in loops)
   * - Share classes, round robin and the share of every thread in every
       window
     - ``dv/unit/sched``, proofs ``sched@prove2``, ``sched@prove3``,
       ``sched@bmc``
   * - Woken threads with c = s in classes 2 and 5, within the spare
       slots and uncharged, after the owed threads unless fresh, with eight
       spent wakes playing at M + 48 words
     - the model's checks ``test_spent_wake_after_owed`` and
       ``test_fresh_spent_wake_in_spare_slots``, top case ``wake_spent``,
       ``make feedback-spent``
   * - Pending-event counts, saturation at 15 and ``EVENT_OVERFLOW``, no
       event lost while its thread runs
     - ``dv/unit/sched``, proofs ``sched@*``
   * - ``wait`` and ``brr`` resolution, outstanding acquisitions per thread
       and tone
     - ``dv/unit/sched``, top case ``chain``
   * - Woken thread issues within 4 cycles, eight simultaneous wakes
     - ``dv/unit/sched``, ``make share`` (test ``target/share``)
   * - Lane queue credits, two entries reserved per thread
     - ``dv/unit/sched`` (directed case 5 holds every shared entry of a
       lane), top case ``queue_reserve``
   * - One output lane's queue filled by eight threads to 8, 16, 24 and 32
       entries, each step inserting ahead of the head and behind the tail,
       then drained, and used again after some 640 idle cycles
     - top case ``queue_fill``
   * - Queue order by time, thread and insertion, nothing early or twice,
       every late entry flagged, two releases per cycle, the 2(n + 3) burst
       rule, all of them across timebase loads and the wrap
     - ``dv/unit/tq``, proofs ``tq@prove``, ``tq@far``, ``tq@prove6``
       (unbounded) and ``tq@bmc`` (bounded, depth 14)
   * - Identical queue entries (one time, thread and payload): a thread
       that fills its whole allowance of a lane's queue with a frame, pairs
       of phase operations and one of two equal plays, whose second waits
       for room and is inserted beside its copy when the frame leaves, the
       same fill twelve times without a reset, a phase operation between
       copies of another, and copies in random traffic
     - top cases ``queue_copies``, ``queue_copies_small``,
       ``queue_copies_rounds``, ``queue_copies_rounds_small`` and
       ``queue_copies_between``, ``dv/unit/tq`` with ``tmg_tq_chk``
       (``a_watched_count``, ``a_follower_behind``)
   * - Queue clock gates: every load of an entry group, and of the release
       register for group 0, in a cycle with the group's enable high, a
       group with its enable low unchanged in the next cycle, the valid bits
       and release port cleared by reset with the gates closed
     - ``tmg_tq_chk`` (``a_gate_write``, ``a_gate_hold``,
       ``a_reset_clear``) in ``dv/unit/tq`` and in every top-level test,
       proofs
       ``tq@*`` with two entries a group, and these directed sequences of
       ``dv/unit/tq``:

       * an insert into an empty queue released at once, on time and late
       * inserts with exactly 8, 16 and 24 entries held, sorting to the
         tail and to the head
       * one or two heads leaving in the cycle in which an insert lands in
         the first place of each group
       * a reset between two clock edges with entries in all four groups
         and a pair on the release port, and an insert due at once in the
         first cycle after it
       * an abort with entries in all four groups, an insert in the abort
         cycle and one in the next cycle
   * - Frame state, closed-form phase, ``freq``, ``phase`` and ``vz``
     - ``dv/unit/frame``, proofs ``frame@prove``, ``frame@bmc``
   * - Slot choice, retunes and the three collision rules
     - ``dv/unit/frame``
   * - Clock gates of the frame unit: every write of a bank falls in a cycle
       with its gate open, no bank changes while its gate is closed, the
       frame state, phase state and word registers clear in reset behind
       their gates, and a slot or window that is not used counts no changes
     - bound checkers of ``tmg_frame`` and its modules, one ``tmg_gate_chk``
       a gate, in ``dv/unit/frame``; proofs ``frame@prove`` and
       ``frame@bmc`` for the multiplier's gate
   * - Abort with every frame gate open but the readout lane's second front
       multiplier (changes pending, a pulse and a window running, the four
       tone stages full, a drop entering the FIFO, entries on the release
       port in the abort cycle), reset with changes pending and a pulse and
       a window running and an entry in the first cycle after it, and a
       timebase load with the slot and window data gates closed followed by
       a play and an acquire in the next cycle
     - ``dv/unit/frame``
   * - Envelope interpolation, amplitude, bank swap at an idle word, the
       slot clock gates through an abort, a reset with a host access in the
       first cycle after it, and a timebase load on an idle lane followed by
       pulses from the earliest word
     - ``dv/unit/env``
   * - NCO table, Taylor correction and quadrants
     - ``dv/unit/nco``
   * - Lane output sum, saturation and mute
     - top cases ``chain``, ``example``, ``purity``
   * - Readout demodulation, integration, discriminator, window collisions,
       an abort and a reset with every clock gate of the lane open and a
       weight access in the first cycle after each, and a timebase load on
       an idle lane followed by an ``acquire`` inserted in the next cycle
     - ``dv/unit/ro``
   * - Result routing, records, FIFO overflow, stream held until ready,
       timers and triggers
     - ``dv/unit/fb``, random seeds ``*-overflow``
   * - A timer fires no earlier than three cycles after its arm, and a new
       arm drops only a time that has not fired by then, checked at the top
       only as far as the model's dispatch bound goes (see Timer and
       timebase requests)
     - the model's checks ``test_timer_fires_three_cycles_after_arm`` and
       ``test_timer_replaced_before_it_fires``, top case
       ``timer_first_fire``
   * - Illegal bundles fault their thread and have no effect, and one on a
       mispredicted path is discarded
     - ``dv/unit/exec``, random seeds ``*-illegal``
   * - Abort: threads, queues and windows restart, offered record kept
     - top ``abort_mid``, ``stream_abort`` (directed), ``dv/unit/tq``,
       ``dv/unit/ro``, ``dv/unit/fb``, random seeds cut by an abort
   * - Abort while both slots of a lane play, frame operations wait in the
       queues and a window is open, then a play and an acquire at the first
       on-time words of the program that follows, on frames in their reset
       state
     - top case ``abort_busy``
   * - Weight lock ended by an abort in the last words of a window, with
       the first beat of a weight burst from three cycles before the abort
       handshake to three after it, no record of the aborted window, and
       the records of the next window
     - top ``abort_weights`` (directed, both builds)
   * - A timestamp equal to the current time
     - top case ``late_now``
   * - An entry due at once (released in the cycle after its insert) into
       an empty output or readout queue, a frequency change due at once
       followed by a pulse at offset 7 on an output lane, and one followed
       by an acquire on all eight tones on a readout lane
     - top case ``due_now``
   * - A pulse at offset 7 that straddles a word
     - top case ``offset7``, ``dv/unit/frame``
   * - Idle gaps of 300 to 600 words on a lane, frequency changes and
       virtual Z steps issued into the idle lane, and a pulse at offset 7
       after every gap
     - top case ``idle_gaps``
   * - A frequency change in the middle of a pulse
     - top case ``freq_mid``, ``dv/unit/frame``
   * - Two threads queuing equal timestamps to one lane
     - top case ``equal_time``, ``dv/unit/frame``
   * - Eight tones waking eight threads in one cycle
     - top cases ``wake_eight`` (M + 46 words) and ``wake_eight_wait``
       (every thread runs ``wait`` first, M + 47 words)
   * - A readout lane idle for some 1,150 cycles, then a window on all
       eight tones that wakes eight threads again
     - top case ``ro_idle_wake``
   * - Back-to-back acquisitions, and a ``wait`` loop over results
     - top cases ``acquire_pair``, ``wait_loop``, ``example_shots``
   * - An on-time frame operation on a readout tone frame takes effect at
       its own sample in every word of a window, the first included, ahead
       of the ``acquire`` in queue order or behind it
     - top cases ``ro_frame_ahead``, ``ro_frame_ahead_sweep`` and
       ``ro_frame_behind`` (each also ``_small``), the model's checks
       ``test_tone_step_*``, random seeds tagged ``frames`` and ``tones``
   * - Several changes of one readout tone in one word of a window, with
       ``COLLISION`` only for an overlapping ``acquire``, and crowds of them
       from several threads at the acquire's own sample, up to eight entries
       a word
     - top cases ``ro_frame_three``, ``ro_frame_three_later`` and
       ``ro_frame_many`` (each also ``_small``), the model's checks
       ``test_three_changes_in_first_word``,
       ``test_five_changes_in_one_word`` and
       ``test_tone_ops_at_one_sample_in_queue_order``, random seeds tagged
       ``frames`` and ``tones``
   * - A late frame operation updates its frame in the order in which
       entries leave the queue, on top of an operation with a later time
       that left before it, and reaches only the plays and acquires that
       leave after it. It retunes no playing slot and no tone of an open or
       accepted window, and a later on-time retune carries it to them.
     - top cases ``late_frame_behind``, ``late_frame_window`` and
       ``late_frame_accepted`` (each also ``_small``), the model's checks
       ``test_late_frame_op_on_top_of_later_one``,
       ``test_late_tone_op_behind_later_one``,
       ``test_late_tone_op_in_window_retunes_no_tone`` and
       ``test_late_tone_op_reaches_window_by_later_retune``
   * - Single-word windows back to back from several threads, up to the 17
       that a readout lane holds open or accepted at once
     - random seeds tagged ``tones``
   * - An abort that acts in the release cycle of a frame operation on a
       readout tone, then a window on that tone with a change in its first
       word
     - top case ``ro_frame_abort_release``, ``a_base_state`` of
       ``tmg_frame_tone_chk``
   * - Feedback within 48 cycles with seven threads busy, for the last of
       eight wakes, and for the last of eight wakes that each run ``wait``
       and ``brr``
     - ``make feedback``
   * - Feedback of a woken thread with c = s beside seven busy threads of
       8/64, thread 7 without share (shares summing to 56) or spending its
       share of 8 on a burst after a timer wake (summing to 64), each delay
       at eight phases of the share window
     - ``make feedback-spent`` (tests ``target/feedback-spent`` and
       ``target/feedback-spent-full``)
   * - Purity: SFDR of 90 dBc and 1.5 LSB rms, under the identity set and
       under the line equalizer with a crosstalk term
     - ``make purity``
   * - Power: idle lane toggles at most 3% of a playing lane
     - ``make power``
   * - Lane unmute after a fault clear, at an idle word
     - top cases ``unmute`` and ``unmute_mid_pulse``
   * - Predistorter sample rule, rounding, saturation of both signs and
       clip flag, the zeroing of muted words and of source samples under
       them, the commit boundary and the history clear of a moved source,
       reset and abort in mid-traffic, the gate's drain
     - ``dv/unit/pd``, the model's checks ``test_pd_*``
   * - Predistorter in the lanes: the sample rule behind the mixers, sources
       of muted, disabled and cancelling lanes, commits in mid-pulse, moved
       sources, refused sources, ``CLIP`` and its interrupt in every cycle
       around a clip and its clears, abort and reset in mid-traffic, and the
       eight-wake program at M + 47
     - top cases ``pd_*``, random seeds tagged ``pd``, ``make feedback``
   * - Crossbar words, pre-cursor samples and both nonzero flags against
       the named lanes, each straight from the named lane's register, with
       any selects, and each lane's register held while the lane is silent
     - proofs ``xt@prove2``, ``xt@prove3``, ``xt@prove8``, and
       ``tmg_xt_chk`` in every simulation
   * - Predistorter registers: refusal of a source naming its own lane or
       one outside the build, the map's hits and holes, stored fields and
       read-back, a commit held for a cycle and taken in the next, commit
       and clear pulses, ``CLIP`` set and clear
     - proofs ``host_pd@prove2``, ``host_pd@prove3``, ``host_pd@prove8``,
       and ``tmg_host_pd_chk`` in every top-level simulation
   * - No enabled source of any lane names the lane itself or a lane at or
       above N_OUT, in a commit, on the crossbar's select ports and in the
       set in force
     - ``tmg_top_chk`` in every top-level simulation, reached by cases
       ``pd_refused_source``, ``pd_refused_small``, ``pd_commit_move``,
       ``pd_cancel_pair`` and the seeds tagged ``pd``

Predistorter
============

The predistorter is tested as a unit and, through the top-level model, in
the lanes (see Predistorter in the model).
``dv/unit/pd`` builds three lanes, each a ``tmg_pd``, around one ``tmg_xt``,
wired as the lanes and the top will wire them, with the bound checkers of
both units. The testbench stands in for the mixers and the host. It drives
every lane's mixer word and zero flag, the shadow sets, the commit pulses,
the abort and the reset, with all inputs zero while ``rst_n`` is low. As the
host does, it pulses each commit in the cycle before the commit acts and
holds the shadow set over both cycles.

``dv/unit/pd/vectors.py`` writes the stimulus and the expected output for
four seeds, SEED to SEED + 3, into the test's folder before the simulation,
and takes every expected value from the bit-exact model ``dv/model/pd.py``.
The unit rule of the Makefile runs it for every unit folder that holds a
``vectors.py``. In every cycle the testbench compares each lane's DAC word
and clip flag, and it checks that each lane's gate enable ``pd_clk_en`` is
low in every cycle that follows seven cycles without a reload of the
counter. Reloads are a nonzero own word, a nonzero source word under an own
word that is neither muted nor disabled, the old source's nonzero word in a
commit cycle, an abort and reset. A second ``tmg_xt`` takes the same lane
words with selects drawn every cycle, lanes 3, 7 and 15 and a victim's own
lane among them, which the host would refuse, and its six selected words,
pre-cursor samples and both nonzero flags are compared with the model's
crossbar in every cycle. The testbench prints ``PASS`` only if every
comparison holds.

Each seed holds about 1,750 cycles:

* a one-word pulse on each lane under the identity set and under random
  full-range coefficients, each followed by the drain;
* an impulse at each of the eight sample offsets on every lane, with both
  sources of every lane enabled, so every own and source tap reaches across
  a word boundary;
* rounding ties of both signs, through a main tap of one half;
* saturation of both signs through the own and a source filter, with a
  muted word between full-scale words that would clip;
* 1,600 cycles of random traffic in which every lane plays and rests for
  random spans, with random coefficient sets committed in mid-stream and
  shadow sets that change between commits;
* in that traffic, a commit that moves lane 0's source 1 from lane 1 to
  lane 2 while both play, lanes 0 and 1 naming each other, commits two
  cycles apart that move sources back and forth, a commit of every lane in
  one cycle, muted and disabled words on a victim while its sources play
  and on a source while its victim plays, and commits while a lane's gate
  is closed;
* two aborts in mid-traffic, one with traffic in the next cycle and one
  followed by zero words, and two resets of one to three cycles with
  traffic in the first cycle after each and a commit pulsed in that cycle,
  which acts in the next.

The generator fails when its four seeds miss a saturation of either sign,
a tie, a moved source, a history clear, a source sample under a muted word,
a muted word that would clip, a commit under a closed gate or a closed gate.

The model's own checks (``dv/model/test_model.py``, ``test_pd_*``) are
worked by hand: the identity passes every word unchanged five cycles later,
an impulse at each sample offset gives the own taps from four samples
before it and the source taps from one sample before it, saturation of
both signs with the clip flag, rounding at the ties, no clip for a muted
word, the commit boundary, the history clear of a moved source and a
commit that keeps it, two lanes naming each other, the zeroing of source
samples under a muted word and of a muted source, the history cleared by a
reset and kept by an abort, the gate closing eight cycles after a one-word
pulse, and agreement with the double-precision filter of
``dv/model/ideal.py`` within half an LSB.

``make unit UNIT=pd SEED=n`` runs seeds n to n + 3, and on this revision
it gave the results below. No checker assertion fired.

======= ======== ================ =================== ========== ======
SEED    seeds    words and flags  closed-gate cycles  mismatches result
======= ======== ================ =================== ========== ======
1       1 to 4   21,039           758                 0          pass
5       5 to 8   21,051           750                 0          pass
9       9 to 12  21,000           804                 0          pass
13      13 to 16 21,027           750                 0          pass
17      17 to 20 21,036           733                 0          pass
21      21 to 24 21,009           777                 0          pass
======= ======== ================ =================== ========== ======

``dv/unit/pd_sample`` checks the datapath of one output sample,
``tmg_pd_sample``, at its ports. Two instances, one with ``LAST`` at 0 and
one at 1, take the same own and source operands and coefficients of one
sample a cycle, back to back, and each one's value and clip flag are
compared two cycles later. The registers start from random values and the
first two cycles are not compared. ``dv/unit/pd_sample/vectors.py`` writes
the vectors of four seeds, SEED to SEED + 3, into the test's folder. It
places the operands of each sample in the mixer streams of a victim lane
and its two sources and takes the expected value from ``dv/model/pd.py``.
Because the model flags clips per word, the flag of one sample is the
model's rounding and saturation of its sum, and the generator fails unless
the eight flags of every word agree with the model's flag for the word and
every value agrees with the sample rule worked out apart from the model.
Each seed holds 1,610 samples:

* 1,280 random samples, half with coefficients and operands drawn over the
  full range and half at scales of 2^8 to 2^15 with edge values mixed in;
* the identity at every sample offset, which must return the operand of
  h4 bit for bit;
* coefficients of -2 and 0x7FFF against operands of -32768 and 32767, so
  that sums saturate at both signs and reach the largest magnitude that
  the sum can take;
* sums one and two LSBs either side of both saturation limits;
* rounding ties (sums of 2^13 modulo 2^14) above and below zero, and sums
  one LSB off each tie;
* zero coefficients against nonzero operands;
* each of the 24 taps alone, at 1.0, at -2 against -32768 and at a random
  value, with nonzero operands on every other tap.

The generator fails when its seeds miss a clip of either sign, an unclipped
sample, a tie or a sum at a saturation limit.

Predistorter in the model
-------------------------

The top-level model runs each output lane's queue, frames, slots and mixer
on the lane's own time, which is the timebase plus 40 samples and takes
every timebase load shifted by 40. The lane therefore releases an entry
when ``timebase_o`` shows W - 168, and the margin of an output entry is
taken against that cycle. Readout lanes and timers keep the timebase and
release at W - 128. Because the lane's own time runs ahead, every rule that
the manual states in lane cycles stays as it was in the model's code: the
mute from the second cycle after a late entry leaves, the unmute at an
idle word, bank requests judged from r + 8 and refused from the swap cycle
less 7, the load's ``LATE`` in L + 8 and its cut after L + 8. Each of these
cycles is a mixer cycle, and its word reaches ``dac_data_o`` 5 cycles
later, which gives the manual's r + 13, S - 13 and L + 13. ``load_mutes``
reports the first silenced word in ``dac_data_o`` cycles.

The DAC words are the mixer streams of all lanes run through
``dv/model/pd.py``, with each lane's mute and ``LANE_EN`` as its zero flags.
A ``LANE_EN`` write in mid-run gates the mixer words from the second cycle
after its handshake.
``dv/model/pd_regs.py`` holds the predistorter's registers: the reset shadow
sets, SLVERR for a source that names its own lane or one outside the build,
DECERR for offsets 0x2C and 0x3C and for lanes outside the build, read-back
from h + 1, and the commits. The case's setup writes come first, in file
order, and a setup commit sets the active set from case cycle 0. A timed
commit with its handshake in h is passed to the unit model as acting in
h + 1, so its words are those on ``dac_data_o`` from h + 5. A lane whose
active set is the identity throughout passes its mixer words through
unchanged, 5 cycles later. The purity figures are taken against
``ideal.dac_output``, the double-precision mixer output through the set in
force, own and source taps alike, which is the mixer output itself under
the identity.

The model keeps every lane's ``CLIP`` bit in every cycle, as a read whose
address handshake falls in that cycle returns it. It takes the cycle of
each clipped word on ``dac_data_o`` from the unit model and applies the
interface manual's cycles for the bit and its clears (Predistortion,
Clipping and Predistorter registers), so a ``PD_CLIP`` read has an expected
value at any cycle, a clip next to a clear included. The clip group of
``irq_o`` follows the bits and ``IRQ_EN`` bit 4 one cycle late, as the
manual gives for every group (Registers).

Two cases are treated apart. After an abort, the words on ``dac_data_o``
that the model leaves free may hold any part of the cut pulses, so the
model takes each mixer sample under a free word as its own value or as zero
and bounds the word by the sum of its taps' magnitudes times the largest
samples in their reach. Where that bound saturates, the lane's bit is open
from that word until a clear acts after the free words, and neither the
bit nor ``irq_o`` is compared there. A case in which a lane under a
non-identity set, or one of its sources, still sounds in words that reach
``dac_data_o`` after its last cycle is refused by the model, because a clip
there would set the bit before the testbench reads it.

``expected.json`` carries ``pd_clip`` and ``pd_clip_open`` (the bits at
the end and the lanes left open), ``irq_clip`` (the clip group's ``irq_o``
as runs of cycles), ``write_responses`` of the timed predistorter writes and
the expected ``reads`` of predistorter registers. ``dv/run_case.py`` checks
every timed ``PD_CLIP`` read, and ``PD_CLIP`` and ``irq_o`` after the
drain. The testbench records ``irq_o`` in every case cycle
(``irq_trace.txt``), and where no ``IRQ_EN`` write of a case or program
enables a group other than the clip, the runner compares it in every cycle
with ``irq_clip``. The runner prints how many cycles of ``irq_o`` and which
lanes of the final ``PD_CLIP`` it leaves out, and the model's log names each
read that leaves out a lane (``pd_clip_read_open``).

The model's checks for the integration (``test_model.py``) give the two
leads at their on-time bounds, the release cycle of an output entry, the
identity passing mixer words 5 cycles later, a ``LANE_EN`` write in
mid-run, a setup commit and a timed commit against the unit model, and
the register map's responses and read-back. Their ``CLIP`` checks take one
clipped word of either sign in cycle c and read ``PD_CLIP`` in c - 1 to
c + 2. They clear it in the cycles around it (the clear acting in c - 1,
c and c + 1) and clear another lane in c. ``irq_o`` is checked with
``IRQ_EN`` bit 4 set before the run, written in mid-run and cleared again,
and with a clear after the clip. The remaining checks take free words after
an abort with and without a possible clip, and a clip past the end of the
case, which the model refuses.

Worth on a modelled line
------------------------

``make pd-worth`` measures what the predistorter gains on a modelled line
and coupling path. It runs in NumPy with the bit-exact model
``dv/model/pd.py`` and simulates no RTL. The requirements give no figure
for this gain, so the target passes when the predistorter lowers both the
far-end error and the aggressor left at the victim, and when every output
sample of the bit-exact model lies within half an LSB of the
double-precision filter of ``dv/model/ideal.py`` with the same taps, as
rounding to nearest gives. A clipped sample, or a least-squares tap outside
Q2.14, fails the measurement.

The line is given by its impulse response at 2.56 GS/s after its bulk
delay. Its step rises over two samples and settles with a one-pole tail,
and a mismatch returns a tenth of it seven samples later:

   l(0) = 0.10,   l(n) = 0.90 x 0.75 x 0.25^(n - 1) for n >= 1

   line(n) = (l(n) + 0.10 l(n - 7)) / 1.10

so the line has a gain of one at DC, loses 4.14 dB at 500 MHz and 7.27 dB
at 1,000 MHz, and its main cursor is sample 1. The ideal far-end signal is
the lane's mixer samples delayed by that one sample. The coupling path
from the aggressor's DAC to the victim's far end is a derivative coupling,
0.03 times the first difference of l over six taps (0.00300, 0.01725,
-0.01519, -0.00380, -0.00095 and -0.00024). Both lanes drive the same
line.

The 16 own taps are chosen by least squares so that the line times the
predistorter comes closest to a delay of one sample, over 512 frequencies
evenly spaced from 0 to 1,000 MHz with equal weight, and are rounded to
Q2.14. Both lanes take them. Because a source sample is the aggressor's
mixer word, which reaches the aggressor's line through its own taps, the
crosstalk taps g1_0 to g1_3 are then chosen by least squares over the same
frequencies so that the victim's line times the crosstalk term cancels the
coupling path times the aggressor's rounded own taps, and are rounded to
Q2.14 too. This gives h0 to h15 = 65, -265, 1026, -5034, 29715, -8201,
1592, -1844, 1988, -2041, 2269, -4408, 1886, -814, 457, -167 and g1_0 to
g1_3 = 174, -1109, 1198, -253. Lane 0 is the victim and names lane 1 as
its source 1. Source 2 is off.

Two stimuli are used, each in turn on the victim with the aggressor silent
and on the aggressor with the victim silent:

=========== ================================================================
stimulus    samples
=========== ================================================================
pulses      nine DRAG-like pulses 100 ns apart, on carriers of 100 to
            900 MHz in steps of 100 MHz, with a Gaussian envelope of
            sigma 5 ns cut at 4 sigma, a quadrature envelope of -0.5 ns
            times the derivative of the in-phase one, and a peak of 0.40
            of full scale
tones       16 tones from 50 to 950 MHz, 60 MHz apart, with phases
            pi k^2 / 16, 8,192 samples with raised-cosine ramps of 64
            samples at both ends, and a peak of 0.30 of full scale
=========== ================================================================

The far-end error is the victim's far end less the ideal signal. The
aggressor at the victim is the whole far end of the silent victim. Both are
taken as rms over the stimulus and the 32 samples after it, and in dB
relative to a full-scale sine (23,170 LSB rms). The figures below come from
``make pd-worth`` (test ``target/pd-worth``) on this revision.

=========== ============================ =============================== ===========
stimulus    far-end error without        far-end error with own taps     reduction
            predistortion                (bit-exact model)
=========== ============================ =============================== ===========
pulses      1,038.9 LSB rms (-27.0 dBFS) 25.23 LSB rms (-59.3 dBFS)      32.3 dB
tones       1,978.1 LSB rms (-21.4 dBFS) 47.87 LSB rms (-53.7 dBFS)      32.3 dB
=========== ============================ =============================== ===========

=========== =================== =================== ======================= ===========
stimulus    aggressor at victim own taps, no        own taps and crosstalk  reduction
            without             crosstalk term      term (bit-exact model)  by the term
            predistortion
=========== =================== =================== ======================= ===========
pulses      63.04 LSB rms       111.55 LSB rms      21.93 LSB rms           14.1 dB
            (-51.3 dBFS)        (-46.3 dBFS)        (-60.5 dBFS)
tones       118.35 LSB rms      212.96 LSB rms      41.91 LSB rms           14.1 dB
            (-45.8 dBFS)        (-40.7 dBFS)        (-54.9 dBFS)
=========== =================== =================== ======================= ===========

The own taps alone raise the aggressor at the victim by about 5 dB, because
they lift the aggressor's high frequencies, which the derivative coupling
favours. The reduction by the crosstalk term is therefore given against the
own taps alone. With the term, the aggressor left at the victim is 42.0 dB
(pulses) and 41.9 dB (tones) below the aggressor's own far end.

Both residuals are the least-squares fit's own error with 16 and 4 taps,
not rounding. The double-precision filter with the unrounded least-squares
taps leaves the same residuals within 0.03 LSB rms. Rounding is seen only
as the differences below. The largest difference between the bit-exact
model and the double-precision filter with the same taps is 0.500 LSB, at
the rounding ties.

=========== ============== ===================== ===================== =====================
stimulus    taps           Q2.14 taps against    output rounding at    output rounding at
                           least-squares taps,   the far end           the predistorter
                           at the far end                              output
=========== ============== ===================== ===================== =====================
pulses      own            0.125 LSB rms         0.126 LSB rms         0.193 LSB rms
pulses      crosstalk      0.102 LSB rms         0.118 LSB rms         0.182 LSB rms
tones       own            0.246 LSB rms         0.171 LSB rms         0.263 LSB rms
tones       crosstalk      0.196 LSB rms         0.174 LSB rms         0.291 LSB rms
=========== ============== ===================== ===================== =====================

The pulses' figures are taken over their silent gaps too, which lowers
their rounding rms. The line and the coupling path are models with the
parameters above, not measurements of a cable, and only one of each was
measured. The stimuli were not played through ``tmg_top``.

Purity with the predistorter
----------------------------

``make purity`` runs two simulations of the large build. Each plays one
tone on every output lane, on bins 1,031 to 29,009 of the 65,536-point
record (40.3 to 1,133.2 MHz, the same eight in both), and captures 8,192
words of every lane at ``dac_data_o`` from word 200. The capture is compared
with ``ideal.dac_output`` over the same words, and the SFDR is read from a
65,536-point NumPy FFT with no window, since every tone is coherent.

The first pass runs under the identity sets from reset, at amplitude 1.0.
The second commits a set before the run on every lane, and the measurement
fails if a lane does not hold it from case cycle 0 or if the bit-accurate
model clips a sample. Its settings are these:

=================== ==============================================================
setting             value
=================== ==============================================================
own taps            h0 to h15 of Worth on a modelled line, on every lane
crosstalk           lane 0 source 1 names lane 1, with g1_0 to g1_3 of Worth on a
                    modelled line, and every other source is off
amplitude           per lane, the largest Q1.15 value at which the
                    double-precision output, onset and end included, peaks at
                    0.98 of full scale
start phase         0.25 turn, so that each tone starts at a zero crossing
tone span           from 8 words before the captured record to 8 words after it
=================== ==============================================================

The taps lift the tones by up to 7.5 dB, so the amplitude falls from 0.95
on the lowest tone to 0.36 on the highest, and the DAC tones lie within
1.6 dB of full scale. No sample may clip, because the double-precision model
does not saturate. A tone that starts at its crest would overshoot to 1.56
times its amplitude at the onset of the 40 MHz tone, against a steady gain
of 1.02, which is why the tones start at a zero crossing. The taps reach 4
samples ahead and 11 back, so the record must hold neither the onset nor
the end of a tone. Lane 0 carries lane 1's tone at -43.1 dBc through its
crosstalk term. The double-precision model holds that tone too, so the SFDR
of lane 0 leaves its bin out.

The figures below come from ``make purity`` (test ``target/purity``) on
this revision. Both captures match the bit-accurate model word for word,
``PD_CLIP`` included.

==== ========== ========== =========== ========= ======= ========== ===========
lane MHz        identity   identity    amplitude DAC     equalizer  equalizer
                SFDR       error                 tone    SFDR       error
==== ========== ========== =========== ========= ======= ========== ===========
0    40.27      118.9 dBc  0.309 LSB   0.950     -0.3 dB 118.8 dBc  0.662 LSB
1    100.00     107.8 dBc  0.291 LSB   0.859     -0.2 dB 96.2 dBc   0.728 LSB
2    351.60     118.9 dBc  0.309 LSB   0.789     -0.6 dB 116.3 dBc  0.673 LSB
3    500.00     107.8 dBc  0.291 LSB   0.607     -0.2 dB 95.3 dBc   0.788 LSB
4    664.49     118.9 dBc  0.309 LSB   0.549     -0.6 dB 117.1 dBc  0.834 LSB
5    800.00     110.7 dBc  0.228 LSB   0.495     -0.5 dB 93.1 dBc   0.853 LSB
6    977.07     118.9 dBc  0.309 LSB   0.411     -0.2 dB 118.7 dBc  0.952 LSB
7    1,133.16   118.9 dBc  0.309 LSB   0.355     -1.6 dB 116.8 dBc  0.875 LSB
==== ========== ========== =========== ========= ======= ========== ===========

Errors are rms. The DAC tone is the captured carrier relative to a
full-scale sine. The error grows under the equalizer because the taps carry
the mixer's rounding to the output with a noise gain of 1.95 and the output
is rounded once more. The smallest SFDR figures are on the round
frequencies (100, 500 and 800 MHz), whose mixer rounding error repeats
within a few samples and so gathers in a few bins. At 800 MHz and an
amplitude of 0.49, the bit-accurate model's mixer words alone have a spur
of -92.0 dBc at 480 MHz, which the taps lift less than the tone. Only
this one set was measured, with one crosstalk term, and a commit in
mid-tone is not part of the measurement.

Predistorter at the top level
-----------------------------

The top-level cases ``pd_*`` set the predistorter through the encoder's
``pd`` and ``irq`` directives, which write its registers before the run or
at a given cycle (``pd L1 taps h4=0.9 h5=0.1``, ``pd L0 src1 lane L1 on g
0.02 -0.3 0.1 0``, ``pd commit L0,L1 at 420``, ``pd clip clear L1``,
``pd clip read at 364``, ``irq clip``). A coefficient with a point is Q2.14,
an integer is the register's 16 bits. A timed write can name its expected
response (``expect slverr``), which the testbench checks on the port and
``dv/run_case.py`` compares with the model's. The case
``pd_shadow_commit`` writes 3 cycles before and after the commit's
handshake, and the directed test ``pd_shadow_rate`` 2 cycles, the closest
that the port takes writes (see Register port). A read and a write can
share a cycle, since they use separate channels. Every case compares every DAC word with the
model, ``PD_CLIP`` and ``irq_o`` at the end, ``irq_o`` in every cycle where
only the clip group is enabled, the write responses and the register reads
that the model gives. ``pd_reset`` is cut by ``rst_n`` and
runs a second program through the random seeds' plan.

=========================== ==============================================================
case                        what it sets up
=========================== ==============================================================
``pd_fir_offset7``          a 16-tap own filter with four pre-cursor taps on pulses at
                            sample offset 7 that straddle words
``pd_cancel_pair``          two playing lanes that name each other and cancel each other
``pd_aggressor_mute``       an aggressor muted in mid-pulse by its ninth entry in one word
                            (late by the release slack), one victim cancelling it and one
                            taking it through both sources
``pd_victim_off``           a disabled and a muted victim of a playing aggressor, with
                            gains that would clip, both silent and never clipped
``pd_disabled_small``       the small build with lane 1 disabled and lane 0 as its source
``pd_victim_mute_mid``      a victim that cancels a playing lane muted in mid-pulse by a
                            late entry, and a source on a lane left out of ``LANE_EN``
``pd_flat_top``             flat-top pulses under the identity, so that no word repeats
                            after the last nonzero one
``pd_commit_mid``           commits before the run and in mid-pulse, of own taps, of a
                            source's taps only, and of three lanes in one write
``pd_commit_move``          a source moved between two playing lanes and a second source
                            enabled in the same commit
``pd_commit_disabled``      a commit that moves a source while the lane is disabled by
                            ``LANE_EN`` in mid-pulse, then enabled again
``pd_commit_load``          a commit whose boundary word is computed before a forward
                            timebase load
``pd_shadow_commit``        shadow writes 3 cycles before and after a commit's handshake
``pd_refused_source``       sources naming the lane itself, lanes 8 and 15, and the lane
                            itself with ``ENABLE`` clear, a DECERR offset, then a commit
``pd_refused_small``        the small build's lane 2 as a source and as a register block
``pd_clip``                 clips of both signs with ``IRQ_EN`` bit 4, a clear while
                            clipping and one after it, and a muted lane that would clip
``pd_clip_timing``          one-word clips on ``dac_data_o``, positive on L0 and negative
                            on L1, each read and cleared with both handshakes in one cycle
                            from 2 cycles before its word to 3 after it, so that the clears
                            act from the cycle before the word to the fourth after it, and
                            two lanes clipping in one word with a clear of both acting in
                            that cycle and a clear of one acting in the next
``pd_abort``                an abort while two lanes play through a non-identity set, a
                            read in the cycle in which it acts, a write and a commit right
                            after it
``pd_reset``                ``rst_n`` while two lanes play and clip, then the first read
                            and a second program under the identity
``pd_wake_eight``           the eight-wake ``wait`` and ``brr`` program at M + 47, one
                            lane with a non-identity set
``pd_shadow_commit_play``   shadow writes 3 cycles before and 3 and 6 cycles after a
                            commit's handshake while the lane and its source play, and a
                            second commit that copies the later ones
``pd_refused_commit``       refused source writes 3 and 6 cycles before a commit, after
                            an accepted move of the same source, while every lane plays
``pd_commit_lanes``         one commit of all eight playing lanes that changes own taps,
                            source taps, a source's lane and both enables at one word
``pd_commit_mute_edge``     commits that act in the cycle in which a late entry's mute
                            and a collision's mute act, and 4 cycles before and 2 after
                            ``LANE_EN`` drops the lane
``pd_commit_clear``         a commit while the lane is muted, 3 cycles before its fault
                            clear, and one 3 cycles after it, with the unmute on the
                            word before the next pulse
``pd_commit_abort``         commits 6 and 3 cycles before an abort's handshake and 3
                            cycles after it, while three lanes play
``pd_mutual_play``          two playing lanes that name each other and a ring of three,
                            with one commit that moves a naming to the other source
``pd_sources_same``         both sources of a playing lane on one lane, one of them
                            disabled and enabled again, and two sources with opposite
                            taps that cancel
``pd_source_quiet``         sources on a lane that never plays, on a lane that goes idle
                            and plays again, on a muted lane and on a disabled lane
``pd_commit_wake``          a source enabled on a victim whose slots are idle while its
                            aggressor plays, and sources disabled on two such victims, one
                            of them in the cycle in which its aggressor's first word
                            crosses, so that this word's pre-cursor sample is its only input
``pd_commit_steps``         five commits of one playing lane, each 4 cycles after a write
                            that moves its source to another playing lane or toggles it
``pd_commit_ring``          one commit that reverses a ring of three playing lanes and makes
                            two more name each other from sources that were off
``pd_commit_idle``          commits on idle lanes: in the drain of a pulse, long after the
                            gate has closed with a source on an idle lane, and under a
                            closed gate with the first word of a pulse in the cycle before
                            the commit acts, in that cycle and in the next
``pd_commit_unmute``        commits of two muted lanes acting in the cycle after and the
                            second cycle after the first unmuted mixer word of a fault clear
``pd_commit_enable``        a commit on a lane disabled by ``LANE_EN`` with the write that
                            enables it 3 cycles later, and one 4 cycles after such a write
``pd_mutual_small``         the small build's two lanes made to name each other by one
                            commit while both play, then three commits of one lane that
                            change its sources
=========================== ==============================================================

The requests of the interface manual's table Requests that meet on the
predistorter are exercised by these cases.

=============================================== ===============================================
request                                         cases
=============================================== ===============================================
Shadow write and commit                         ``pd_shadow_commit_play``
Refused shadow write before a commit            ``pd_refused_commit``, ``pd_refused_source``,
                                                ``pd_refused_small``
Commit of several lanes in one write            ``pd_commit_lanes``, ``pd_commit_load``,
                                                ``pd_commit_ring``, ``pd_commit_idle``,
                                                directed ``pd_commit_strobe``
Shadow write in the cycle of its commit         ``pd_shadow_commit_play`` (3 cycles after),
                                                directed ``pd_shadow_rate`` (2 cycles after)
Commit while the lane is muted or disabled      ``pd_commit_clear``, ``pd_commit_disabled``,
                                                ``pd_commit_mute_edge``, ``pd_commit_unmute``,
                                                ``pd_commit_enable``, directed ``pd_mute_rate``
Commit in the cycle in which a mute acts        ``pd_commit_mute_edge``, directed
                                                ``pd_mute_rate``, seeds tagged ``rate``
Commit and abort                                ``pd_commit_abort``, ``pd_abort``, directed
                                                ``pd_abort_rate``, seeds ``*-rate-abort``
Commit and fault clear                          ``pd_commit_clear``, ``pd_commit_unmute``,
                                                seeds tagged ``rate``
Two lanes naming each other                     ``pd_mutual_play``, ``pd_sources_same``,
                                                ``pd_commit_ring``, ``pd_mutual_small``
Source naming a muted, disabled or idle lane    ``pd_source_quiet``, ``pd_victim_mute_mid``,
                                                ``pd_commit_idle``
Clip in the cycle in which its clear acts       ``pd_clip``
=============================================== ===============================================

With timed writes 3 cycles apart, these cases put a commit no closer than
3 cycles to an abort or a fault clear, and no closer than 2 cycles to the
first word that a ``LANE_EN`` write gates. The directed tests
``pd_mute_rate`` and ``pd_abort_rate`` and the seeds tagged ``rate`` put
commits 2 cycles from each (see Register port). The model
leaves the 15 DAC words after an abort's handshake free and does not take a
``RUN`` after an abort, so a commit next to an abort is compared on the DAC
only where its boundary word comes by the handshake cycle. The commit of
``pd_commit_abort`` 3 cycles before the abort is checked only for keeping the
old set through that cycle, and the one after it only through the register
port and the silence from the sixteenth cycle on.

``pd_cancel_pair``, ``pd_aggressor_mute``, ``pd_victim_off``,
``pd_disabled_small`` and ``pd_fir_offset7`` commit the sets that they
write before the run, so their lanes play under those sets and not under
the identity. The pulses of ``pd_commit_mid``, ``pd_commit_move`` and
``pd_shadow_commit`` are long enough that every commit's first word falls
in sounding words of the lanes that it changes. The timed commit of
``pd_commit_mid`` shows from DAC cycle 435 on all three lanes. That of
``pd_commit_move`` shows from DAC cycle 425 while L1 and L2, the source's
old and new lanes, L3 and the victim L0 all play, which is the move of a
source between two playing lanes that the design review asks for. The two
commits of ``pd_shadow_commit`` show from DAC cycles 405 and 465.
``pd_shadow_commit_play``, ``pd_commit_lanes`` and ``pd_mutual_play`` make
the same requests with other lanes and fields.

``make feedback`` also runs the eight-wake program in which every thread,
thread 0 included, runs ``wait`` and then ``brr`` (``wake8wait``), beside
the busy single wake and the eight wakes with thread 0 on ``brr`` alone, and
holds all three to the requirements' 48 cycles.

The model unmutes a lane at the first idle word in which no fault bit is
set, and the bits read zero only from the cycle after a clear acts, as the
manual gives. ``test_unmute_judged_from_word_after_clear`` checks it, and
``pd_commit_clear`` places a commit next to such a clear.

Commits around playing and idle lanes
-------------------------------------

Seven cases aim at the cycles in which a commit changes what the crossbar
delivers to a lane or what opens the lane's gate. Each was checked on the
model first. Moving a commit by a cycle either way changes the DAC words
around it wherever they sound, and setting a sample that its comment names
to zero changes the words that the comment names.

In ``pd_commit_wake`` the victim L1 has no own word, so the first word of
its new source (DAC cycle 405) is computed only if the crossbar's nonzero
flag opens its gate in the commit cycle. It takes no sample of L0 from
before the history boundary. L3 keeps its crosstalk through DAC word 424,
whose last sample takes the pre-cursor sample of L2. The pulse of L4 starts
with mixer word 440, which crosses in the commit cycle of L5, so the only
nonzero sample of L5 is sample 7 of DAC word 444 (1.5 times the first
sample of L4). ``pd_commit_idle`` gives L2 new tail taps from the first
mixer word after its pulse, so the two drain words show the new set, and
gives L4, L5 and L7 pre-cursor taps under closed gates with their first
pulse words one cycle before, in and after the commit cycle. The word
before the first pulse word of L5 keeps the identity and gives zero. The
predistorter's checker, bound in every top-level run, asserts the gate
enable of every lane from its own and source words and its drain counter
(``a_enable``) and that the gate closes only with every gated register at
zero (``a_closed_empty``). ``dv/unit/pd`` also checks the enable against
the model's reloads.

``pd_commit_unmute`` clears ``LATE`` of two muted lanes while their muted
pulses play, so that each unmutes at its first idle word (mixer words 336
and 340). The commit of L1 acts in cycle 337, so its first unmuted word is
the boundary word. Acting a cycle early would give the same words, since
the word before is muted. The commit of L3 acts in cycle 342, so its first
unmuted word is the last of the old set. A commit cannot act in the cycle
after a clear acts, because the two writes stand 3 cycles apart.
``pd_commit_enable`` puts the ``LANE_EN`` write that enables L5 3 cycles
after its commit, the closest the testbench allows, and a commit of L7 4
cycles after the write that enables it. The commit of L5 acts among
disabled words, so its words show a lost commit but not its exact cycle.

The port takes a write every second cycle, and a commit can follow a source
write by 2 cycles. ``pd_commit_steps`` and ``pd_mutual_small`` commit 7
cycles apart, each 4 cycles after the source write that it copies. Commits
in consecutive port slots are placed by the directed tests and the seeds
tagged ``rate`` (see Register port), not by these cases.

Two of the situations aimed at were covered already. ``pd_commit_move``
moves a source between two playing lanes, and its last old-set word (DAC
cycle 424) changes, alone, when the pre-cursor sample of the old lane L1 is
set to zero. ``pd_mutual_play`` commits lanes that name each other in one
write, and ``pd_commit_ring`` adds a write that moves every source of a
ring.

The testbench presents every timed commit of these cases in the cycle
before its target, since the port takes a commit one cycle after it is
presented, and fails a case whose commit handshake falls in another cycle
(see Register port). A commit that acts a cycle early or late also changes
the DAC words around its boundary, as given above, which the model's
comparison finds.

Sets and commits seen on the DAC
--------------------------------

``dv/model/pd_cases.py`` checks that every case that uses the
predistorter shows its sets on the DAC. The model's checks run it over
every case in ``dv/tests/cases`` that has a ``pd`` line or writes a
predistorter register (``test_pd_cases_show_their_sets``), and it can be
run alone on named cases (``python3 dv/model/pd_cases.py pd_commit_mid``).
Each program of a case runs through the model as written, cut where the
case runner cuts it. The lane commit of every ``PD_COMMIT`` write is then
taken out alone, and the check fails unless at least one DAC word of that
lane changes. A lane for which the case writes a set other than the
identity must also have such a set committed, and at least one of its DAC
words must differ from its mixer word of 5 cycles earlier. Only the words
that the case runner compares count, so the 15 words after an abort's
handshake and every word from a reset cut on are left out.

A case that shows nothing by intent says so in a comment line that the
check reads, with its reason. ``# pd: no dac change L4 L6 because ...``
excuses every set and commit of the lanes named from showing, but not a set
that is never committed. ``# pd: no dac change L5 at 423 because ...``
excuses only the commit with its handshake in cycle 423, and ``before the
run`` in place of ``at 423`` the commit before the run. A marker that
excuses nothing, a marked lane or commit that does show, and a marker
without a reason fail the check. ``test_pd_case_check_finds_hidden_sets``
runs it on a small program with a set that is never committed, a commit
after the pulse and each kind of wrong marker. The check takes about
15 seconds.

=========================== ======================= ============================================
case                        marked                  reason
=========================== ======================= ============================================
``pd_abort``                L1 at 406               its first word falls in the span that the
                                                    abort leaves free
``pd_clip``                 L2                      a late entry mutes it before it plays
``pd_commit_abort``         L1 at 447               its first word falls in the span that the
                                                    abort leaves free
``pd_commit_abort``         L2 at 453               it acts after the abort
``pd_commit_clear``         L1 before the run       L1 is muted until after its second commit
``pd_commit_lanes``         L5                      its set stays the identity
``pd_commit_lanes``         L4 and L7 at 460        the commit copies their sets unchanged
``pd_disabled_small``       L1                      the lane is disabled
``pd_refused_small``        L0 at 332               the refused writes leave its set as it was
``pd_refused_source``       L1 at 350               the writes before it are refused or leave
                                                    source 2 off
``pd_source_quiet``         L4 and L6               every source of theirs is muted, disabled
                                                    or idle
``pd_sources_same``         L4                      its two sources cancel and it does not play
``pd_victim_off``           L4 and L6               L4 is disabled and L6 is muted before
                                                    anything plays
=========================== ======================= ============================================

Timer and timebase requests
---------------------------

The four ``sync_*`` cases compare ``timebase_o`` in every cycle with the
model's timeline, and each ends with a play that sounds only in the count
of its last load. The model takes a ``sync_i`` load from the arm state of
its own cycle, which ``ARM_SYNC`` and ``DISARM`` set from the cycle after
they act, and from the ``TB_LOAD`` value that stands at the start of that
cycle. The manual does not say from which cycle the load of a ``sync_i``
pulse disarms the block. The model disarms it from the load cycle, so
``sync_i`` held high for two cycles loads once, and no case holds it high
for two cycles.

The model places a timer's event no earlier than three cycles after its
arm, at its lower bound of the dispatch cycle. Case ``timer_first_fire``
arms a timer for a time long past and plays after the wake at a time that
is on time if the event comes in the cycle after the arm, and late if it
comes three cycles after it. The design drops the play as late. Because
the design can dispatch later than the model's bound, the case shows that
the play is late, not the cycle in which the timer fired.

Register port
=============

The register port takes one write and one read every second cycle, and
the master in the top-level testbench (``dv/tb/tb.sv``) drives it at that
rate. It keeps the accesses of each channel in a queue and serves them in
order. An access is presented half a cycle ahead of the clock edge that
judges it, from the cycle after the previous handshake of its channel on,
which is the cycle in which that response is offered with ``BREADY`` or
``RREADY`` high. An access with a target cycle is presented so that its
handshake falls in that cycle by the rules of the interface manual
(Registers):

* a write or a read goes out in its target cycle, or in the cycle before
  while a response of its channel is offered then, since the port takes
  none while one is;
* a ``PD_COMMIT`` write goes out in the cycle before its target, since the
  port takes it one cycle after it is first presented, at an idle port and
  back to back alike.

A timed access whose handshake falls in any other cycle, or that cannot
be presented in time, fails the test. Timed writes and timed reads of a
case or program may stand 2 cycles apart, which the encoder checks, and a
read and a write may share a cycle. ``AWREADY`` and ``WREADY`` must rise
together, and every response must answer an access. A reset drops the
accesses in flight, and the reset check requires every ready and valid
output to be low at the first three clock edges after the release as well
as in reset.

The directed tests below run on both builds. Each compares its outcome
with the interface manual, the DAC words of the predistorter tests with
words that the testbench computes itself.

==================== ===========================================================
test                 checks
==================== ===========================================================
``lite_full_rate``   every RW register of the map written every second cycle
                     with values inside its fields, each read back in the cycle
                     after its write, then written again with each read in the
                     cycle of its write, which returns the value before it, then
                     written and read as fast as the port takes them, with a
                     commit after every ninth write and every handshake 2
                     cycles after the one before
``pd_shadow_rate``   the fourteen shadow registers of lane 0 back to back, its
                     commit in the next cycle that the port takes and two
                     shadow writes at once after it, each read back in the
                     cycle after its write, a second commit right after them
                     and a last write that no commit copies. The first
                     commit's set shows for exactly the six words before the
                     second's.
``pd_commit_idle``   a commit presented to an idle port, taken one cycle after
                     it is first presented, one presented while the response
                     to a write is offered and one right after a commit, each
                     taken 2 cycles after the handshake before, and timed
                     commits at an idle port and after a write. Each set shows
                     from the fifth cycle after its handshake.
``pd_commit_strobe`` four ``PD_COMMIT`` writes with partial strobes back to
                     back, each answered SLVERR with no set changed, then one
                     commit of lanes 0 and 1 that changes both at one word
``pd_mute_rate``     each after a reset: a commit that acts in the cycle in
                     which a collision's mute acts, one that acts in the cycle
                     in which the mute by a timebase load's ``LATE`` acts
                     (L + 9), and commits 2 cycles before and after
                     ``LANE_EN`` writes that drop the lane for two and four
                     cycles. Each run then clears the fault and plays pulses
                     under the last set.
``pd_abort_rate``    commits of two playing lanes 2 cycles before and 2 cycles
                     after an abort's handshake. The words up to the handshake
                     keep the old sets, the words from the sixteenth cycle
                     after it are zero, and pulses after a new ``RUN`` play
                     under both new sets.
``abort_access``     two aborts of a running thread with writes 2 cycles before
                     and after the handshake and a ``RUN`` 4 cycles after it,
                     reads from the first cycle after it (``STATUS.RUNNING``
                     1 in the first cycle and 0 in the second, ``THREAD_STATE``
                     idle in the third, the values written on both sides), and
                     an instruction write and read presented on the memory
                     port in the first cycle after it
``reset_access``     ``rst_n`` at rest, ``rst_n`` with a ``PD_COMMIT`` write
                     presented from the first cycle after the release, and
                     ``rst_n`` while both ports stream at their full rates. A
                     register write and read are taken in the first cycle in
                     which the port can take them, the third after the
                     release, the commit two cycles later, and a waveform
                     write and an instruction read presented on the memory
                     port from the cycle after the release are done.
==================== ===========================================================

The predistorter tests play pulses on lanes 0 and 1 of an envelope with
interpolation 1 on frame 0 in its reset state, so that each mixer sample
follows from one envelope point by the interface manual's output sample at
phase 0. The testbench computes every DAC word of both lanes from these
samples by the sample rule (Predistortion), with the set in force in each
cycle from the fifth cycle after its commit's handshake, no source sample
under a zeroed own word, and the history boundary of a source that a
commit enables. The sets of lane 0 take lane 1 as source 1, and those of
lane 1, where a test commits one, take lane 0. Each set has a main tap of
about 0.75, five small random taps and four random source taps, so no
sample clips. For every commit whose first word is compared, the test
checks that the old and the new set give different words in that word and
in the one before it wherever either word is not zero, so a commit taken a
cycle early or late shows. The words that the manual leaves open after an
abort are not compared. After the load in ``pd_mute_rate``
the words of L to L + 13 are computed in the count before the load, as the
manual gives them, and from L + 14 they must be zero.

Every timed commit of these tests except those of ``pd_commit_idle`` and the
one after the reset in ``reset_access`` follows another write at once, and
there the port takes a commit 2 cycles after the write before it. Only those
two tests check the cycle in which a commit is taken when the port was idle.
The manual has the handshake of a commit in the first cycle h in which
another write would be taken and whose previous cycle h - 1 had both valids
high and was no earlier than the first cycle in which the ready outputs can
rise, so a commit presented from the release is taken one cycle after the
first cycle in which another write would be.

The tests that check the cycle in which the port takes a commit at an idle
port are ``pd_commit_idle`` and ``reset_access`` among the directed tests,
every ``pd_*`` case with a timed commit at an idle port, and the seeds
tagged ``rate`` with ``large-600-pd``, ``large-603-pd-abort``,
``small-602-pd-abort`` and ``small-603-pd-reset``. Each fails on a commit
whose handshake falls in any other cycle, and on the DAC words that follow
from it. The other directed tests check commits that follow another write
at once, and the register map, read-back and first accesses given in the
table above.

Readout tone frames
===================

An on-time frame operation on a readout tone frame acts at its own sample,
also inside the first word of a window, which the window covers whole whatever
the sample offset of its ``acquire``. Its queue order relative to the
``acquire`` does not change that, and a tone may take any number of
operations in one word. The cases of this section drive 1000 into every
ADC sample and give the tones a weight of one raw unit (wI = 1, wQ = 0) and
``RO_SHIFT`` 0, so that I and Q are the sums of dI and dQ over the window.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - program
   * - ``ro_frame_ahead``
     - ``phase`` 1/4 turn on r0.t3 at T + 2, then ``acquire`` at T + 5 of
       one word. Expected I = 2000, Q = -6000
   * - ``ro_frame_ahead_sweep``
     - ``frame``, ``freq``, ``phase`` and ``vz`` on four tones at every
       sample s below the acquire offset a, for a = 1 to 7 (28 windows a
       lane), and at the acquire's own time from a lower-numbered thread
       (7 windows a lane), on both lanes of the large build
   * - ``ro_frame_behind``
     - the same four operations behind the ``acquire`` in queue order, at
       every sample s from the acquire offset a to 7, for a = 0 to 7, and
       at the acquire's time from a higher-numbered thread
   * - ``ro_frame_three``
     - ``acquire`` at T of two words, ``phase`` 1/4 turn at T + 2 and
       ``vz`` 1/16 turn at T + 4. Expected I = -2592, Q = -13086 and no
       fault
   * - ``ro_frame_three_later``
     - three changes of a tone at T + 9, T + 10 and T + 12 of a window from
       T, with ``freq`` as the third on the large build's lane 1
   * - ``ro_frame_many``
     - four to eight changes of one tone in one word (first, later and last
       words, two pairs at one sample), two changes each of four tones in
       one word, and changes on a window's last word, on the word after it
       and in the first word of a back-to-back window

Each case has a ``_small`` twin that runs its program on the small
build's lane. The 12 seeds tagged ``frames``, six a build, two of
them cut by an abort and two by a reset, take such operations at random
(see Random programs). The seven seeds tagged ``tones``, four of the large
build and three of the small one, add crowds of changes from several threads
and chains of single-word windows, and one of them is cut by an abort and
one by a reset. The model's own checks hold the programs of
``ro_frame_ahead`` and ``ro_frame_three``, the step at the acquire's own
time from either thread, five changes in one word and two operations at
one sample in both orders, each against values worked from the NCO table
(the table values at 5/16 turn are checked on their own).

The sweeps keep each thread's queue to one window by sleeping on its timer
until the window's word. Their windows are 96 words apart, and the threads
of the two groups wake 48 words apart, because the model's dispatch bound
does not count threads that wake together and share dispatch.

Case ``ro_frame_abort_release`` has an abort act in cycle 288, the release
cycle of a ``vz`` on r0.t0, with no window on the lane. Its second program
runs a window on that tone with a ``vz`` in the first word, and every word
and record of both programs is compared with the model. An abort clears the
tone state at the edge at which it acts, and ``disable iff`` sees the abort
only after that edge. A checker assertion that is disabled by the abort and
looks one or more cycles on from its antecedent therefore leaves the abort
cycle out of the antecedent. Three do so: ``a_base_state`` of
``tmg_frame_tone_chk``, the result twelve cycles after the last ADC word in
``tmg_ro_chk``, and ``a_mload_next`` of ``tmg_sched_chk``.

Late frame operations
---------------------

A late frame operation still updates its frame, in the order in which
entries leave the queue, so it changes the state that every entry before it
left, one with a later time included. Only a ``play`` or ``acquire`` that
leaves the queue after it starts from the new state. It retunes no slot and
no tone, and a pulse or window already taken keeps its phases until an
on-time operation retunes it to the frame's state, the late change
included. Each case below has a ``_small`` twin on the small build. The
readout tones see 1000 in every sample with a weight of one raw unit, as in
the cases above, except in ``late_frame_behind``, where they see a 150 MHz
tone.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - program and expected outcome
   * - ``late_frame_behind``
     - ``freq`` 150 MHz at word 320 on L1.f0 and r0.t3 leaves on time. A
       ``phase`` 1/2 at word 316, issued after a timer wake at word 308,
       leaves late behind it and sets P = 1/2 with t_ref at its own sample
       under 150 MHz. The window at word 340 and the play at word 400, after
       the host clears ``LATE`` of L1, start from that state. The phase
       applied at its own time would put them 3/8 turn off, and left out
       1/4 turn off.
   * - ``late_frame_window``
     - a late ``phase`` 1/4 at word 312 leaves tone 3 of the running window
       of words 300 to 331 at phase 0 (I = 256000). On tone 2 an on-time
       ``vz`` 1/2 at word 324 retunes the tone to the frame's 3/4
       (I = 192000 over words 300 to 323, Q = 64000 over 324 to 331). The
       window at word 340, accepted after the late phases, gives Q = -32000
       on tone 3 and Q = 32000 on tone 2. A late ``vz`` at word 304 on L0
       leaves the pulse of words 300 to 311 at its phase to its end.
   * - ``late_frame_accepted``
     - late ``phase`` 1/4 on tones 3 and 2 at words 398 and 402 leave the
       queue after the ``acquire`` of the window at word 400 (released in
       cycle 384) and before its first word. The window keeps phase 0
       (I = 32000) and the window at word 420 gives Q = -32000.

The model's checks ``test_late_frame_op_on_top_of_later_one`` (an output
lane, a late ``phase`` behind an on-time ``freq`` with a later time),
``test_late_tone_op_behind_later_one``,
``test_late_tone_op_in_window_retunes_no_tone`` and
``test_late_tone_op_reaches_window_by_later_retune`` work the same rules by
hand, with window words at phases that the NCO table gives exactly.

Share of threads in loops
=========================

``make share`` measures the share target on two kinds of program, each with
its own verdict. Test ``target/share`` runs straight-line ALU loops and
timer wakes on the large build. Tests ``target/share-loops`` (large build)
and ``target/share-loops-small`` (small build) run threads in loops of one
to four bundles, in which every taken branch needs another fetch.
``scripts/measure.py`` writes each program in the assembler syntax, encodes
it, and runs the programs in three simulations, each program from a reset.
Dispatch is logged at the scheduler's issue port, as for the straight-line
programs.

Thread 0 runs a counted loop of ``sub``, up to two ALU bundles and a
backward ``bne``, starting on an even or an odd bundle. It holds 50 slots
beside busy threads in loops of one, two or three bundles that share the
other 14, or 64 slots beside busy threads of share 0 or beside halted
threads. After each count it runs ``tnow`` and a ``jmp`` back that carries
an ``acquire`` 64 words after T, so each result record gives the dispatch
cycle of its ``tnow``. Those cycles must equal the ones in the dispatch
log, which ties the log to a port. A further program runs thread 0 in
straight-line code at 50 slots. The mix gives every thread of the build a
loop drawn from a fixed seed, closed by ``jmp``, by a ``bne`` that never
falls through, or counted with an exit, with shares drawn to sum to 64.

Each thread's dispatches are counted in every aligned 64-cycle window from
the third window after the start, over 100 windows a program and 1,563
(100,032 cycles) for the mix. A window in which a loop exits is not judged
for that thread, because the thread waits for its mispredicted ``bne``
from the dispatch of the branch to that of the bundle after the loop.
Every other window must hold at least s dispatches of a thread with share
s. A thread that ends in a state other than the one planned, a thread or
readout fault, or a record that disagrees with the log fails the
measurement. The figures give the fewest dispatches of a thread in a window
against its share.

The top-level cases ``share_loop_a`` (large build) and ``share_loop_b``
(both builds, ``share_loop_b_small`` on the small one) check the same at
the ports against the model. Thread 0 runs a two-bundle loop from an odd
bundle, at 50 slots beside seven one-bundle loops of 2 or alone at 64, and
then plays at an absolute time. Its share brings it to the play at least
60 cycles before the release cycle, so a design that meets the share
plays exactly the model's words, and one that does not leaves the lane
silent.

``make share`` on this revision met every share. Thread 0 took 50 of 50
in every judged window of case A and 64 of 64 in case B, from an even and
from an odd bundle, and none of the 42 loop configurations of either build
fell short. The mix was short in none of its 12,484 thread windows on the
large build and none of its 4,650 on the small build. Cases
``share_loop_a``, ``share_loop_b`` and ``share_loop_b_small`` pass.

Case ``share_loop_jumps`` runs a thread alone at 64 in a five-bundle loop
whose jumps go to rows of their own, one of them to another jump, and
``share_loop_jumps_odd`` one with four jumps to jumps on odd bundles. Case
``share_loop_jumps_beside`` runs thread 0 at 50 beside seven loops of two
jumps. The three play on time. The fetch testbench (``dv/unit/fetch``)
measures a thread alone at 64 in seven paths of three to twelve taken
branches, jumps to jumps among them, each target in a row of its own at
either alignment, and four configurations of such loops beside other
threads, on both builds, and finds no window short.

Design review
=============

Every test named in the checked-by column of the Design review tables is
a test of ``make test``, a proof of ``make formal`` or a bound checker that
runs in the tests, and every run named there is a target of the layout
(``make pnr-<run>``, ``make corners-<run>`` or ``make pins-small``). Of
these tests, ``target/feedback-spent-full`` fails, as listed in
``dv/known_failing.txt``. The rows of the flux lane
review name no test, because the flux lanes are not built.

Cover points
============

The corner cases of the requirements and the events that random traffic
reaches least often are cover points in the bound checkers. The features of
the random programs are cover points in the testbench. The runner passes
the testbench a mark for each feature at the cycle where the model shows it
(a sounding feature only where the model's DAC word of its lane is not
zero), and the cover point is hit when the timebase reaches that cycle, and
for a sounding feature only when the design's DAC word of that lane is not
zero either. They are counted in ``make coverage``, which runs every seed.
``make test`` runs the same seeds in the simulator, where no cover point is
counted, so the testbench prints the random programs' marks seen so far
after each program (``marks seen so far``).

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
   * - An insert into an empty queue, an insert that opens each entry group
       of a queue, and the release of the last entries followed by every
       group's gate closed
     - ``tmg_tq_chk`` ``c_insert_empty``, ``c_open_group_1``,
       ``c_open_group_2``, ``c_open_group_3``, ``c_last_release``
     - ``dv/unit/tq``
   * - A frame collision
     - ``tmg_frame_chk``
     - ``dv/unit/frame``
   * - A clock gate closing
     - ``tmg_gate_chk`` ``c_gate_close``
     - ``dv/unit/frame``
   * - An abort with every frame gate open, a reset with changes pending and
       a pulse running, and a timebase load with the slot and window data
       gates closed
     - frame testbench ``c_abort_gates_open``, ``c_reset_busy``,
       ``c_load_idle``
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
   * - Random programs: an overlapping pair, a retune, entries of two
       threads at one time and a pulse at offset 7 or with interpolation 16,
       each sounding on its lane
     - testbench ``c_random_pair``, ``c_random_retune``,
       ``c_random_equal_time``, ``c_random_offset7``, ``c_random_interp16``
     - random seeds
   * - Random programs: a late entry and a collision, back-to-back and
       dropped windows, result branches taken and not taken, a wake by
       ``wait``, a timer and a trigger, a reaction sounding, an event
       overflow
     - testbench ``c_random_late``, ``c_random_collision``,
       ``c_random_adjacent_windows``, ``c_random_overlap_window``,
       ``c_random_brr_taken``, ``c_random_brr_not_taken``,
       ``c_random_wait_wake``, ``c_random_timer``, ``c_random_trigger``,
       ``c_random_reaction``, ``c_random_event_overflow``
     - random seeds
   * - Random programs: a timebase load forwards, backwards and on
       ``sync_i``, and a pulse sounding in the last word before a load cuts
       it
     - testbench ``c_random_load_forward``, ``c_random_load_backward``,
       ``c_random_load_sync``, ``c_random_load_cut``
     - seeds tagged ``load``
   * - Random programs: a late entry of a forward load that mutes a word
       computed before the load, which the model shows sounding without the
       mute and silent with it (hit when the design's word is zero too)
     - testbench ``c_random_load_mute``
     - seeds tagged ``load``
   * - Random programs: a commit in the middle of a sounding pulse, a commit
       that moves an enabled source to another lane, and a lane that clips
     - testbench ``c_random_pd_commit_mid``, ``c_random_pd_source_move``,
       ``c_random_pd_clip``
     - seeds tagged ``pd``
   * - Random programs: shadow writes right after a commit shown on its
       lane, a commit next to a collision's mute and one next to a
       ``LANE_EN`` drop (hit on the lane's first silent word), a commit next
       to a fault clear and commits around an abort
     - testbench ``c_random_pd_shadow_next``,
       ``c_random_pd_commit_collision``, ``c_random_pd_commit_lane_en``,
       ``c_random_pd_commit_clear``, ``c_random_pd_commit_abort``
     - seeds tagged ``rate``, the last in ``*-rate-abort``
   * - Random programs: host bursts to the waveform banks and the weights,
       done and refused
     - testbench ``c_random_host_wave_done``, ``c_random_host_wave_refused``,
       ``c_random_host_weight_done``, ``c_random_host_weight_refused``
     - seeds tagged ``host``
   * - Random programs: instruction memory bursts refused in mid-run and
       straddling the ``RUN`` and abort handshakes, and a waveform burst
       straddling a ``BANK_SEL`` write to its lane
     - testbench ``c_random_host_imem_refused``, ``c_random_host_run_edge``,
       ``c_random_host_abort_edge``, ``c_random_host_bank_sel_edge``
     - seeds tagged ``host``, the abort edge in ``*-host-abort``
   * - A record held while ``m_axis_tready`` is low in a random program, and
       a reset or abort while a lane plays or a record is offered
     - testbench ``c_random_stream_stall``, ``c_random_reset_busy``,
       ``c_random_abort_busy``
     - random seeds
   * - A commit that moves a source of a playing lane, a commit that
       reloads the gate from the old source's word, the gate closing after a
       full drain, a reload by a source word alone, and a clip
     - ``tmg_pd_chk`` ``c_source_moved``, ``c_old_source_reload``,
       ``c_gate_close``, ``c_xt_reload``, ``c_clip``
     - ``dv/unit/pd``, cases ``pd_commit_move``, ``pd_commit_wake``,
       ``pd_flat_top`` and ``pd_clip``
   * - Word and pre-cursor selects of a source that differ
     - ``tmg_xt_chk`` ``c_select_differs``
     - ``dv/unit/pd``
   * - A ``PD_COMMIT`` write taken right after the response to a write, a
       clip in the cycle in which its clear acts, and a refused source
       write
     - ``tmg_host_chk`` ``c_commit_after_response``, ``tmg_host_pd_chk``
       ``c_clip_in_clear``, ``c_refused``
     - directed ``pd_commit_idle``, cases ``pd_clip_timing`` and
       ``pd_refused_source``
   * - A record dropped by the full result FIFO while the stream is stalled,
       and an illegal bundle
     - testbench ``c_random_result_overflow``, ``c_random_illegal``
     - seeds ``*-overflow`` and ``*-illegal``

Results
=======

The figures of this section were measured on this revision, one test or
target at a time, each by the test or make target named. Where a figure needs a
run that was not made on this revision, the target that gives it is named
instead.

Tests
-----

``make test`` runs 345 tests: 12 unit testbenches, 109 top-level cases, 25
directed tests on each build, 165 random seeds, the model's own checks (119)
and eight measured targets. ``bash .ci/run`` on commit c92736d, on a clean
clone with an empty home folder, passed 344 of them. The one failure is
``target/feedback-spent-full``, which is listed in
``dv/known_failing.txt``. The same run gave the coverage, formal and mutant
results of their sections. Its figures of the measured targets are these.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - figure
   * - ``target/feedback``
     - 39 cycles from the last ADC word to the first DAC word with every
       thread busy, 46 for the last of eight simultaneous wakes, and 47 for
       the last of eight that each run ``wait`` and ``brr``
   * - ``target/feedback-spent``
     - 39 cycles for a woken thread without share, shares summing to 56,
       the latest of eight window phases
   * - ``target/feedback-spent-full``
     - 88 cycles for a woken thread that has spent its share of 8, shares
       summing to 64, the latest of eight window phases (known failing)
   * - ``target/share``
     - no thread window below its share (0 of 43,764), at most 2 cycles
       from an event to the first dispatch with up to two wakes at once,
       and 1 to 8 cycles for the first to eighth of eight wakes at once
   * - ``target/share-loops``, ``target/share-loops-small``
     - see Share of threads in loops
   * - ``target/purity``
     - see Purity with the predistorter
   * - ``target/pd-worth``
     - see Worth on a modelled line
   * - ``directed/mem_rate``, ``directed-small/mem_rate``
     - every 256-beat burst, written and read on each memory, moves its
       last beat 255 cycles after its first

``make power`` gives the flop toggles of idle and busy lanes and their
``report_power`` figures, and was not run on this revision.

Random seeds
------------

``dv/tests/random_seeds.txt`` holds 165 seeds, 83 of the large build and 82
of the small one. A seed with two tags is counted under both.

======================= ===== =====
seeds                   large small
======================= ===== =====
untagged                19    19
``load``                17    17
``host``                16    15
``load`` and ``host``   4     4
``overflow``            7     7
``illegal``             6     6
``pd``                  5     4
``rate``                6     6
``frames``              6     6
``tones``               4     3
``loops``               3     3
``tones`` and ``loops`` 1     0
cut by an abort         15    17
cut by a reset          10    10
======================= ===== =====

A seed cut by an abort or a reset is compared with the model after the cut
as well, within the limits given under Random programs. Seeds
``407-host``, ``408-host``, ``409-host-abort`` and ``410-host-reset`` of
each build carry the instruction memory and ``BANK_SEL`` bursts and the
read-back of the ``host`` tag.

A forward load that makes a queued entry late on a sounding lane mutes the
lane from the word output two cycles after the entry leaves the queue, as
for every late entry, and the model follows that rule
(``LATE_MUTE_DELAY`` of 2). The seeds tagged ``load`` place such loads with
probability ``load_sounding``, and case ``load_late_sounding`` places one
on four lanes at once. Case ``late_backlog`` queues ten entries for one
word on a playing lane, two more than the slack lets the queue release on
time, without a load. The two late ones leave the queue in cycle 438, and
the lane mutes from the word of cycle 440, before their word reaches the
DAC in cycle 450. The coverage point ``c_random_load_mute`` marks such a
mute in a random program.

Formal
------

================== ======================================== ======
proof              kind                                     result
================== ======================================== ======
``frame@prove``    k-induction at depth 4                   pass
``frame@bmc``      bounded, depth 12                        pass
``time_order``     k-induction at depth 1, time order       pass
                   equals the sign of the difference
``sched@prove2``   k-induction at depth 24, 2 threads       pass
``sched@prove3``   k-induction at depth 24, 3 threads       pass
``sched@bmc``      bounded, depth 24, 2 threads             pass
``tq@prove``       k-induction at depth 4, 4 entries        pass
``tq@far``         k-induction at depth 4, 4 entries, any   pass
                   insert times
``tq@prove6``      k-induction at depth 4, 6 entries        pass
``tq@bmc``         bounded, depth 14, 8 entries             pass
``xt@prove3``      k-induction at depth 4, 3 lanes          pass
``xt@prove2``      k-induction at depth 4, 2 lanes          pass
``xt@prove8``      k-induction at depth 4, 8 lanes          pass
``host_pd@prove3`` k-induction at depth 4, 3 lanes          pass
``host_pd@prove2`` k-induction at depth 4, 2 lanes          pass
``host_pd@prove8`` k-induction at depth 4, 8 lanes          pass
================== ======================================== ======

The queue proofs run ``tmg_tq`` with its times cut to 10 bits, so that the
timebase wraps every 128 cycles (12 bits and 512 cycles in ``tq@prove6``).
The timebase either steps one word a cycle or, after the load strobe, takes
any word-aligned value. The harness can mark one inserted entry and a later
one in their data fields. The proofs show that no entry leaves before its
release cycle, that the late flag is set exactly when the entry was
inserted in or after its release cycle or leaves after R + 3, that a marked
entry leaves once and is never lost, that a pair leaves in key order, that
no entry left in the queue comes before one released, and that the later of
two marked entries with one key never leaves first. The queue never reads
the data field, so a marked entry stands for any entry, identical copies
included. The bound checker ``tmg_tq_chk`` checks loss, duplicates and the
order of one key in simulation, where entries carry no marks. It watches an
entry that has no copy (same time, thread and payload) in the queue or on
the release ports when it is inserted, counts the copies inserted and
released after it, and requires that the copies live when a follower with
its key is inserted leave ahead of the follower and that no later copy
leaves first. The queue's own invariants are asserted as well: valid
entries first, each entry in order with the one ahead of it, stored late
flags, and the limit registers against the timebase. With them the
properties are inductive at depth 4. The smtbmc engine with Bitwuzla runs
the unbounded proofs and ABC's ``bmc3`` the bounded one.

The proofs run the queue with two entries a gate (``GATE_ENTRIES``), so
that 4, 6 and 8 entries make 2, 3 and 4 groups and every group boundary is
in a proof. The formal model of the gate passes every clock edge. For
every group the harness asserts that each load of a place, an abort and,
for group 0, each load of the release register fall in a cycle with the
group's enable high, and that a group whose enable was low keeps its valid
bits, late flags and entries, and group 0 also the late flags and entries
of the release register. The gate can then remove only edges in which
nothing changes, so the properties above hold for the gated queue.

The order properties need every inserted time to lie within a quarter of
the range of every queued time, since the rule orders times further apart
around a circle. ``tq@prove``, ``tq@prove6`` and ``tq@bmc`` assume this.
``tq@far`` drops the assumption and proves the other properties, which
shows that times too far apart to order still lose and duplicate no
entry.

The frame proofs run ``tmg_frame_mul`` at 8-bit widths against a running
accumulator. They read the formal model of the clock gate, which passes
every edge, and prove as well that the multiplier's gate is open whenever
its partials or product load and that neither changes in a cycle after the
enable was low. The gate therefore changes nothing the phase proof relies
on. The harness can hold the operands back in any cycle, so the gate also
closes.

The crossbar proofs run ``tmg_xt`` with any lane words and any selects in
every cycle, a source that names its own lane or a lane at or above N_OUT
among them, with ``rst_n`` low in the first cycle and free in every later
one. The harness keeps each lane's word of the previous cycle, or zero
after a reset cycle, and the proofs show that:

* every lane's register holds that word, and its flag is set exactly when
  the register is nonzero;
* a lane's register and flag keep their values in the cycle after a zero
  word that found the flag clear;
* each source's word is the register of the lane named by
  ``pd_xt_select_i``, or zero for a disabled source or a lane at or above
  N_OUT, and its nonzero flag agrees with the word;
* each source's pre-cursor sample is sample 0 of the register of the lane
  named by ``pd_xt_source_i``, the set in force, and its source flag is
  set exactly when that lane's word of the previous cycle was nonzero, with
  the same zero cases;
* the word, the pre-cursor sample and both flags of a named lane are its
  register and flag themselves, so no logic but the select lies between
  the crossbar's registers and its outputs.

The register properties make the others inductive. Three lanes are enough
for every case, because the crossbar repeats one piece of logic for every
lane, victim and source, and lanes meet only in the select of a source.
With three lanes, a victim's two sources can name two different lanes other
than itself, the word and pre-cursor selects of a source can differ, and a
name can lie outside the build while it fits the two bits of a lane index
(lane 3), besides names with their upper bits set. ``xt@prove2`` and
``xt@prove8`` run the sizes of the two builds as well.

The register proofs run ``tmg_host_pd`` against a reference of the
register map of the interface manual (Predistorter registers), which the
harness takes from the map and not from the RTL. Any address, data, strobe,
``BREADY`` and clip input is allowed, and a reset in any cycle after the
first. The harness models the write channel of ``tmg_host``: it takes no
write in the first cycle after a reset, one write at a time until its
response is accepted, and holds a ``PD_COMMIT`` write back while the unit
asks. It passes a taken write with whole strobes to the unit unless the
unit refuses it, as ``tmg_host`` does, which ``a_refused_unchanged`` of
``tmg_host_pd_chk`` checks in simulation. The one assumption besides the
reset is the master's, which holds each write presented and unchanged until
it is taken. The proofs show that:

* the refusal is raised exactly for an enabled source that names its own
  lane or a lane at or above N_OUT;
* write and read hits follow the map, and the holes at offsets 0x2C and
  0x3C and lanes at or above N_OUT decode to nothing;
* the shadow sets equal the reference after every cycle, so a refused
  write, or one that hits no register, changes nothing, and a taken write
  changes only its own fields;
* read data equal the reference, ``PD_COMMIT`` reads zero and ``PD_CLIP``
  the clip bits;
* a ``PD_COMMIT`` write is taken exactly in the first cycle in which the
  port would take another write and whose previous cycle already had it
  presented with the port open, and no other write is held;
* the commit pulse comes in the cycle of that handshake with the written
  bits, or with none for a partial strobe, and the shadow sets hold still
  in the next cycle, in which the lanes copy them, so a commit copies
  every write before its own and none after it;
* a clear pulse comes in the cycle after its write, and ``CLIP`` is set in
  the cycle after a clip, held without a clear, cleared by a clear without
  a clip and set by nothing else;
* no enabled shadow source names its own lane or a lane at or above N_OUT.

Three lanes are enough for the same reason as in the crossbar, since every
lane has the same registers, and they give a lane number outside the build
that fits two bits, in an address and in a source's ``LANE`` field, and
commit and clear bits above N_OUT. The copy of the presented set into the
active set is made in ``tmg_pd`` and is not in these proofs. It is asserted
by ``a_commit_copy`` of ``tmg_pd_chk`` in simulation.

The properties of both proofs are also concurrent assertions in
``tmg_xt_chk`` and ``tmg_host_pd_chk``, so simulation checks them too, with
one exception. The checker asserts the fields that a taken write stores,
but not that the other fields of the set stay unchanged, which only the
proof shows.

Coverage
--------

``make coverage`` runs the 334 tests of ``make test`` other than the
model's checks and the measured targets again under Verilator, with one
model of the top level for each build. The counted RTL is every file of
``rtl/tmg_common.f`` but the package and the bound checkers, and no line is
excluded (``dv/coverage_exclude.txt`` holds no range). There are 73 cover
points: 28 in the bound checkers, 3 in the frame unit's testbench and 42 of
the random programs. The line and branch figures and the cover points hit
are written to ``build/coverage/report.txt`` by ``make coverage``. Its run
on commit c92736d, in ``bash .ci/run``, counted 99.5% of the lines (4,261
of 4,281) and 97.9% of the branches (1,006 of 1,028), and hit 73 of 73
cover points.

The model is compiled at ``-O0`` in 16 files, four at a time, so that each
compiler stays under about a gigabyte and both builds' models can be built
side by side. The testbench's mark of a due cover hit is an automatic
variable, because Verilator runs the initializer of a static one once, and
the loop over due marks would then spin without advancing time.

Mutants
-------

``dv/mutants/table.csv`` holds 34 rows on 12 units, 32 active and two
waived with their reasons (rows 02 and 03), the most that the table allows.
The Mutants manual gives the draw and the rows that left the table. Every
unit with a row is in ``MUTANT_UNITS``, so ``make mutants`` runs all 34 and
prints the kills. Its run on commit c92736d, in ``bash .ci/run``, killed
the 32 active rows, and the two waived rows survived.

Formal and elaboration
----------------------

``make formal`` ran its 16 proofs on this revision with the results of the
table under Formal. ``make elab`` passes on both builds. It warns on 195
registers in each build, most of them registers whose value reaches a
clock-gate enable, that the register clocks registers of the same edge,
because the check takes the gate wrapper as a black box and cannot see its
latch. Simulation of the gated lanes and memories is
bit-exact against the model.
