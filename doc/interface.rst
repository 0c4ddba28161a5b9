=====================
tmg interface manual
=====================

tmg is a timed sequencer and signal processor for superconducting-qubit
control. Hardware threads compute operations ahead of time. Every operation
that touches an output or readout lane carries a 48-bit timestamp, and the
lane releases it so that it takes effect at exactly that sample, or flags it
late and drops it. This manual specifies what is seen at the ports and
registers of ``tmg_top``. It is written so that a bit-accurate model and the
tests can be built from it alone.

Builds
======

Both builds are parameter sets of ``tmg_top``.

============== ========================================= ======= =======
parameter      meaning                                   large   small
============== ========================================= ======= =======
``N_OUT``      output lanes                              8       2
``N_RO``       readout lanes                             2       1
``N_THR``      hardware threads                          8       4
``IMEM_DEPTH`` instruction memory, in 128-bit bundles    4096    1024
============== ========================================= ======= =======

Every output lane has 16 frames, two pulse slots and 32 KiB of waveform
memory in two banks. Every readout lane has eight tones and a weight memory
of 1,024 rows.

Ports
=====

The block has one clock, ``clk`` (320 MHz in the reference flow), and one
active-low reset, ``rst_n``. The reset is asserted asynchronously and is
released inside the block through a two-stage reset synchronizer. The block
leaves reset at the second rising clock edge after ``rst_n`` rises, and its
ready outputs can first rise after the third. Until then every ready and
valid output of the block is low, so no port accepts or offers a transfer
while the logic behind it is in reset. All other inputs except ``trig_i``
are synchronous to ``clk``. Each high and each low level of ``trig_i`` must
last at least two cycles of ``clk``. A shorter level can be missed or merged
with the next, and a thread that waits for its edge is then not woken by it.

======================== ====== ============================ ===========================================
port                     dir    width                        description
======================== ====== ============================ ===========================================
``clk``                  in     1                            clock
``rst_n``                in     1                            asynchronous reset, active low
``s_axil_*``             slave  32-bit data, 16-bit address  AXI4-Lite register port
``s_axi_*``              slave  128-bit data, 32-bit addr.   AXI4 memory port, 4-bit IDs
``m_axis_tdata``         out    128                          result record
``m_axis_tvalid``        out    1                            AXI4-Stream valid
``m_axis_tready``        in     1                            AXI4-Stream ready
``m_axis_tlast``         out    1                            always 1, one record per transfer
``dac_data_o[L]``        out    N_OUT x 128                  eight 16-bit samples per output lane
``adc_data_i[R]``        in     N_RO x 56                    four 14-bit samples per readout lane
``trig_i``               in     4                            asynchronous trigger inputs
``sync_i``               in     1                            synchronous timebase load strobe
``timebase_o``           out    48                           current timebase
``irq_o``                out    1                            interrupt, level, active high
======================== ====== ============================ ===========================================

The AXI4-Lite port carries ``awaddr``, ``awprot``, ``awvalid``, ``awready``,
``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``,
``rresp``, ``rvalid`` and ``rready``, and ignores ``awprot`` and ``arprot``.
The AXI4 port carries the same channels without ``awprot`` and ``arprot``,
and with ``awid``, ``awlen``, ``awsize``, ``awburst``, ``wlast``, ``bid``,
``arid``, ``arlen``, ``arsize``, ``arburst``, ``rid`` and ``rlast`` added.
Lock, cache, QoS, region and user signals are not present.

Time
====

Time is counted in DAC samples of 1/2.56 GHz. The timebase is a 48-bit
counter that advances by 8 every cycle, so its low three bits are always
zero. It is 0 after reset and is visible on ``timebase_o``.

The word of a time t is t with its low three bits cleared, and the sample
offset is t[2:0]. A word W corresponds to the cycle in which ``timebase_o``
equals W.

* In the cycle in which ``timebase_o`` equals X, ``dac_data_o[L]`` carries
  samples X to X+7 of lane L, sample X+j in bits [16j+15:16j].
* In the cycle in which ``timebase_o`` equals X, ``adc_data_i[R]`` must
  carry the ADC samples taken at X, X+2, X+4 and X+6, sample X+2j in bits
  [14j+13:14j].

Samples and ADC values are two's complement.

All time arithmetic is modulo 2^48, and the timebase wraps from
2^48 - 8 to 0 like any other step. Two times are ordered by their
difference: a is before b when a - b, taken modulo 2^48 and read as a signed
48-bit number, is negative. A time 2^47 or more samples ahead of the
timebase therefore counts as past. Every comparison of times in the block
follows this rule, among them the queue order, release and lateness, slot
and window ends, timers, and the result times. The rule orders correctly any
two times less than 2^47 samples (about 15 hours) apart.

The host loads the timebase with the value in ``TB_LOAD`` (low three bits
ignored), either at once or at the next ``sync_i`` pulse after arming. With
``TB_CTRL.LOAD_NOW`` the value appears on ``timebase_o`` in the second cycle
after the register write handshake. With ``TB_CTRL.ARM_SYNC``, if ``sync_i``
is high in a cycle in which the block is armed, ``timebase_o`` equals the
load value in the next cycle and the block disarms from the load cycle, so
``sync_i`` held high for several cycles loads once. Chips that share the
clock and ``sync_i`` therefore load identical timebases.

``ARM_SYNC`` arms the block and ``DISARM`` disarms it from the cycle after
the one in which they act (Registers gives the cycle in which a ``TB_CTRL``
write acts). A load takes the ``TB_LOAD`` value that stands at the start of
the cycle in which ``LOAD_NOW`` acts or in which ``sync_i`` is seen while
armed (see Where requests meet for requests in one cycle).

Timebase loads
--------------

A load takes effect in the *load cycle*, the first cycle in which
``timebase_o`` shows the loaded value. It acts the same way whether it moves
the timebase forwards or backwards.

* A queue entry that has not been released is judged against the timebase
  on ``timebase_o`` in every cycle, the load cycle included. It is never
  released before its release cycle and is late when it is still queued
  after R + 3 (see Lane queues). A forward load past its word makes it
  late, and a backward load keeps it waiting.
* A timer follows its rule in Events, wait and result branches with the
  timebase on ``timebase_o``. A forward load past t fires it in the load
  cycle, or three cycles after its arm if that is later, and a backward
  load delays it.
* Thread registers, T, M, pending counts, outstanding counts and the
  latest result bits are not changed. ``tnow`` reads the timebase of its
  dispatch cycle.
* Frame operations released before the load cycle have updated their
  frames.
* Pulses that are playing or that were released before the load cycle are
  cut, and readout windows that are open or accepted are dropped, as
  specified in Timebase loads on an output lane and Timebase loads on a
  readout lane.

Program model
=============

Threads
-------

Each of the ``N_THR`` threads has sixteen 32-bit registers ``r0`` to
``r15``, a program counter, a 48-bit time register T, a 48-bit event time
M, a pending-event count of 4 bits and a state.

======== ======= ===================================================================
state    code    meaning
======== ======= ===================================================================
IDLE     0       never started, or stopped by abort
RUNNING  1       issuing bundles
WAITING  2       asleep in ``wait`` or in a result branch
WOKEN    3       running after a wake, until its first timed operation or next sleep
HALTED   4       executed ``halt``
FAULTED  5       executed an illegal bundle
======== ======= ===================================================================

Writing 1 to ``CTRL.RUN`` starts, within ten cycles of the write handshake,
every thread whose ``THREAD_EN`` bit is set
and whose state is IDLE, HALTED or FAULTED. A started thread begins at its
``THREAD_START`` address with every register reading zero until it is first
written, T = 0, M = 0, a pending count of zero and no outstanding
acquisitions. A thread already RUNNING, WAITING or WOKEN is not affected.
The sequencer is running while any thread is RUNNING, WAITING or WOKEN.

Bundles
-------

A bundle is 128 bits and holds one control operation in bits [127:80] and
one timed operation in bits [79:0]. Bundle n of the program is at byte
address 16n of the instruction memory, bit 0 of the bundle in bit 0 of the
first byte.

Control field, bundle bits [127:80]:

============ ============ =============================================
bundle bits  field        use
============ ============ =============================================
[127:123]    ``op``       control opcode
[122:119]    ``rd``       destination register
[118:115]    ``rs1``      first source register
[114]        ``imm_sel``  second operand is the immediate
[113:112]    reserved     ignored
[111:80]     ``imm``      32-bit immediate, or ``rs2`` in ``imm[3:0]``
============ ============ =============================================

The second operand ``src2`` of an ALU or time operation is ``imm`` when
``imm_sel`` is 1 and register ``imm[3:0]`` when it is 0. For branches,
``src2`` is ``imm[15:0]`` sign-extended when ``imm_sel`` is 1 and register
``imm[3:0]`` when it is 0, and the target bundle address is ``imm[27:16]``.

=============== ===== ==================================================================
operation       code  effect
=============== ===== ==================================================================
``nop``         0     none
``add``         1     rd = rs1 + src2
``sub``         2     rd = rs1 - src2
``and``         3     rd = rs1 & src2
``or``          4     rd = rs1 | src2
``xor``         5     rd = rs1 ^ src2
``sll``         6     rd = rs1 << src2[4:0]
``srl``         7     rd = rs1 >> src2[4:0], logical
``sra``         8     rd = rs1 >> src2[4:0], arithmetic
``mov``         9     rd = src2
``slt``         10    rd = 1 if rs1 < src2 signed, else 0
``sltu``        11    rd = 1 if rs1 < src2 unsigned, else 0
``seq``         12    rd = 1 if rs1 == src2, else 0
``beq``         16    branch if rs1 == src2
``bne``         17    branch if rs1 != src2
``blt``         18    branch if rs1 < src2, signed
``bge``         19    branch if rs1 >= src2, signed
``bltu``        20    branch if rs1 < src2, unsigned
``bgeu``        21    branch if rs1 >= src2, unsigned
``jmp``         22    branch always
``brr``         23    result branch: branch if the latest state bit of readout lane
                      R, tone k equals ``imm[0]``, where the ``rs1`` field itself
                      (not the register it names) holds R in bit 3 and k in bits 2:0
``wait``        24    consume one pending event, or sleep until one arrives
``tnow``        25    T = timebase + sign-extended src2
``tadd``        26    T = T + sign-extended src2
``tfromm``      27    T = M + sign-extended src2
``tabs``        28    T = zero-extended src2
``halt``        30    stop the thread (state HALTED)
``wide``        31    no control operation; bits [119:80] hold the phase of a ``frame``
=============== ===== ==================================================================

The timebase used by ``tnow`` is the value of ``timebase_o`` in the cycle in
which the bundle is dispatched. Arithmetic is modulo 2^32 for registers and
modulo 2^48 for T. Branch targets are absolute bundle addresses, and
execution past the last bundle continues at bundle 0. ``brr`` ignores
``imm_sel``.

Both operations of a bundle read the registers, T and M as they stand
before the bundle. A timed operation in the same bundle as ``tabs`` therefore
uses the old T, and a timed operation in a ``halt`` bundle still takes
effect.

Timed field, bundle bits [79:0]:

============ ============= =================================================
bundle bits  field         use
============ ============= =================================================
[79:76]      ``op``        timed opcode
[75:72]      ``lane``      0 to 7 output lane, 8 + R readout lane R
[71]         ``base_m``    time base is M when 1, T when 0
[70]         ``off_sel``   offset is register ``offset[3:0]`` when 1
[69:52]      ``offset``    signed 18-bit offset in samples
[51:0]       payload       depends on the opcode
============ ============= =================================================

The time of a timed operation is t = base + offset modulo 2^48, where the
offset is the 18-bit field sign-extended, or the register named by
``offset[3:0]`` taken as a signed 32-bit value. The base is T or M as they
stand after every older bundle of the thread.

=============== ===== ==================================================================
operation       code  payload
=============== ===== ==================================================================
``nop``         0     none
``play``        1     [51:48] frame, [47:32] amplitude, [31] amplitude from register
                      ``amplitude[3:0]`` (its low 16 bits), [29:22] envelope row,
                      [21:18] interpolation minus one, [15:0] length in samples
``frame``       2     [51:48] frame, [39:0] frequency; the phase is in bundle bits
                      [119:80] and the control opcode must be ``wide``
``freq``        3     [51:48] frame, [39:0] frequency
``phase``       4     [51:48] frame, [39:0] phase
``vz``          5     [51:48] frame, [47] value from register ``[3:0]``, [39:0] phase step
``acquire``     6     [51:44] tone mask, [43:34] weight start row, [33] no-wake,
                      [15:0] length in words
``timer``       7     none; arms the issuing thread's timer at t
=============== ===== ==================================================================

For ``vz`` from a register, the phase step is the register value in phase
bits [39:8] with bits [7:0] zero. Payload bits not listed are reserved and
ignored.

A bundle is illegal, and has no effect, when any of the following holds:

* the control opcode is 13 to 15 or 29;
* the timed opcode is 8 or above;
* the control opcode is ``wide`` and the timed opcode is not ``frame``, or
  the timed opcode is ``frame`` and the control opcode is not ``wide``;
* a ``play`` names a lane that is not an output lane of the build;
* ``frame``, ``freq``, ``phase`` or ``vz`` names a lane that is neither an
  output lane nor a readout lane of the build, or names frame 8 or above on
  a readout lane;
* an ``acquire`` names a lane that is not a readout lane of the build, or
  has a tone mask of zero or a length of zero;
* a ``play`` has a length of zero;
* a branch, ``jmp`` or ``brr`` target is ``IMEM_DEPTH`` or above;
* a ``brr`` names a readout lane that is not in the build;
* a ``wait`` or ``brr`` bundle has a timed operation other than ``nop``.

An illegal bundle puts its thread in the FAULTED state and sets the thread's
``ILLEGAL`` fault, which reads set from the fourth cycle after the bundle is
dispatched. Nothing of it, and nothing of any later bundle of that thread,
reaches a register, a queue or a timer.

Events, wait and result branches
--------------------------------

Event sources are numbered as follows, and ``THREAD_WAKE`` has one bit per
source.

=========== ======================================
source      event
=========== ======================================
8R + k      result of tone k on readout lane R
16 + i      rising edge on ``trig_i[i]``
20          the thread's own timer
=========== ======================================

Every event whose source bit is set in a thread's wake mask adds one to that
thread's pending count, with two exceptions. A result of an ``acquire``
whose no-wake bit is set is not posted to the thread that issued it, and a
timer is only posted to its own thread. Several events in one cycle add
their number. The count saturates at 15. An event that finds the count at 15
is lost and sets the thread's ``EVENT_OVERFLOW`` fault, which reads set from
the second cycle after the event is posted. The lost event's time is still
recorded as the latest event's (see below), so the next ``wait`` loads it
into M. The thread keeps running. When a ``wait`` consumes an event in the
cycle in which new events arrive, the consume is applied first and the
saturation after it.

Each thread also records the time of the latest event posted to it. For a
result it is the result time M of the window, for a timer it is the armed
time t, and for a trigger it is the value of ``timebase_o`` when the
synchronized edge is seen. For a ``trig_i`` rise first sampled high at the
end of the cycle in which ``timebase_o`` equals X, that time is X + 16. A
trigger edge is posted in the second cycle after the one in which
``timebase_o`` shows its time (X + 16). When
several events are posted in one cycle, the latest time among them is
recorded.

``wait`` with a nonzero count decrements it and loads M with the recorded
time. With a zero count the thread sleeps (WAITING) until an event is
posted, then decrements the count, loads M and becomes WOKEN. An event that
arrives in the cycle in which the thread's ``wait`` is examined is counted,
and the ``wait`` completes either in that cycle or in the next.

An ``acquire`` adds one to an outstanding count per tone in its mask, kept
per thread, readout lane and tone. The result of that tone, or the drop of
the acquisition, subtracts one. ``brr`` waits (WAITING) while the issuing
thread has an outstanding acquisition on its tone. When the count is zero
it reads the latest state bit of the tone, loads M with the time of that
result, and branches. A ``brr`` that slept becomes WOKEN when it resolves.
A ``brr`` on a tone that never produced a result reads 0 with a time of 0.
At most seven acquisitions per thread and tone can be outstanding, and an
eighth waits to issue. A start clears the thread's outstanding counts, and a
result of an acquisition from before the start does not take a count below
zero. Queue entries of a thread stay queued across its restart.

``wait`` and ``brr`` never resolve while an older bundle of the same thread
is still in flight, so a ``wait`` on a path that is later found to be
mispredicted never consumes an event.

The timer of a thread is armed by ``timer`` at time t in cycle A, two
cycles after the bundle is dispatched. It is not a queue entry, so its lane
field is ignored. The timer fires, and its event is posted, in the first
cycle from A + 3 on in which the word of t is not after ``timebase_o``. It
therefore fires in the cycle in which ``timebase_o`` reaches the word of t,
or in A + 3 if that word is reached earlier. Arming again replaces the
time. The previous time fires only if this rule lets it fire in or before
the cycle of the new arm, and is dropped otherwise, even when its word has
already been reached.

Scheduling
----------

Each thread has a share s of 0 to 64 issue slots per aligned 64-cycle
window. Windows are counted from reset and from each abort. The first cycle
after reset is window cycle 0, and the cycle after the one in which an abort
acts is window cycle 0 of a new window. The shares in force during a window
are those whose write handshake falls at least two cycles before its first
cycle. A share write whose handshake is in the last cycle of a window, or in
the cycle in which an abort acts, therefore takes effect one window later.
The first window after reset has every share at zero. The round-robin
pointer below points to thread 0 after reset and is kept through an abort.
Each thread has a charge counter c that is zero at the start of every
window.

At window cycle k, a thread is *owed* while c < ceil(s (k + 1) / 64). A
thread is *eligible* when it is RUNNING or WOKEN, the head of its
instruction window is available, its timed operation has room in its lane
queue (see below), and, for an ``acquire``, none of its tones is at seven
outstanding. A thread wakes when it leaves WAITING for WOKEN. Each cycle
the scheduler dispatches one bundle, from the first non-empty class below.

1. eligible WOKEN threads with c < s that have dispatched no bundle since
   they woke, lowest thread number first;
2. eligible WOKEN threads with c = s that have dispatched no bundle since
   they woke, lowest thread number first, within the spare slots;
3. the other eligible WOKEN threads with c < s, lowest thread number first;
4. eligible owed threads, in round-robin order;
5. the other eligible WOKEN threads with c = s, lowest thread number first,
   within the spare slots;
6. eligible threads with c < s, in round-robin order;
7. any eligible thread, in round-robin order.

Classes 4, 6 and 7 share one round-robin pointer, which after every
dispatch, in any class, points to the thread after the one that
dispatched. Classes 2 and 5 serve woken threads that have used their
share, so that their feedback does not wait for the threads that are
merely below their share. A window has 64 minus the sum of the shares in
force as spare slots. A dispatch in class 2 or 5
while an eligible thread has c < s uses one of them, and once none is left
the two classes are served only while no eligible thread has c < s. Every
cycle in which some eligible thread is below its share therefore goes to a
charged dispatch or to a spare slot, which is what keeps the shares whole
although classes 1 to 3 come before the owed threads. A fresh woken thread
with c = s needs only its first dispatch for its timed operation, so class
2 comes right after the fresh threads with share left.
A dispatch by a thread with c < s adds one to c, and a dispatch in class 2
or 5 adds nothing. Because the shares sum to at most 64, a thread that stays
eligible through a window issues at least s bundles in it. This also holds
for a RUNNING thread that waits only for its own instruction reads, in a
loop with one or two taken branches a pass and every branch predicted
right. A bundle that
holds only ``wait`` or only ``brr`` (with a ``nop`` timed operation)
completes in the scheduler without taking a
dispatch slot. Any number of threads can complete such bundles in one
cycle, and each of them can dispatch its next bundle in the cycle after
its completion. A WOKEN thread returns to RUNNING when it dispatches a
bundle with a timed operation other than ``nop``.

Control flow follows a static prediction. Unconditional branches and
backward branches are predicted taken, forward branches not taken. A
mispredicted branch discards the younger bundles of its own thread, which
then have no effect. Other threads are not affected.

Each thread holds up to four bundles ahead in its instruction window. One
read a cycle serves all threads. A read brings the bundle at the thread's
fetch address and the one after it, at either alignment, or only the first
when that is a taken branch, and a branch to itself fills two entries. A
thread is read while its window and its read in flight leave room for one
bundle. Restarts come first, then target buffers, then owed threads with
the emptiest window first, then the other threads by window level with
nonzero shares first. Each thread's latest taken branch steers its next
read, and a read after a taken branch that is not the latest one is lost.
The instruction memory takes its clock through a gate, so both of its
banks are clocked only in a cycle with a fetch read or a host access, and
in synthesis only the row of macros that each bank addresses, bank 0 one
row later for a pair that starts on an odd bundle.

The target of the first ``brr`` in a window is read into a target buffer
while the ``brr`` waits, and the ``brr`` does not complete before its
target is there. A taken ``brr`` therefore needs no refill and dispatches
its target in the cycle after it completes, whatever the number of threads
that complete a ``brr`` in that cycle. A mispredicted branch of the
``beq`` group is found in the cycle after its dispatch, and the read of the
right path goes ahead of every other read, so the first bundle of that
path dispatches 5 cycles after the branch at the earliest. At most one
branch dispatches per cycle, so these refills never wait for each other.

A WOKEN thread with c < s that stays eligible dispatches its first bundle
within 4 cycles of the cycle in which the event that woke it is posted,
which is C + 14 for a result with its last ADC word in cycle C (see Feedback
latency), unless more than four threads wake within those 4 cycles (see
Known limits).

Lane queues
===========

Every output and readout lane has a 32-entry timestamp queue. Entries are
kept in order of time, then thread number, then insertion. A new entry is
placed directly ahead of the first queued entry that it comes before, by
time and then thread, or at the end when there is none. While the times in
a queue lie within 2^46 samples of one another this gives exactly that
order. Times further apart still get one place each, so no entry is lost or
duplicated. Each queue reserves two entries for every thread of the build
and shares the rest. A
thread's timed operation can issue to a lane only while the thread has fewer
than two entries there, or the shared part has room, counting entries in
flight. A thread that fills a lane far ahead therefore never locks another
thread out of it.

Insertion is ``INSERT_DELAY`` = 2 cycles after dispatch. An entry with time
t has word W and release cycle R, the cycle in which ``timebase_o`` equals
W - 168 (21 cycles before its word) on an output lane and W - 128 (16 cycles
before it) on a readout lane. Output lanes lead by 5 cycles more because
their words pass through the predistorter (see Predistortion). The queue
releases nothing before R.
From R on it releases up to two head entries per cycle, in queue order. An
entry whose release cycle has come therefore waits behind a head whose
release cycle has not, which a timebase load can bring about. The release
slack S is 3. An entry is *late* when it is inserted in or after its
release cycle, or is still in the queue after cycle R + 3. Late entries
leave the queue through the same two release places per cycle. A timed
operation dispatched in the cycle in which ``timebase_o`` equals X is
therefore on time when W - X, read by the rule of the Time section, is at
least 192 on an output lane or 152 on a readout lane, and late otherwise,
provided that the queue is not backed up and no load comes between. Up to
2(n + 3) entries can fall in any n consecutive words of one lane and all be
released on time.

A late entry is dropped, sets the lane's ``LATE`` fault and mutes the lane,
except that a late frame operation still updates its frame. It does so in
the order in which entries leave the queue, so it changes the state left by
every entry that left before it, including one with a later time. A ``play``
or ``acquire`` that leaves the queue after it starts from the updated frame.
A pulse or window whose entry left the queue before it keeps its phases,
since a late frame operation retunes no slot and no tone. An on-time frame
operation that retunes such a pulse or window later gives it the frame's new
state, the late change included. A late ``acquire`` is dropped and clears
its outstanding marks. An entry inserted late leaves the queue in the cycle
after its insertion when at most one entry is ahead of it in its insertion
cycle, and otherwise behind those entries, two a cycle. The ``LATE`` fault
of a late ``play`` dispatched in cycle d that meets no other entry therefore
shows in ``LANE_FAULT`` from cycle d + 5 (see Mute, faults and unmute).

Output lanes
============

Frames
------

Each output lane has 16 frames. A frame holds a 40-bit frequency F (signed,
turns per sample, so a frequency f in hertz is F = round(f / 2.56e9 x
2^40)), a 40-bit phase P in turns and a 48-bit reference time t_ref. All
are zero after reset and abort. The phase of a frame at sample s is

   phi(s) = P + F x (s - t_ref)   modulo 2^40

where s - t_ref is taken modulo 2^48 and only the low 40 bits of the
product are kept. Frame operations at time t change the frame as follows.

============ =============================================================
operation    new state
============ =============================================================
``frame``    F = frequency, P = phase, t_ref = t
``freq``     P = phi(t) with the old state, t_ref = t, F = frequency
``phase``    P = phase, t_ref = t
``vz``       P = P + step, F and t_ref unchanged
============ =============================================================

``freq`` is therefore phase-continuous, and ``vz`` is an exact phase step.
A frame operation takes effect at sample t. Samples before t use the state
before it and samples from t on use the state after it. Several frame
operations on one frame at one time apply in queue order. Frames keep their
state without toggling while idle.

Pulses and slots
----------------

``play`` at time t starts a pulse of N = length samples at sample t on its
frame, from envelope row A, with interpolation L = interpolation minus one
plus 1 (1 to 16) and amplitude a. Each output lane has two slots. The lane
processes its entries in queue order. A ``play`` takes the lowest-numbered
slot that is free at sample t, where a slot whose previous pulse ends
before sample t is free. A slot is busy from the pulse's first sample
through its last, t + N - 1. A slot forgets its pulse in the first cycle
in which that last sample is before ``timebase_o`` + 40. No slot rule below can
involve a forgotten pulse for an entry that is on time, so this only keeps
a pulse more than 2^47 samples old from counting as busy again.

A frame operation at time t on frame f *retunes* every slot that is playing
a pulse on frame f at sample t, at that sample. A retune by an operation
that comes after the ``play`` in queue order at the pulse's own start sample
also counts. A pulse start and a retune are each a *change* of the slot.

The lane raises its ``COLLISION`` fault and mutes when any of the following
holds. The offending ``play`` is dropped, and frame state is updated as
usual.

* a ``play`` finds both slots busy at its first sample;
* a slot would take a third change within one word (the frame operation
  still updates its frame, and the slot is not retuned);
* a ``play`` would start on a slot less than 32 samples after the first
  sample of the previous pulse on that slot (the envelope spacing rule).
  The rule applies to the slot chosen above. The ``play`` does not move to
  the other slot.

Envelope memory and banks
-------------------------

Each output lane has two 16 KiB waveform banks. A bank holds 4,096 points
of 32 bits, point p at byte 4p of the bank, I in bits [15:0] and Q in bits
[31:16], as signed 16-bit values. Sixteen points form a row, so a bank has
256 rows. A pulse reads its envelope from the lane's active bank. Its
points are e[k] = point (16A + k) modulo 4096.

Bank 0 is active after reset, so software loads bank 1 first and selects
it, after which bank 0 can be loaded. The host selects a bank by writing
``BANK_SEL``, and the request acts from the cycle after the write's
handshake. When the request differs from the active bank, a swap is
pending. The lane computes a word 13 cycles before it reaches
``dac_data_o`` (8 cycles to its mixer and 5 through the predistorter), so a
request that acts in cycle r is first judged on the word output in cycle
r + 13, and the words output before it keep the bank they were computed
with. The swap takes effect at the first word from that
one on in which both slots of the lane are idle in all eight samples and no
pulse starts in the next two words. A pulse always reads the bank that was
active at its first sample.

A swap whose word is on ``dac_data_o`` in cycle S is made in cycle S - 13,
when the lane computes that word. From cycle S - 12 on, ``BANK_STATUS`` shows
the new bank with no swap pending (for a read whose address handshake is in
that cycle or later), and waveform beats that access the old bank in that
cycle or later are taken (see Host memory port for the access cycle).

Output sample
-------------

For sample s of lane L, each busy slot plays pulse sample n = s - t of its
pulse. With p = n div L and r = n mod L, the interpolated point is, for I
and Q separately,

   v = e[p] + (((e[p+1] - e[p]) x W(L, r) + 2^14) >> 15)

where the difference is a 17-bit signed value, >> is an arithmetic shift,
and W(L, r) = r x RECIP(L) with RECIP(L) = round(2^15 / L), rounding half
up. The table of RECIP is:

=== ====== === ====== === ====== === ======
L   RECIP  L   RECIP  L   RECIP  L   RECIP
=== ====== === ====== === ====== === ======
1   32768  5   6554   9   3641   13  2521
2   16384  6   5461   10  3277   14  2341
3   10923  7   4681   11  2979   15  2185
4   8192   8   4096   12  2731   16  2048
=== ====== === ====== === ====== === ======

The amplitude a is signed Q1.15. The scaled point is

   u = sat16((v x a + 2^14) >> 15)

where sat16 clamps to -32768 to 32767. The slot's phase is the phase of
its frame at sample s, theta = phi(s), and the NCO gives (cos, sin) =
NCO(theta) as below. The lane output is

   y(s) = sat16((sum over busy slots of (u_I x cos - u_Q x sin) + 2^16) >> 17)

and y(s) = 0 when no slot is busy. This is the lane's mixer output. The
mixer word is zero while the lane is muted or its ``LANE_EN`` bit is clear,
and it reaches ``dac_data_o`` through the predistorter 5 cycles after the
mixer (see Predistortion). Mutes and ``LANE_EN`` act on mixer words, so
they show on ``dac_data_o`` 5 cycles after they act.

NCO
---

The NCO maps a 40-bit phase theta to an 18-bit signed cosine and sine.
Let q = theta[39:38] (quadrant), i = theta[37:29] (table index) and
r = theta[28:0]. The quarter-wave table has 512 entries

   S[k] = round((2^17 - 1) x sin(2 pi (k + 0.5) / 2048)),  k = 0 to 511

rounding half away from zero. With d the signed 16-bit value
{~r[28], r[27:13]} (the distance from the table point in units of 2^-16 of
a step) and KD = 51472,

   e    = (d x KD) >> 16
   s0   = S[i]
   c0   = S[511 - i]
   sinq = s0 + ((c0 x e + 2^23) >> 24)
   cosq = c0 - ((s0 x e + 2^23) >> 24)

with arithmetic shifts, and both results clamped to -131071 to 131071. The
quadrant then gives

==== ========= =========
q    cos       sin
==== ========= =========
0    cosq      sinq
1    -sinq     cosq
2    -cosq     -sinq
3    sinq      -cosq
==== ========= =========

Clock gating
------------

The register groups of an output lane take their clock through clock gates.
A gate passes the clock in the cycles listed below, which include every
cycle in which a register of its group loads, and in reset. Each enable is
a register, a few registers of the same clock combined by an OR or an AND,
or a port driven from a register, so it adds nothing to the clock period,
and no pipeline changes its latency.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - gate
     - registers
     - clock runs
   * - queue, one per group of eight entries
     - the entries of the group, and for the first group the release
       register
     - while the group's first entry is held, in a cycle in which an insert
       can reach the group, and in an abort
   * - frame unit, one per bank
     - front stage and frame state, the two closed-form multipliers, slot
       data, the three phase stages, the phase state, and per channel the
       pending changes and the word register
     - in a cycle in which an entry, an operand, a change or a word enters
       the bank, and in an abort
   * - NCO, one per slot
     - running phase and frequency, the five NCO stages
     - in a cycle in which the slot's word is active, and while that word
       is in the five stages
   * - envelope, one per slot
     - pulse parameters, stream ring, next-pulse row pair, sample select and
       operand registers, the three interpolation stages
     - in a cycle in which the slot's word is active or its pulse continues,
       in the four cycles after such a cycle, and in a cycle in which a
       waveform read of the slot returns
   * - envelope control, one per slot
     - the slot's fetch, ring and flight control and the valid bits of the
       slot and interpolator
     - while the slot or its reads are busy, in the five cycles after, in a
       cycle with an announced prefetch or a cut word, and in an abort
   * - mixer
     - products and the lane sum
     - from the first cycle with a valid envelope sample through the second
       cycle after the last
   * - mixer word
     - the register of the mixer word that the predistorter takes
     - while a word of a pulse reaches it, and in an abort
   * - memory port read data
     - the register that holds the data of a waveform read beat for the
       host memory port
     - in the cycle after the access of a read beat that is not refused

An idle lane therefore clocks none of these groups, except the memory port's
read data for host reads. What stays on the free clock is its timebase copy,
the queue's limits, which are judged again in every cycle, and a few hundred
flags, valid bits and fault bits (the Implementation manual, Clock gates of
the lanes). The NCO takes five cycles (``NCO_LAT``), the envelope five
(``ENV_LAT``) and the mixer two (``MIX_LAT``).

Each waveform memory (one per bank and half) also takes its clock through a
gate. Its clock runs only in a cycle in which the memory is read for the
slots or accessed by the host. The gate's enable is the memory's request,
which is combinational and is latched by the gate before the rising edge,
so accesses, their cycles and the read data are the same as on the free
clock. An idle lane's waveform memories take no clock except for host
accesses. The read data of a beat stay in their register until the next
read beat that is not refused, and the beat's ready and error answers are
registers on the free clock.

Mute, faults and unmute
-----------------------

``LATE`` and ``COLLISION`` are sticky. A collision of any kind mutes the
lane from the word of the offending entry, and ``COLLISION`` reads set from
the cycle of that word's mixer word, 5 cycles before the word is on
``dac_data_o``. A late entry raises ``LATE`` in the cycle after it leaves
the queue, so ``LANE_FAULT`` shows it from the second cycle after it leaves,
and the lane mutes from the mixer word of that cycle, which is on
``dac_data_o`` 5 cycles later. This can come before the late entry's own
word, and then also silences the words of earlier pulses up to it. Writing
one to a lane's fault bits clears them. The lane then unmutes at the first
mixer word in which no fault bit is set and both slots are idle in all eight
samples, so the DAC never receives a pulse from its middle. While muted the
lane keeps processing its queue, so frames, slots and banks stay in step.
``MUTED`` follows the mixer words, so it reads set from the cycle of the
first muted mixer word, 5 cycles before that word is on ``dac_data_o``, and
reads clear from the cycle of the first unmuted one.

Timebase loads on an output lane
--------------------------------

Let L be the load cycle. The words on ``dac_data_o`` in cycles L to L + 13
were computed before the load, those of L + 5 to L + 13 as the mixer words
of cycles L to L + 8. They are exactly the words the lane would have output
without it, with every pulse start, retune and pulse end that falls in
them, except for a mute. A queued entry that a forward load makes late
leaves the queue in the load cycle or later, and the lane then mutes as
given in Mute, faults and unmute, from the mixer word of the second cycle
after it leaves, which can be one of these words.

The word of an entry is placed in a cycle by the count under which the
entry was released: it is output in the cycle in which that count would
have shown the word on ``timebase_o``. For a single load the word of cycle
L + 14 in the old count is T + 112, where T is the value that
``timebase_o`` would have shown in cycle L, which is its value in cycle
L - 1 plus 8.

From the word of cycle L + 14 on the lane plays only pulses released in or
after cycle L. Every pulse released before L is cut after the word of cycle
L + 13. A pulse that is still playing then stops, and a released ``play``
whose first sample falls in cycle L + 14 or later never starts. The mixer
words from that of cycle L + 14 are therefore zero until a pulse released in
or after L starts. Such a pulse is on time only from the word of cycle
L + 18 on, so the mixer words of cycles L + 14 to L + 17 are always zero.
On ``dac_data_o`` the words of cycles L + 14 and L + 15 can still carry the
predistorter's response to the words before the cut, unless the lane is
muted, and the word of L + 17 the pre-cursor response to a pulse that
starts in the word of L + 18. Loads that follow each other closely cut in
the same way, each the pulses released before it, so a pulse plays at most
up to the word of cycle L + 13 of the first load after its release.

An entry released before L whose word falls in cycle L + 14 or later raises
no ``COLLISION``. Its ``play`` takes no slot, and its frame operation
retunes no slot but still updates its frame. Entries released before L
with earlier words are processed as without the load, ``COLLISION``
included. A load sets the lane's ``LATE`` fault when it cuts a pulse that
is still playing in the word of cycle L + 14 or has not started by then, or
an entry whose ``COLLISION`` it suppresses. The fault is raised in cycle
L + 8, so ``LANE_FAULT`` shows it from cycle L + 9 and the lane mutes from
the mixer word of that cycle, which is the word on ``dac_data_o`` in cycle
L + 14, the first word cut. A late entry raises ``LATE`` in the cycle after
it leaves the queue, as without a load.

Entries released in or after L find both slots free. Slot choice, change
counts, the envelope spacing rule and retunes take only pulses released in
or after L into account. Frames keep their state across the load, frame
operations released before L apply before every entry released from L on,
and the phase of a sample after the load follows the formula of Frames
with the stored t_ref.

Bank swaps are judged on the words of cycles L to L + 13 as without the
load, so a pulse that the load cuts still holds a pending swap on such a
word when it plays in that word or would start in one of the next two. From
the word of cycle L + 14 on, no pulse released before L holds a swap, and a
swap that is pending at that word takes effect there.

Predistortion
=============

Each output lane has a predistorter (``tmg_pd``) between its mixer and its
DAC port. It corrects the lane's own line response with a 16-tap FIR over
the lane's sample stream and cancels crosstalk from up to two other lanes
with a 4-tap FIR over the stream of each. The crossbar ``tmg_xt`` at the top
registers every lane's mixer word and hands each lane the words of its two
sources.

Sample rule
-----------

The mixer words of a lane reach its predistorter one a cycle. Word w is the
mixer word of cycle c, after the lane's mute, ``LANE_EN`` and abort, and its
output word Y(w) is on ``dac_data_o`` in cycle c + 5. Samples are numbered
in that order, whatever timebase loads do, so sample n of the own stream,
x(n), is sample n mod 8 of word floor(n / 8), and a1(n) and a2(n) are the
samples of the two sources numbered the same way. Sample j of a word is in
bits [16j+15:16j], with j = 0 the earliest, as a signed 16-bit value.

Every coefficient is a signed 16-bit Q2.14 value, so its value is the
integer divided by 2^14 and lies in [-2, 2). For sample s = 8w + j of Y(w)
the full-precision sum is

   S(s) = sum(k = 0 to 15) h_k x(s + 4 - k)
          + sum(k = 0 to 3) g1_k a1(s + 1 - k)
          + sum(k = 0 to 3) g2_k a2(s + 1 - k)

with every product and sum exact. The own filter therefore has four
pre-cursor taps (h0 to h3) and its main tap is h4, and each source filter
has one pre-cursor tap (g1_0 and g2_0). The output sample is

   y(s) = sat16(floor((S(s) + 2^13) / 2^14))

where sat16 clamps to -32768 to 32767. A sample that sat16 changes is
clipped. When word w is muted or disabled, every sample of Y(w) is zero
and none of them counts as clipped.

A source sample a(n) is zero in each of these cases:

* the source is disabled in the set that the output word uses;
* the lane's own word floor(n / 8) is muted or disabled, so the words next
  to a muted word take no source samples from under it;
* n lies before the source's history boundary (see Coefficient sets);
* n lies before the end of a reset.

A source sample is the named lane's mixer word, after that lane's own mute,
``LANE_EN`` and abort, never its predistorted word, so a muted or disabled
source adds nothing, and two lanes can name each other without a loop. Own
samples before the end of a reset are zero too.

Under the identity set (h4 = 0x4000, every other coefficient zero, both
sources disabled), ``dac_data_o`` carries the mixer word of five cycles
earlier bit for bit.

Latency and lead
----------------

The predistorter adds 5 cycles from the mixer to ``dac_data_o`` whatever
the coefficients. The own stream waits one word for its pre-cursor samples,
a source word comes one cycle later again through the crossbar's register,
and products, sum, rounding, saturation and the zeroing take three more.

Output lanes therefore release their entries 5 cycles earlier than
readout lanes (see Lane queues), and the shortest delay after M grows by 5
cycles (see Feedback latency).

Coefficient sets
----------------

Every lane has a shadow set in host registers and an active set in its
predistorter. A set holds h0 to h15 and, for each of the two sources, an
``ENABLE`` bit, a ``LANE`` field and g_0 to g_3. Reads return the shadow
set, and only the active set acts on samples.

A ``PD_COMMIT`` write with its handshake in cycle h acts in cycle k = h + 1
and copies the whole shadow set of each lane whose bit is one into its
active set. Every word on ``dac_data_o`` in cycle k + 4 or later is computed
with the new set, own and source taps alike, and every earlier word with
the old set. The boundary is a cycle, not a time, so a timebase load between
the commit and its word does not move it.

For a source whose ``LANE`` or ``ENABLE`` the commit changes, the word on
``dac_data_o`` in cycle k + 4 is the source's history boundary. From that
word on, the source's samples before the boundary's first sample are zero
and its samples from there on are those of the new lane. The last word of
the old set still takes its pre-cursor sample from the old lane. A commit
that changes only coefficients keeps the source's history. Two commits of
one lane act at least two cycles apart, since the register port takes one
write every second cycle.

Clipping
--------

A clipped sample in a word that is neither muted nor disabled sets the
lane's bit in ``PD_CLIP``. ``CLIP`` is sticky, raises ``irq_o`` through
``IRQ_EN`` bit 4 as the fault groups do, and neither mutes the lane nor
counts as a fault. When the clipped word is on ``dac_data_o`` in cycle c,
``PD_CLIP`` reads the bit from cycle c + 1, and ``irq_o`` rises in
cycle c + 2.

Reset and abort of the predistorter
-----------------------------------

``rst_n`` loads the identity into the shadow and active sets of every lane,
and clears ``CLIP`` and the sample history. ``dac_data_o`` is zero from the
first cycle of the reset through the fifth cycle after its end, and the
mixer words from before its end count as zero in every later word. An abort keeps both sets and the sample history. The lane
zeroes its mixer words itself, so the response to its last words runs out
on ``dac_data_o`` within the sixteen cycles that Reset and abort gives.

Clock gate and idle lanes
-------------------------

The predistorter's data registers, the output register included, take their
clock through a gate whose enable is a counter. The counter is loaded with
7 in a cycle with a nonzero own mixer word, in a cycle in which the crossbar
delivers a nonzero source word for an own word that is neither muted nor
disabled, in a cycle in which an abort acts and during reset, and otherwise
counts down to zero. In a commit cycle k the old source's mixer word of
cycle k - 1 may load it too when that word is nonzero, because the old
set's last word still takes its pre-cursor sample from the old source. The
gate passes the clock in a cycle with a nonzero own or source word, during
reset, and while the counter is above zero. It is closed from the eighth
cycle after the last load, with every gated register at zero. A load by an
abort alone opens the gate from the next cycle, so an idle lane takes the
clock for seven cycles after an abort. A muted or disabled word counts as
zero on every input, so the gate of a muted lane closes after seven cycles.
Unlike the gates of Clock gating, the enable is formed in the same cycle,
from registered terms alone: the lane's mixer word, zero flags and counter,
abort, reset, and the crossbar's nonzero flags of the delivered source word
and of the source of the pre-cursor sample.

A lane is idle when its own slots are idle and its sources are disabled or
idle. An idle lane takes no clock in its predistorter. A lane that cancels a
playing neighbour drives a signal and is not idle.

Predistorter registers
----------------------

============================ ============== ===== =================================================
address                      name           type  fields
============================ ============== ===== =================================================
0x064                        ``PD_COMMIT``  WO    [N_OUT-1:0] write one to commit lane L's shadow
                                                  set, reads zero
0x068                        ``PD_CLIP``    W1C   [N_OUT-1:0] CLIP of lane L, sticky
0x400 + 64L + 4k, k = 0 to 7 ``PD_TAP``     RW    [15:0] h(2k), [31:16] h(2k+1)
0x420 + 64L                  ``PD_SRC1``    RW    [3:0] LANE, [8] ENABLE of source 1
0x424 + 64L                  ``PD_XT1_LO``  RW    [15:0] g1_0, [31:16] g1_1
0x428 + 64L                  ``PD_XT1_HI``  RW    [15:0] g1_2, [31:16] g1_3
0x430 + 64L                  ``PD_SRC2``    RW    [3:0] LANE, [8] ENABLE of source 2
0x434 + 64L                  ``PD_XT2_LO``  RW    [15:0] g2_0, [31:16] g2_1
0x438 + 64L                  ``PD_XT2_HI``  RW    [15:0] g2_2, [31:16] g2_3
============================ ============== ===== =================================================

Every shadow register is zero after reset except ``PD_TAP`` at
0x408 + 64L, which is 0x0000_4000 (h4 = 1.0). A ``PD_SRC1`` or ``PD_SRC2``
write with ``ENABLE`` set whose ``LANE`` names the lane itself or a lane at
or above N_OUT gets SLVERR and leaves the register unchanged. With
``ENABLE`` clear the ``LANE`` field is kept and unused. Offsets 0x2C and 0x3C
of each lane, and lanes at or above N_OUT, get DECERR. Shadow registers read
back from h + 1. ``PD_CLIP`` clears act in h + 1 and the bits read zero from
h + 2, and a clip in the cycle in which its clear acts keeps the bit set.

Requests that meet on the predistorter
--------------------------------------

=============================================== ================================================================
case                                            outcome
=============================================== ================================================================
Shadow write and commit                         a commit copies every shadow write whose handshake came before
                                                its own and none after it
Refused shadow write before a commit            the register is unchanged and the commit copies it unchanged
Commit of several lanes in one write            all of them change at the same word
Shadow write in the cycle of its commit         cannot happen, because the port takes one write every second
                                                cycle, so a shadow write whose handshake follows the commit's
                                                goes to the next commit
Commit while the lane is muted or disabled      the new set and any history boundary apply from the commit's
                                                word, and the muted words stay zero
Commit in the cycle in which a mute acts        the commit takes effect at its word as usual, and the words that
                                                the mute zeroes stay zero
Commit and abort                                they act in different cycles, and the abort neither undoes nor
                                                delays the commit
Commit and fault clear                          they act in different cycles and are independent. The unmute
                                                acts on the mixer words and shows on ``dac_data_o`` 5 cycles
                                                later
Two lanes naming each other                     allowed, as are both sources of a lane naming one lane
Source naming a muted, disabled or idle lane    its samples are zero
Clip in the cycle in which its clear acts       ``CLIP`` stays set
=============================================== ================================================================

Readout lanes
=============

Each readout lane has its own queue, eight tone frames (frames 0 to 7 of
lane 8 + R, with the same state and operations as output frames) and one
integration window at a time.

``acquire`` at time t starts a window at word w0, the word of t (the sample
offset is ignored). The window covers ``length`` words w0, w0 + 8, and so
on, and its result time is M = w0 + 8 (length - 1), the time of its last ADC
word. An ``acquire`` whose first word is not after the last word of the
lane's current or accepted window is dropped, clears its outstanding marks,
and sets the lane's ``COLLISION`` fault, which reads set from the ninth
cycle after the acquire's release cycle. Back-to-back windows, with w0 one
word after the previous M, are accepted. A readout lane holds every window
it accepts. Windows do not overlap and an ``acquire`` leaves the queue at
most 16 cycles before its first word, so at most 17 windows are open or
accepted at once, and no ``acquire`` is refused for lack of room. The lane
forgets a window in the first cycle in which its last word is before
``timebase_o``, as a slot forgets its pulse.

An on-time frame operation on a tone frame acts from its own sample in every
word of a window, the first word included, whatever its queue order relative
to the ``acquire``. A late one acts only on windows whose ``acquire`` leaves
the queue after it (see Lane queues). A tone takes any number of frame
operations in one word, and ``COLLISION`` of a readout lane is raised only
by an ``acquire`` as above.

For every tone k in the mask and every word X of the window, with ADC
samples x_j at X + 2j,

   theta_j = phi_k(X + 2j)
   (c_j, s_j) = NCO(theta_j)
   dI = (sum_j x_j c_j + 2^15) >> 16
   dQ = (sum_j -x_j s_j + 2^15) >> 16

dI and dQ are 18-bit signed. With word index n = (X - w0) / 8 and weight
row w = (weight start row + n) modulo 1024, tone k's weight is wI in bits
[32k+15:32k] and wQ in bits [32k+31:32k+16] of the row, as signed 16-bit
values, and

   accI += dI wI - dQ wQ
   accQ += dI wQ + dQ wI

in 52-bit accumulators that start at zero. At the end of the window

   I = sat32(accI >> SHIFT),  Q = sat32(accQ >> SHIFT)

with an arithmetic shift by the lane's ``RO_SHIFT`` (0 to 31), and the
state bit is 1 when CI x I + CQ x Q >= THRESH x 2^16, with the tone's
signed 16-bit CI and CQ and signed 32-bit THRESH. ``RO_SHIFT`` and the
discriminator registers are sampled at the end of the window.

Weight lock
-----------

The host port refuses weight beats of a readout lane while its weight
memory is locked (see Host memory port). An on-time ``acquire`` locks it
from the cycle in which it leaves the lane's queue until cycle C + 11, where
C is the cycle in which the window's last ADC word is on ``adc_data_i``.
Beats are taken again from C + 12, when the window's results are in the
result register, whether or not its records wait in the result FIFO. Locks
of several windows add up.

* An ``acquire`` refused as a collision locks the memory in its release
  cycle and the eight cycles after it.
* A late ``acquire`` takes no lock.
* A window cut by a timebase load with load cycle L holds the lock through
  L + 19, while its words already in the pipeline drain. An accepted window
  dropped by the load holds it as a refused ``acquire`` does.
* An abort ends every lock and every weight read of its windows, and beats
  are taken from the cycle after it acts.

Clock gating
------------

The data registers of a readout lane take their clock through clock gates.
A gate passes a clock edge only in a cycle in which some register of its
group can load, and in reset. The queue and frame unit of a readout lane
have the gates of an output lane's, and its tone pipeline, notice buffer,
window data, drop FIFO and word control have gates of their own. The gates
of the table below take an enable that is a register loaded one cycle ahead
from the lane's word pipeline. No gate adds to the clock period, and no
pipeline changes its latency. The window walk's flags, the drop registers,
the control of the weight memory's port with its ready and error answers,
and the faults stay on the free clock.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - gate
     - registers
     - clock runs
   * - NCO, one per tone
     - running phase and frequency, the five NCO stages
     - in the nine cycles after the release of an ``acquire`` on the tone,
       and while a word of a window on the tone is in the NCO
   * - word, one per tone
     - NCO output delay, mixer products, decimation, the tone's weights,
       weighted terms and accumulators
     - while a word of a window on the tone is in these stages
   * - result, one per tone
     - scale, saturation, discriminator and result registers
     - while the last word of a window on the tone is in these stages
   * - ADC capture, one per lane
     - the ADC word register
     - in the cycles in which a word of a window is on ``adc_data_i``
   * - result time, one per lane
     - the time M that travels with the last word of each window, after
       its first stage
     - while the last word of a window is in the pipeline

Every gate closes when the words of its groups have drained, also for
windows that are refused, cut, dropped or aborted, so an idle readout lane
clocks none of these groups.

The weight memory takes its clock through a gate of its own, whose enable
is the memory's request. Its clock runs only in a cycle in which a row is
read for a word of a window or the host accesses the memory. The request is
combinational and is latched by the gate before the rising edge, so reads,
writes and their timing are the same as on the free clock. In synthesis
each of its rows of macros has its own gate and only the row addressed is
clocked.

The register that holds the data of a weight read beat for the host memory
port takes its clock through a gate as well. Its enable is a register
loaded in the access cycle of a read beat that is not refused, so the clock
runs only in the cycle after such an access, and the data stay in the
register until the next one. An idle readout lane clocks it only for host
reads.

Results
-------

Each tone of a window gives one result. Its state bit becomes the tone's
latest bit for ``brr``, its time M is posted with the event, and a record
is written to the result FIFO. The result reaches the threads a fixed time
after the window's last ADC word (see Feedback latency).

Result record, 128 bits, on ``m_axis_tdata``:

=========== ==================================================
bits        field
=========== ==================================================
[47:0]      result time M
[51:48]     readout lane R
[54:52]     tone
[55]        state bit
[58:56]     issuing thread
[63:59]     zero
[95:64]     I, signed
[127:96]    Q, signed
=========== ==================================================

Records of one window are written in tone order. When windows of two lanes
end in the same cycle, lane 0 comes first. All records of the windows that
end in one cycle enter the FIFO together in cycle C + 13, where C is the
cycle of their last ADC word, and ``RESULT_LEVEL`` counts them from C + 14.
The head record moves to the stream in a cycle in which the FIFO is not
empty and no record is offered or the offered one is accepted, and it is
offered from the next cycle. With ``m_axis_tready`` high, the first record
of a window is therefore offered from C + 15 and the others follow one per
cycle. A record that moves to the stream frees its place in the FIFO for
records that arrive from the next cycle on. The FIFO holds 64 records, and
one more can be offered on the stream, so a stalled stream holds 65 records
while ``RESULT_LEVEL`` reads 64. A record that finds the FIFO full is
dropped, sets the sticky ``RESULT_OVERFLOW``
flag and adds one to ``RESULT_DROPS`` (saturating). It is counted in
C + 14, so ``RESULT_DROPS`` and ``RESULT_OVERFLOW`` show it from C + 15.
The routing of results to threads is never delayed or dropped. The stream
holds ``m_axis_tvalid`` and its record stable until ``m_axis_tready``.

Timebase loads on a readout lane
--------------------------------

With L and the placing of words in cycles as for output lanes, the ADC
words on ``adc_data_i`` in cycles L to L + 8 are integrated as without the
load. A window released before L whose last word is on ``adc_data_i`` by
cycle L + 8 ends normally. Its results carry the result time
M = w0 + 8 (length - 1) of its own words, so the load does not shift it.

Every other ``acquire`` released before L that was not late is dropped,
whether its window is open or only accepted, and the load then sets the
lane's ``LATE`` fault in cycle L + 8, so that ``RO_FAULT`` shows it from
cycle L + 9. A dropped window gives no result and posts no event, as for a
late ``acquire``, so a ``wait`` for its result completes only on another
event. Each tone of it subtracts one from the issuing thread's outstanding
count. A readout lane passes on one drop a cycle, so these drops reach the
threads within 24 cycles of the load cycle unless drops of late or refused
acquires from before the load are still waiting ahead of them. A ``brr``
that waits on such a tone then resolves with the latest state bit and time
that the tone had before. An ``acquire`` released before L that is refused
as a collision is dropped once as usual. It sets ``COLLISION`` when its
first word is on ``adc_data_i`` by cycle L + 8, and the load sets ``LATE``
for it otherwise.

``acquire`` entries released in or after L are checked against windows
released in or after L only. Tone frames keep their state as output frames
do.

Host memory port
================

The AXI4 port loads and reads the block's memories.

=================================== ===================== =======================================
address                             memory                layout
=================================== ===================== =======================================
0x0000_0000 + 16n                   instruction memory    bundle n, n < ``IMEM_DEPTH``
0x0010_0000 + 0x8000 L + 0x4000 b   waveform bank b of    point p of the bank at + 4p
                                    output lane L
0x0020_0000 + 0x8000 R + 32 w       weights of readout    row w, tones 0 to 3 in the first 16
                                    lane R                bytes and 4 to 7 in the second
=================================== ===================== =======================================

Bursts must be INCR with ``AxSIZE`` of 4 (16 bytes) and 16-byte aligned
addresses. The port accepts one write burst and one read burst at a time.
A write burst ends with the beat that carries ``WLAST``, and ``AWLEN`` is
not used.

The port makes at most one memory access per cycle, shared by both channels.
A write beat taken at its W handshake in cycle t accesses its memory in
cycle t + 1, so a write burst with ``WVALID`` held high streams at one beat
per cycle. ``BVALID`` rises in the third cycle after the access of the
burst's last beat. Read beats access the memory in the cycles that no write
beat uses, in burst order, from the second cycle after the AR handshake.
They are read ahead of ``RREADY``, and up to four beats of a burst have
accessed the memory and wait for their R handshake. A beat no longer counts
among the four in the cycle of its R handshake, so beat k (k of 4 or more)
can access the memory only in a cycle after the R handshake of beat k - 4.
The memories answer from registers, so a beat is offered on the R channel
from the third cycle after its access, or from the cycle after the R
handshake of the beat before it if that is later, and its R handshake is at
least three cycles after its access. A read burst with ``RREADY`` held high
therefore returns one beat per cycle while no write beat streams, and pauses
while one does.

Each beat is judged on its own. Decode, strobe and burst checks are made
at the W handshake or when the read beat is issued, and every other
refusal against the state of the memory in the beat's access cycle:

* a beat whose address is outside the map gets DECERR;
* a write beat whose ``WSTRB`` is not all ones gets SLVERR;
* an instruction memory beat gets SLVERR while the sequencer is running
  (see below);
* a waveform beat gets SLVERR when its bank is active or is the bank that
  ``BANK_SEL`` requests for its lane (a swap pending), with ``BANK_SEL``
  counting from the cycle after its write handshake and the active bank
  from the cycle after the swap;
* a weight beat gets SLVERR while the lane's weight lock holds (see
  Readout lanes);
* a burst with ``AxBURST`` other than INCR or ``AxSIZE`` other than 4, or
  an unaligned address, gets SLVERR on every beat.

The sequencer counts as running from the second cycle after a ``CTRL.RUN``
handshake that starts a thread until the first cycle in which no thread is
RUNNING, WAITING or WOKEN. After ``CTRL.ABORT`` that is the second cycle
after its handshake. ``STATUS.RUNNING`` reads 1 in the same cycles. A write
beat whose W handshake is in the cycle of the ``RUN`` handshake or earlier
is therefore written, and is seen by the threads that ``RUN`` starts. A
write beat whose W handshake follows it is refused. After ``ABORT`` the
first beat written is the one whose W handshake is in the cycle after the
``ABORT`` handshake.

A refused beat changes no memory and a refused read beat returns zero. A
read beat that has accessed its memory keeps its data and response when a
later request (a ``BANK_SEL`` write, an ``acquire`` release or ``RUN``)
would refuse it. The write response is DECERR if any beat got DECERR, else
SLVERR if any beat got SLVERR, else OKAY. Each read beat carries its own
response. A read beat and a write beat to the same address are ordered by
their access cycles, so a read beat returns the data written by every
write beat that accessed the memory before it. Memory contents are never
reset.

Registers
=========

All registers are 32 bits at 4-byte aligned addresses. A register access
with a ``WSTRB`` other than all ones, or a write to a read-only register,
gets SLVERR and changes nothing. An address that is not listed, or that
names a thread, an output lane or a readout lane not in the build, gets
DECERR and reads zero. The readout lane registers below are those of
R = 0 and 1, and the predistorter registers of Predistortion follow them.
Reserved bits read zero.

================== ================= ===== =====================================================
address            name              type  fields
================== ================= ===== =====================================================
0x000              ``ID``            RO    0x544D_4701
0x004              ``BUILD``         RO    [3:0] N_OUT, [7:4] N_RO, [11:8] N_THR,
                                           [15:12] log2 IMEM_DEPTH
0x008              ``CTRL``          WO    [0] RUN, [1] ABORT, write one to act, read zero
0x00C              ``STATUS``        RO    [0] RUNNING, [1] SYNC_ARMED
0x010              ``TB_LOAD_LO``    RW    timebase load value [31:0]
0x014              ``TB_LOAD_HI``    RW    [15:0] timebase load value [47:32]
0x018              ``TB_CTRL``       WO    [0] LOAD_NOW, [1] ARM_SYNC, [2] DISARM, reads zero
0x01C              ``TB_NOW_LO``     RO    timebase [31:0]; a read also captures [47:32]
0x020              ``TB_NOW_HI``     RO    [15:0] timebase [47:32] captured by ``TB_NOW_LO``
0x024              ``THREAD_EN``     RW    [N_THR-1:0] threads started by RUN
0x028              ``LANE_EN``       RW    [N_OUT-1:0] output lane enables
0x02C              ``BANK_SEL``      RW    [N_OUT-1:0] requested waveform bank per lane
0x030              ``BANK_STATUS``   RO    [7:0] active bank, [15:8] swap pending
0x034              ``THREAD_STATE``  RO    [4t+2:4t] state of thread t
0x040              ``LANE_FAULT``    W1C   [7:0] LATE, [15:8] COLLISION; RO [23:16] MUTED
0x044              ``RO_FAULT``      W1C   [1:0] LATE, [9:8] COLLISION
0x048              ``THREAD_FAULT``  W1C   [7:0] ILLEGAL, [15:8] EVENT_OVERFLOW
0x04C              ``MISC_FAULT``    W1C   [0] SHARE_REFUSED, [1] RESULT_OVERFLOW
0x050              ``IRQ_EN``        RW    [0] lane, [1] readout, [2] thread, [3] misc,
                                           [4] predistorter clip
0x054              ``RESULT_LEVEL``  RO    records in the FIFO, not counting one offered
                                           on the stream
0x058              ``RESULT_DROPS``  RO    records dropped, saturating
0x05C              ``SHARE_SUM``     RO    sum of the accepted shares
0x100 + 16t        ``THREAD_START``  RW    [11:0] start bundle address of thread t
0x104 + 16t        ``THREAD_SHARE``  RW    [6:0] share of thread t, 0 to 64
0x108 + 16t        ``THREAD_WAKE``   RW    [20:0] wake mask of thread t
0x200 + 256R       ``RO_SHIFT``      RW    [4:0] result shift of readout lane R
0x210 + 256R + 16k ``DISC_CI``       RW    [15:0] CI of tone k
0x214 + 256R + 16k ``DISC_CQ``       RW    [15:0] CQ of tone k
0x218 + 256R + 16k ``DISC_TH``       RW    THRESH of tone k
================== ================= ===== =====================================================

All RW registers are zero after reset, except the predistorter's main taps
(see Predistorter registers). The port takes a write in a cycle
in which ``AWVALID`` and ``WVALID`` are both high, and raises ``AWREADY``
and ``WREADY`` together in that cycle, the write handshake. A read returns
the registers as they stand in the cycle of its address handshake, and
``RVALID`` rises in the next cycle. A read and a write can both be taken in
one cycle, and the read then returns the value from before the write. No
write is taken while ``BVALID`` is high and no read while ``RVALID`` is
high, so each channel takes at most one access every second cycle.

A write to the address of ``PD_COMMIT`` is taken one cycle later than
another write would be. Its handshake comes in the first cycle h in which
the port would take another write and whose previous cycle h - 1 already
had ``AWVALID`` and ``WVALID`` high, with h - 1 no earlier than the first
cycle in which the ready outputs can rise (see Ports). A commit presented to
an idle port, or from the first cycle after a reset, therefore waits one
cycle. A master that presents it in the cycle in
which the response to its previous write is accepted (``BVALID`` and
``BREADY`` high) loses no cycle, so commits too can follow other writes
every second cycle. The block decodes the commit from the cycle before its
handshake, so the master must hold ``AWVALID``, ``WVALID``, ``AWADDR`` and
``WDATA`` until the handshake, as AXI requires.

A write with its handshake in cycle h takes effect as follows.

======================================================== ========================================================
write                                                    effect
======================================================== ========================================================
``CTRL``, ``TB_CTRL``                                    acts in h + 1
``THREAD_FAULT`` and ``SHARE_REFUSED`` clears            act in h, and the bits read zero from h + 1
``LANE_FAULT``, ``RO_FAULT``, ``RESULT_OVERFLOW`` clears act in h + 1, and the bits read zero from h + 2
``LANE_EN``                                              reads back from h + 1 and gates the mixer words from h + 2, so the DAC words from h + 7
other RW registers                                       read back from h + 1
======================================================== ========================================================

A ``THREAD_START`` write of ``IMEM_DEPTH`` or above gets SLVERR. A
``THREAD_SHARE`` write above 64, or one that would make the sum of all
shares exceed 64, gets SLVERR, leaves the table unchanged and sets
``SHARE_REFUSED``. A share write refused for its strobes does not set it. An
accepted share takes effect at the window boundary given under Scheduling. A
``THREAD_START`` write takes effect at the thread's next start, and a
``THREAD_WAKE`` write as given under Where requests meet. Both range checks
take the whole 32-bit value, so a ``THREAD_START`` write of 0x1_0000 gets
SLVERR although its field would be zero. In a build with one readout lane,
``THREAD_WAKE`` bits [15:8] are kept and read back, but no event is posted
through them.

``irq_o`` is high in every cycle that follows one in which a fault bit of a
group whose ``IRQ_EN`` bit is set is high, so it follows the fault bits and
``IRQ_EN`` one cycle late. Clearing ``RESULT_OVERFLOW`` also clears
``RESULT_DROPS``. A drop that is counted in the cycle in which the clear
acts is kept, so the flag stays set and ``RESULT_DROPS`` holds the drops of
that cycle.

Reset and abort
===============

``rst_n`` clears every register, queue, thread, frame, slot, window, FIFO
and fault, loads the timebase with zero, and selects bank 0 on every lane.
Memory contents are kept, except that a write whose access cycle is cut by
the fall of ``rst_n`` leaves the word it addresses undefined.

Writing one to ``CTRL.ABORT`` resets the sequencer alone. It acts in the
cycle after the write handshake, and from the second cycle after the
handshake ``THREAD_STATE`` reads IDLE for every thread and
``STATUS.RUNNING`` reads 0, until a later ``RUN`` starts threads. Pending
counts, outstanding counts, timers, queues, frames, slots, windows,
integrations, unsent result records and the scheduler's window restart.
Registers, memories, the timebase, bank selections, fault bits and the drop
count are kept. A record offered on the result stream before the cycle in
which the abort acts stays offered until it is accepted. Pulses that were
playing stop, and every lane outputs zero from the sixteenth cycle after the
handshake at the latest until new pulses start. The AXI ports keep working
through an abort, and an access in the first cycle after it is served
normally.

Where requests meet
===================

=================================================== ==========================================================================
case                                                outcome
=================================================== ==========================================================================
AXI4 read and write of one address in progress      ordered by their access cycles (see Host memory port)
Host write to a waveform bank during playback        SLVERR when the bank is active or pending, else done
Two inserts with equal time and thread               released in insertion order
Equal times from two threads on one lane             lower thread number first
Share write in the last cycle of a window            takes effect at the second boundary after it, never mid-window
Event in the cycle a ``wait`` is examined            counted; the ``wait`` completes in that or the next cycle
Fault clear during a pulse                           unmute at the first word with both slots idle
``RUN`` while threads run                            only IDLE, HALTED or FAULTED enabled threads start
Bank select during a pulse                           swap at the first word with both slots idle and no start in the next two words
Weight beat while the lane's weight lock holds      SLVERR (see Weight lock)
Instruction write while running                      SLVERR
``ARM_SYNC`` and ``DISARM`` in one write            armed, as for ``ARM_SYNC`` alone
``sync_i`` in the cycle in which ``DISARM`` acts    the timebase loads if the block was armed, and the block disarms
``sync_i`` in the cycle in which ``ARM_SYNC`` acts  the timebase loads only if the block was already armed, and it is armed afterwards
``TB_LOAD`` handshake in an armed ``sync_i`` cycle  the load takes ``TB_LOAD`` as it was before the write
``RESULT_OVERFLOW`` clear in a cycle with a drop    the drop is kept (see Registers)
Fault raised in the cycle in which its clear acts   the fault stays set (see Registers for the cycle)
``RUN`` and ``ABORT`` in one write                  the abort acts and no thread starts
``RUN`` handshake after an ``ABORT`` handshake      enabled threads start as usual, from IDLE
``LOAD_NOW`` and ``ARM_SYNC`` in one write          the timebase loads and the block is armed afterwards
``LOAD_NOW`` while armed                            the timebase loads and the block stays armed
``LOAD_NOW`` acting in an armed ``sync_i`` cycle    one load, and the block disarms
``THREAD_WAKE`` write near an event                 the new mask counts for results and trigger edges posted from the third cycle after the handshake, and for timers from the second
Bad strobe, burst or alignment outside the map      DECERR on the register port, SLVERR on the memory port
Illegal bundle or pending overflow as an abort acts no fault is set, since the abort discards the bundle and the count
Record moving to the stream as an abort acts        discarded with the other unsent records
=================================================== ==========================================================================

Feedback latency
================

The feedback figure is counted from the cycle in which the last ADC word of
a window is on ``adc_data_i`` to the cycle in which the first DAC word of a
conditional pulse is on ``dac_data_o``. A result reaches the thread pipeline,
and its event is posted, 14 cycles after its last ADC word. A woken thread
with share left in the window (c < s at the wake) issues its timed
operation within 4 cycles, the insert follows 2 cycles later, and the entry
must be inserted at least one cycle before its release cycle, 21 cycles
before its word on an output lane. The shortest on-time delay after M is therefore 42 cycles (M + 336
samples) for one woken thread and 46 cycles (M + 368 samples) for the last
of eight simultaneous wakes whose threads each resolve a ``brr``, taken or
not, since a ``brr`` target is read before the result arrives (see
Scheduling). A thread that runs ``wait`` and then ``brr`` completes them in
consecutive cycles, so the last of eight such wakes is inserted 25 cycles
after M and needs 47 cycles. Programs use M + 47 words or more.

Known limits
============

* The feedback figure holds for a woken thread with c < s at the wake, and
  for one with c = s while its window has a spare slot left. When the
  shares sum to 64 there is no spare slot, and the spare slots of a window
  can also be used up by earlier wakes or by woken threads with c = s that
  go on running without a timed operation. A woken thread with c = s then
  waits while any thread below its share stays eligible, up to the end of
  the window if its share is not zero. A thread with share 0 has no such
  bound while the other shares sum to 64 and their threads stay eligible.
* With one dispatch per cycle, when n threads wake in the same cycle the
  k-th of them issues k cycles after the event at best, so the 4-cycle wake
  figure does not hold for the fifth to eighth of eight simultaneous wakes.
  They issue within 8 cycles, which the feedback figure covers.
* A ``wait`` and the ``brr`` that follows it complete in consecutive
  cycles, never in one, which adds one cycle to the feedback path of a
  thread that uses both.
* A late entry is dropped, never slipped.
* The time-order rule cannot order times 2^47 or more samples apart. A
  timed operation whose word lies 2^47 to 2^47 + 184 samples after its
  dispatch on an output lane, or to 2^47 + 144 samples on a readout lane, is
  called late by the on-time rule but waits in the queue, a
  load by about 2^47 samples can leave a late entry queued behind a head
  that is not due for hours, and the latest of three event times spread
  around the whole range is not defined. Programs and loads that keep every
  pending time within 2^46 samples of the timebase never meet these cases.
