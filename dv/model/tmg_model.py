"""Transaction-level reference model of tmg.

The model follows the interface manual. Operations take effect at their
timestamps. Pipeline cycles are not modelled, so the model keeps for every
thread a lower bound of the cycle in which it can dispatch its next bundle
(dispatch_lb) and decides only from that bound.

Time is modulo 2^48 and ordered by the signed difference of two times
(timeline.time_diff). Cycles are case cycles, counted from the cycle in
which the testbench's restarted timebase shows zero, and the timeline gives
the timebase of every cycle through the case's timebase loads. Between two
loads the timebase is taken unwrapped, so a segment that crosses 2^48 is
one straight run.

Output lanes run their queue, frames, slots and mixer on their own time,
the timebase plus 40 samples, so they release entries 21 cycles ahead of
their words and the mixer word of cycle c leaves the predistorter on
dac_data_o in cycle c + 5. Mutes, unmutes, LANE_EN, bank swaps, bank
refusals and the cut of a load are judged on mixer words. Readout lanes
and timers keep the timebase and the lead of 16 cycles.

What it decides exactly:
  * every DAC sample of every output lane, given the accepted entries,
    through the predistorter with the active set of each word from the
    PD_COMMIT cycles, and PD_CLIP and its interrupt group in every cycle;
  * frame state, closed-form phases, retunes, slot allocation per sample,
    the change count per slot and word, the spacing rule and COLLISION;
  * late frame operations, which change their frames in the order in which
    the lane takes its entries and retune no slot and no tone;
  * bank swaps at the first idle word, mute and unmute at idle words;
  * readout windows, demodulation, weighting, shift, discriminator,
    result records and their order, overlapping acquisitions;
  * thread control flow, registers, T, M, pending counts, outstanding
    acquisitions, brr and wait outcomes, ILLEGAL and EVENT_OVERFLOW, and
    execution past the last bundle, which goes on at bundle 0;
  * queue release with two entries per cycle and the R + 3 slack rule,
    judged in every cycle against that cycle's timebase, for entries that
    were inserted on time, and the mute of such an entry when it leaves
    late, from the mixer word of the second cycle after it leaves;
  * timebase loads: entries still queued wait or turn late against the new
    timebase, timers fire on it, and pulses and windows released before
    the load cycle are cut or dropped at it, which raises the lane's LATE;
  * the load cycle and value of every LOAD_NOW and sync_i load, with the
    arm state from the cycle after ARM_SYNC or DISARM acts and the
    TB_LOAD value that stands at the start of the cycle of the load.

What it decides only approximately:
  * the dispatch cycle of a bundle. A thread starts at run_cycle + 1,
    each dispatched bundle takes one cycle, wait and brr take none, a woken
    thread resumes one cycle after the event reaches it (result: last ADC
    word + 14 cycles). Fetch stalls, sharing of dispatch slots with other
    threads, queue credits and hazards are ignored, so the real cycle is
    later. An entry is judged late only when it is late at this lower
    bound; every entry gets a margin in cycles (release cycle - 1 - its
    insert cycle at the lower bound) and tests keep margins of at least 8
    cycles. A window dropped by a load reaches its thread within 24 cycles
    of the load cycle, and the model takes the load cycle. The entries that
    a thread dispatches after such a drop has let it go on carry 24 cycles
    less margin, until it is woken after that span;
  * tnow reads the timebase of dispatch_lb, so programs under test use tabs,
    tadd or tfromm;
  * the cycle in which an entry inserted late is found, hence the cycle in
    which LATE mutes the lane (its insert cycle at the dispatch bound);
  * which of several events a wait sees when events arrive close to the
    cycle in which the wait is reached (M is the latest time recorded by
    then);
  * trigger events, taken as seen 2 cycles after the edge;
  * the timer, armed two cycles after dispatch and fired no earlier than
    three cycles after its arm, and whether a new arm drops the previous
    time, which the model judges at these bounds;
  * readout queues, whose entries are taken at their own release cycles
    without the limit of two a cycle.

Abort: a CTRL write with ABORT acts in the cycle after its handshake. No
bundle dispatches from then on, no entry leaves a queue, and no window,
timer or trigger gives a result or event. Words up to the handshake cycle
are exact, the fifteen words after it are left free (the manual bounds
only the cycle by which the lanes are silent), and every word from the
sixteenth is zero. Fault bits are those raised before the abort acts.
Records still in the result FIFO when the abort acts are dropped, and a
record already offered on the stream stays offered until it is accepted.
A lane's CLIP is not decided after a free word that can clip, which is
judged from the largest sum that the lane's taps can reach, until a clear
acts after the free words.
Every fault, record and lost event is also listed in effects with the
span of cycles in which the design can raise it, so that a test can place
its abort clear of them. A RUN after the abort is not modelled.

The result FIFO and the stream are modelled in stream.py when the case
gives its TREADY pattern, and otherwise the stream is taken as always ready.

What it does not model: the AXI ports and their responses (the
predistorter's register responses and read-back are given by pd_regs),
the predistorter's clock gate at the top level, and share
scheduling inside the thread model (see Scheduler for the share rule on its
own). Instruction memory that the case does not load has no content that
the manual gives, so a thread that reaches such a bundle stops the model
with an error.
"""

import heapq
import json
import sys

import numpy as np

import pd
import pd_regs
import stream
from datapath import (PHASE_MASK, TIME_MASK, frame_phase, interpolate, mix_sum, nco,
                      demod_word, discriminate, sat, scale, signed)
from timeline import LOAD_LAG, Timeline, time_diff, word_of

RESULT_DELAY = 14
RELEASE_LEAD = 16
# an output lane runs its queue and mixer this many samples ahead of the
# timebase, so that its words reach dac_data_o through the predistorter on time
LANE_AHEAD = 8 * pd.LATENCY
SLACK = 3
INSERT_DELAY = 2
TRIGGER_DELAY = 2
TIMER_DELAY = 2
# a timer fires no earlier than three cycles after its arm
TIMER_FIRST = 3
SPACING = 32
LOAD_DROP_SPAN = 24
# a late entry raises LATE in the cycle after it leaves the queue, and the
# lane mutes from the word of the cycle after that, as for the LATE of a
# load's cut, also where the entry's own word is still to come
LATE_MUTE_DELAY = 2

(IDLE, RUNNING, WAITING, WOKEN, HALTED, FAULTED) = range(6)

CONTROL_OPS = {0: "nop", 1: "add", 2: "sub", 3: "and", 4: "or", 5: "xor", 6: "sll", 7: "srl",
               8: "sra", 9: "mov", 10: "slt", 11: "sltu", 12: "seq", 16: "beq", 17: "bne",
               18: "blt", 19: "bge", 20: "bltu", 21: "bgeu", 22: "jmp", 23: "brr", 24: "wait",
               25: "tnow", 26: "tadd", 27: "tfromm", 28: "tabs", 30: "halt", 31: "wide"}
TIMED_OPS = ["nop", "play", "frame", "freq", "phase", "vz", "acquire", "timer"]
FRAME_OPS = ("frame", "freq", "phase", "vz")

REG_CTRL = 0x008
OKAY = 0
SLVERR = 2
DECERR = 3
CTRL_RUN = 1
CTRL_ABORT = 2
# words after the abort handshake that the manual leaves free
ABORT_FREE = 15
REG_THREAD_EN = 0x024
REG_LANE_EN = 0x028
REG_BANK_SEL = 0x02C
REG_LANE_FAULT = 0x040
REG_MISC_FAULT = 0x04C


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


class Bundle:
    def __init__(self, word):
        self.word = word
        self.cop = field(word, 127, 123)
        self.rd = field(word, 122, 119)
        self.rs1 = field(word, 118, 115)
        self.imm_sel = field(word, 114, 114)
        self.imm = field(word, 111, 80)
        self.wide_phase = field(word, 119, 80)
        self.top = field(word, 79, 76)
        self.lane = field(word, 75, 72)
        self.base_m = field(word, 71, 71)
        self.off_sel = field(word, 70, 70)
        self.offset = field(word, 69, 52)
        self.payload = field(word, 51, 0)

    @property
    def cname(self):
        return CONTROL_OPS.get(self.cop)

    @property
    def tname(self):
        return TIMED_OPS[self.top] if self.top < 8 else None


class Thread:
    def __init__(self, index, start):
        self.index = index
        self.pc = start
        self.regs = [0] * 16
        self.time_t = 0
        self.time_m = 0
        self.pending = 0
        self.latest_event = 0
        self.state = RUNNING
        self.outstanding = {}
        self.clock = 0
        self.block = None
        self.slept = False
        self.timer_id = 0
        self.timer = None
        self.timers_dropped = set()
        self.seq = 0
        self.active_lb = 0
        self.post_cycles = []


class Lane:
    def __init__(self, index, frames):
        self.index = index
        self.entries = []
        self.frames = [[] for _ in range(frames)]
        self.faults = {"LATE": False, "COLLISION": False}
        self.fault_cycles = []
        self.fault_raised = {"LATE": [], "COLLISION": []}
        self.load_mutes = []
        self.pulses = []
        self.taken = 0

    def take(self, entry):
        """Numbers the entries in the order in which the lane processes them."""
        entry["position"] = self.taken
        self.taken += 1

    def apply_frame(self, entry):
        frame = entry["frame"]
        t = entry["t"]
        history = self.frames[frame]
        freq, phase, t_ref = history[-1][2] if history else (0, 0, 0)
        if entry["op"] == "frame":
            new = (entry["freq"], entry["phase"], t)
        elif entry["op"] == "freq":
            now = int(frame_phase((freq, phase, t_ref), [t])[0])
            new = (entry["freq"], now, t)
        elif entry["op"] == "phase":
            new = (freq, entry["phase"], t)
        else:
            new = (freq, (phase + entry["step"]) & PHASE_MASK, t_ref)
        history.append((entry.get("seg", 0), entry.get("u", t), new,
                        entry.get("position", len(history)), bool(entry.get("late"))))


def phases(history, samples, seg=0, position=None):
    """Phases of a frame at unwrapped samples of segment seg, for the pulse
    or window whose entry the lane took at position (None: after every
    operation). Operations of earlier segments have all taken effect, and
    those of seg act from their own sample on. A late operation is left out
    for an entry taken before it, and acts no earlier than the operations
    taken before it, whose state it changed."""
    samples = np.asarray(samples, dtype=np.int64)
    initial = (0, 0, 0)
    points = []
    latest = None
    for op_seg, u, state, taken, late in history:
        if op_seg < seg:
            initial = state
            points = []
            latest = None
        elif op_seg == seg:
            if late and position is not None and taken > position:
                continue
            if late and latest is not None:
                u = max(u, latest)
            latest = u if latest is None else max(latest, u)
            points.append((u, taken, state))
    points.sort(key=lambda item: item[:2])
    states = [initial] + [state for _, _, state in points]
    times = np.array([u for u, _, _ in points], dtype=np.int64)
    which = np.searchsorted(times, samples, side="right")
    out = np.zeros(len(samples), dtype=np.int64)
    for k in np.unique(which):
        sel = which == k
        out[sel] = frame_phase(states[k], samples[sel] & TIME_MASK)
    return out


class Model:
    def __init__(self, case, adc_record=None):
        build = case.get("build", {})
        self.n_out = build.get("n_out", 8)
        self.n_ro = build.get("n_ro", 2)
        self.n_thr = build.get("n_thr", 8)
        self.imem_depth = build.get("imem_depth", 4096)
        self.cycles = case["cycles"]
        self.run_cycle = case.get("run_cycle", 0)
        self.imem = [None if h is None else int(h, 16) for h in case["imem"]]
        self.wave = {}
        for block in case.get("wave", []):
            key = (block["lane"], block["bank"])
            mem = self.wave.setdefault(key, np.zeros(4096, dtype=np.int64))
            for k, value in enumerate(block["points"]):
                mem[(16 * block["row"] + k) % 4096] = value
        self.weights = {}
        for block in case.get("weights", []):
            mem = self.weights.setdefault(block["lane"], np.zeros((1024, 8), dtype=np.int64))
            for k, words in enumerate(block["rows"]):
                mem[(block["row"] + k) % 1024] = words
        self.adc = adc_record if adc_record is not None else {}
        self.triggers = case.get("triggers", [])
        self.timeline = Timeline.from_case(case.get("regs", []), case.get("syncs", []))
        self.lane_timeline = Timeline.from_case(case.get("regs", []), case.get("syncs", []),
                                                LANE_AHEAD)
        self.regs = {}
        self.timed_writes = []
        self.reads = case.get("reads", [])
        for write in case.get("regs", []):
            if "cycle" in write:
                self.timed_writes.append(write)
            else:
                self.regs[write["addr"]] = write["value"]
        self.pd_regs = pd_regs.PdRegisters(case.get("regs", []), self.n_out)
        self.clips = None
        self.clip_states = None
        self.log = []
        self.records = []
        self.branches = []
        self.events = []
        self.entries = []
        self.thread_faults = {}
        self.latest_bit = {}
        self.windows = {r: [] for r in range(self.n_ro)}
        self.out_lanes = [Lane(k, 16) for k in range(self.n_out)]
        self.ro_lanes = [Lane(8 + r, 8) for r in range(self.n_ro)]
        self.heap = []
        self.heap_seq = 0
        self.posted_this_cycle = {}
        self.effects = []
        self.abort = self.abort_cycle()
        self.host = case.get("host", [])
        self.locks = {}
        self.known = set()
        for block in case.get("wave", []):
            for k in range(len(block["points"])):
                self.known.add(("wave", block["lane"], block["bank"], (16 * block["row"] + k) % 4096))
        for block in case.get("weights", []):
            for k in range(len(block["rows"])):
                self.known.add(("weight", block["lane"], (block["row"] + k) % 1024))

    # abort
    def abort_cycle(self):
        """Cycle in which the first CTRL.ABORT acts, or None."""
        aborts = sorted(w["cycle"] for w in self.timed_writes
                        if w["addr"] == REG_CTRL and w["value"] & CTRL_ABORT)
        if not aborts:
            return None
        runs = [w["cycle"] for w in self.timed_writes
                if w["addr"] == REG_CTRL and w["value"] & CTRL_RUN and w["cycle"] > aborts[0]]
        if runs:
            raise ValueError(f"RUN at cycle {runs[0]} after the abort at {aborts[0]} is not modelled")
        return aborts[0] + 1

    def aborted(self, cycle):
        return self.abort is not None and cycle >= self.abort

    def effect(self, first, last, what):
        self.effects.append((first, max(first, last), what))

    def silence_after_abort(self, out, first_cycle):
        if self.abort is not None:
            out[max(0, self.abort + ABORT_FREE - first_cycle):] = 0

    def free_words(self):
        """Case cycles whose DAC words the manual leaves free."""
        if self.abort is None:
            return []
        return [self.abort, self.abort + ABORT_FREE - 1]

    def reg(self, addr):
        return self.regs.get(addr, 0)

    def push(self, cycle, kind, data):
        heapq.heappush(self.heap, (cycle, self.heap_seq, kind, data))
        self.heap_seq += 1

    def fault_thread(self, thread, name, cycle=None):
        self.thread_faults.setdefault(thread.index, set()).add(name)
        if cycle is not None:
            self.effect(cycle, cycle + (16 if name == "ILLEGAL" else 0), f"thread {name}")

    def legal(self, b):
        if b.cop in (13, 14, 15, 29) or b.top >= 8:
            return False
        if (b.cname == "wide") != (b.tname == "frame"):
            return False
        lane_out = b.lane < self.n_out
        lane_ro = 8 <= b.lane < 8 + self.n_ro
        frame = field(b.payload, 51, 48)
        if b.tname == "play" and (not lane_out or field(b.payload, 15, 0) == 0):
            return False
        if b.tname in FRAME_OPS and not (lane_out or (lane_ro and frame < 8)):
            return False
        if b.tname == "acquire":
            if not lane_ro or field(b.payload, 51, 44) == 0 or field(b.payload, 15, 0) == 0:
                return False
        if 16 <= b.cop <= 23 and field(b.imm, 27, 16) >= self.imem_depth:
            return False
        if b.cname == "brr" and (b.rs1 >> 3) >= self.n_ro:
            return False
        if b.cname in ("wait", "brr") and b.top != 0:
            return False
        return True

    def start_threads(self):
        self.threads = []
        enabled = self.reg(REG_THREAD_EN)
        for k in range(self.n_thr):
            thread = Thread(k, self.reg(0x100 + 16 * k) & 0xFFF)
            thread.clock = self.run_cycle + 1
            thread.state = RUNNING if (enabled >> k) & 1 else IDLE
            self.threads.append(thread)

    def wake_mask(self, k):
        return self.reg(0x108 + 16 * k)

    def src2(self, thread, b):
        return b.imm if b.imm_sel else thread.regs[b.imm & 15]

    def fetch(self, thread):
        """The bundle at the thread's program counter. Instruction memory that
        the case never loads holds no value that the manual gives, so the
        model stops there rather than guess one."""
        pc = thread.pc
        if pc >= len(self.imem) or self.imem[pc] is None:
            raise ValueError(f"thread {thread.index} reaches bundle {pc}, which the program "
                             f"load of the case leaves unwritten; its content is undefined")
        return Bundle(self.imem[pc])

    def advance(self, thread):
        thread.pc = (thread.pc + 1) % self.imem_depth

    def step(self, thread):
        thread.active_lb = max(thread.active_lb, thread.clock - 1)
        b = self.fetch(thread)
        if not self.legal(b):
            thread.state = FAULTED
            self.fault_thread(thread, "ILLEGAL", thread.clock)
            self.log.append(("illegal", thread.index, thread.pc, thread.clock))
            return
        if b.cname == "wait":
            if thread.pending == 0:
                thread.block = ("wait",)
                thread.slept = True
                thread.state = WAITING
                return
            self.finish_wait(thread)
            self.advance(thread)
            return
        if b.cname == "brr":
            key = (b.rs1 >> 3, b.rs1 & 7)
            if thread.outstanding.get(key, 0):
                thread.block = ("brr", key)
                thread.slept = True
                thread.state = WAITING
                return
            self.finish_brr(thread, b, key)
            return
        if b.tname == "acquire":
            mask = field(b.payload, 51, 44)
            full = [k for k in range(8) if (mask >> k) & 1
                    and thread.outstanding.get((b.lane - 8, k), 0) >= 7]
            if full:
                thread.block = ("acquire", b.lane - 8, full)
                return

        dispatch = thread.clock
        thread.clock += 1
        if b.top != 0:
            self.issue(thread, b, dispatch)
            if thread.state == WOKEN:
                thread.state = RUNNING
        self.control(thread, b, dispatch)

    def finish_wait(self, thread):
        if thread.post_cycles:
            thread.active_lb = max(thread.active_lb, thread.post_cycles.pop(0))
        thread.pending -= 1
        thread.time_m = thread.latest_event
        self.log.append(("wait", thread.index, thread.pc, thread.time_m, thread.clock))
        if thread.slept:
            thread.state = WOKEN
            thread.slept = False

    def finish_brr(self, thread, b, key):
        bit, time = self.latest_bit.get(key, (0, 0))
        thread.time_m = time
        taken = bit == (b.imm & 1)
        self.branches.append({"thread": thread.index, "pc": thread.pc, "op": "brr",
                              "lane": key[0], "tone": key[1], "bit": bit, "m": time,
                              "taken": taken, "cycle_lb": thread.clock})
        if taken:
            thread.pc = field(b.imm, 27, 16)
        else:
            self.advance(thread)
        if thread.slept:
            thread.state = WOKEN
            thread.slept = False

    def control(self, thread, b, dispatch):
        name = b.cname
        regs = thread.regs
        a = regs[b.rs1]
        src = self.src2(thread, b)
        mask32 = 0xFFFFFFFF
        alu = {
            "add": lambda: a + src, "sub": lambda: a - src, "and": lambda: a & src,
            "or": lambda: a | src, "xor": lambda: a ^ src, "sll": lambda: a << (src & 31),
            "srl": lambda: a >> (src & 31), "sra": lambda: signed(a, 32) >> (src & 31),
            "mov": lambda: src, "slt": lambda: int(signed(a, 32) < signed(src, 32)),
            "sltu": lambda: int(a < src), "seq": lambda: int(a == src),
        }
        if name in alu:
            regs[b.rd] = alu[name]() & mask32
            self.advance(thread)
        elif 16 <= b.cop <= 22:
            if b.imm_sel:
                right = signed(b.imm & 0xFFFF, 16) & mask32
            else:
                right = regs[b.imm & 15]
            sa, sb = signed(a, 32), signed(right, 32)
            taken = {"beq": a == right, "bne": a != right, "blt": sa < sb, "bge": sa >= sb,
                     "bltu": a < right, "bgeu": a >= right, "jmp": True}[name]
            self.branches.append({"thread": thread.index, "pc": thread.pc, "op": name,
                                  "taken": taken, "cycle_lb": dispatch})
            if taken:
                thread.pc = field(b.imm, 27, 16)
            else:
                self.advance(thread)
        elif name in ("tnow", "tadd", "tfromm", "tabs"):
            offset = signed(src, 32)
            if name == "tnow":
                self.log.append(("tnow_approximate", thread.index, thread.pc, dispatch))
                thread.time_t = (self.timeline.timebase(dispatch) + offset) & TIME_MASK
            elif name == "tadd":
                thread.time_t = (thread.time_t + offset) & TIME_MASK
            elif name == "tfromm":
                thread.time_t = (thread.time_m + offset) & TIME_MASK
            else:
                thread.time_t = src & 0xFFFFFFFF
            self.advance(thread)
        elif name == "halt":
            thread.state = HALTED
            self.advance(thread)
        else:
            self.advance(thread)

    def issue(self, thread, b, dispatch):
        base = thread.time_m if b.base_m else thread.time_t
        if b.off_sel:
            offset = signed(thread.regs[b.offset & 15], 32)
        else:
            offset = signed(b.offset, 18)
        t = (base + offset) & TIME_MASK
        name = b.tname
        p = b.payload
        entry = {"t": t, "op": name, "lane": b.lane, "thread": thread.index,
                 "seq": thread.seq, "dispatch_lb": dispatch, "pc": thread.pc}
        thread.seq += 1
        insert = dispatch + INSERT_DELAY
        entry["insert"] = insert
        queue_time = self.queue_timeline(b.lane)
        entry["margin"] = time_diff(due_time(t), queue_time.timebase(insert)) // 8 - 1
        on_time = entry["margin"] >= 0
        entry["margin"] -= self.drift(thread, dispatch)
        if name == "timer":
            armed = dispatch + TIMER_DELAY
            fire = self.timeline.reach(word_of(t), armed + TIMER_FIRST)
            if thread.timer is not None and thread.timer[1] > armed:
                self.log.append(("timer_replaced", thread.index, thread.timer[2], armed))
                thread.timers_dropped.add(thread.timer[0])
            thread.timer_id += 1
            thread.timer = (thread.timer_id, fire, t)
            self.push(fire, "timer", (thread.index, thread.timer_id, t))
            self.log.append(("timer_armed", thread.index, t, armed, fire))
            return
        if name == "play":
            amplitude = field(p, 47, 32)
            if field(p, 31, 31):
                amplitude = thread.regs[amplitude & 15] & 0xFFFF
            entry.update(frame=field(p, 51, 48), amp=signed(amplitude, 16), row=field(p, 29, 22),
                         interp=field(p, 21, 18) + 1, length=field(p, 15, 0))
        elif name == "frame":
            entry.update(frame=field(p, 51, 48), freq=field(p, 39, 0), phase=b.wide_phase)
        elif name == "freq":
            entry.update(frame=field(p, 51, 48), freq=field(p, 39, 0))
        elif name == "phase":
            entry.update(frame=field(p, 51, 48), phase=field(p, 39, 0))
        elif name == "vz":
            step = field(p, 39, 0)
            if field(p, 47, 47):
                step = (thread.regs[p & 15] << 8) & PHASE_MASK
            entry.update(frame=field(p, 51, 48), step=step)
        elif name == "acquire":
            mask = field(p, 51, 44)
            entry.update(mask=mask, wrow=field(p, 43, 34), nowake=field(p, 33, 33),
                         length=field(p, 15, 0))
            for k in range(8):
                if (mask >> k) & 1:
                    key = (b.lane - 8, k)
                    thread.outstanding[key] = thread.outstanding.get(key, 0) + 1
        self.entries.append(entry)
        if b.lane >= 8:
            if not on_time:
                entry["late"] = True
                entry["cycle"] = insert
            else:
                entry["cycle"] = self.timeline.reach(due_time(t), insert)
                lag = time_diff(self.timeline.timebase(entry["cycle"]), due_time(t))
                entry["late"] = lag > 8 * SLACK
            self.ro_lanes[b.lane - 8].entries.append(entry)
        else:
            self.out_lanes[b.lane].entries.append(entry)

    def run_threads(self, limit_cycle):
        if self.abort is not None:
            limit_cycle = min(limit_cycle, self.abort - 1)
        for thread in self.threads:
            steps = 0
            while thread.state in (RUNNING, WOKEN) and thread.block is None:
                if thread.clock > limit_cycle or steps > 200000:
                    break
                self.step(thread)
                steps += 1

    def post(self, cycle, source, time, exclude=None, only=None):
        for thread in self.threads:
            if not (self.wake_mask(thread.index) >> source) & 1 or thread.index == exclude:
                continue
            if only is not None and thread.index != only:
                continue
            if thread.pending == 15:
                self.fault_thread(thread, "EVENT_OVERFLOW", cycle)
                self.events.append({"cycle": cycle, "source": source, "thread": thread.index,
                                    "lost": True})
                continue
            thread.pending += 1
            thread.post_cycles.append(cycle)
            posted = self.posted_this_cycle.setdefault(thread.index, [])
            posted.append(time)
            thread.latest_event = latest_time(posted)
            self.events.append({"cycle": cycle, "source": source, "thread": thread.index,
                                "time": time, "pending": thread.pending})

    def unblock(self, cycle):
        rank = 0
        for thread in self.threads:
            if thread.block is None or thread.state in (HALTED, FAULTED, IDLE):
                continue
            kind = thread.block[0]
            resume = False
            if kind == "wait" and thread.pending:
                resume = True
            elif kind == "brr" and not thread.outstanding.get(thread.block[1], 0):
                resume = True
            elif kind == "acquire":
                resume = all(thread.outstanding.get((thread.block[1], k), 0) < 7
                             for k in thread.block[2])
            if resume:
                rank += 1
                thread.active_lb = max(thread.active_lb, cycle)
                thread.block = None
                thread.clock = max(thread.clock, cycle + rank)
                start = getattr(thread, "drift_from", None)
                thread.woken_after_drift = start is not None and cycle > start + LOAD_DROP_SPAN
                b = self.fetch(thread)
                if kind == "wait":
                    self.finish_wait(thread)
                    self.advance(thread)
                elif kind == "brr":
                    self.finish_brr(thread, b, (b.rs1 >> 3, b.rs1 & 7))

    def process_ro(self, lane_index, upto_cycle):
        lane = self.ro_lanes[lane_index]
        timeline = self.timeline
        pending = [e for e in lane.entries if not e.get("done") and e["cycle"] <= upto_cycle]
        pending.sort(key=lambda e: (e["cycle"], queue_key(e, timeline.timebase(e["cycle"]))))
        for entry in pending:
            entry["done"] = True
            lane.take(entry)
            cycle = entry["cycle"]
            seg = timeline.segment(cycle)
            entry["seg"] = seg
            entry["u"] = timeline.to_unwrapped(entry["t"], cycle)
            if entry["late"]:
                lane.faults["LATE"] = True
                self.effect(cycle, cycle + 16, f"readout {lane_index} LATE")
                self.log.append(("ro_late", lane_index, entry["t"], entry["thread"]))
            if entry["op"] in FRAME_OPS:
                lane.apply_frame(entry)
                continue
            if entry["op"] != "acquire":
                continue
            w0_u = entry["u"] & ~7
            last_u = w0_u + 8 * (entry["length"] - 1)
            cut = timeline.cut(seg)
            windows = self.windows[lane_index]
            overlap = bool(windows) and windows[-1]["seg"] == seg and w0_u <= windows[-1]["last_u"]
            if overlap and not entry["late"]:
                self.weight_lock(lane_index, cycle, cycle + 8)
            if entry["late"] or overlap:
                if overlap and (cut is None or w0_u < cut):
                    lane.faults["COLLISION"] = True
                    self.effect(cycle, cycle + 8, f"readout {lane_index} COLLISION")
                    self.log.append(("ro_collision", lane_index, entry["t"], entry["thread"]))
                elif overlap:
                    # the load suppresses the collision and raises LATE instead
                    lane.faults["LATE"] = True
                    self.effect(cycle, timeline.segment_end(seg) + 8, f"readout {lane_index} LATE")
                    self.log.append(("ro_cut_collision", lane_index, entry["t"], entry["thread"]))
                self.push(cycle, "drop", dict(entry, lane_index=lane_index))
                continue
            window = dict(entry, w0=w0_u & TIME_MASK, m=last_u & TIME_MASK, w0_u=w0_u,
                          last_u=last_u, c0=timeline.cycle_of(w0_u, seg), lane_index=lane_index)
            windows.append(window)
            self.window_lock(window, cycle, cut)
            if cut is not None and last_u >= cut:
                # the drop reaches the thread within 24 cycles of the load;
                # the load cycle is the lower bound
                load = timeline.segment_end(seg)
                lane.faults["LATE"] = True
                self.effect(load, load + 8, f"readout {lane_index} LATE at a load")
                self.log.append(("ro_cut", lane_index, entry["t"], entry["thread"], load))
                self.push(load, "drop", dict(window, load_drop=load))
                continue
            self.push(timeline.cycle_of(last_u, seg) + RESULT_DELAY, "result", window)

    def drop(self, entry):
        thread = self.threads[entry["thread"]]
        if "load_drop" in entry:
            self.load_drop_drift(thread, entry["load_drop"])
        for k in range(8):
            if (entry["mask"] >> k) & 1:
                key = (entry["lane_index"], k)
                thread.outstanding[key] = max(thread.outstanding.get(key, 0) - 1, 0)

    # weight locks, by readout lane, as spans of cycles
    def weight_lock(self, lane_index, first, last):
        if self.abort is not None:
            last = min(last, self.abort - 1)
        self.locks.setdefault(lane_index, []).append((first, last))

    def window_lock(self, window, released, cut):
        timeline = self.timeline
        seg = window["seg"]
        last_cycle = timeline.cycle_of(window["last_u"], seg)
        if cut is None or window["last_u"] < cut:
            self.weight_lock(window["lane_index"], released, last_cycle + 11)
        elif window["c0"] <= timeline.segment_end(seg) + LOAD_LAG - 1:
            self.weight_lock(window["lane_index"], released, timeline.segment_end(seg) + 19)
        else:
            self.weight_lock(window["lane_index"], released, released + 8)

    # A window dropped by a load reaches its thread in some cycle up to
    # LOAD_DROP_SPAN after the load cycle, which the manual leaves open. The
    # model takes the load cycle, so a thread that a drop releases dispatches
    # up to that much later than its bound until it next sleeps and is woken
    # after the span, and its entries lose that much margin.
    def load_drop_drift(self, thread, load):
        thread.drift_from = load
        thread.woken_after_drift = False

    def drift(self, thread, dispatch):
        start = getattr(thread, "drift_from", None)
        if start is None or getattr(thread, "woken_after_drift", False):
            return 0
        return LOAD_DROP_SPAN

    def adc_words(self, lane_index, first_cycle, count):
        record = self.adc.get(lane_index)
        out = np.zeros((count, 4), dtype=np.int64)
        if record is None:
            return out
        lo = max(first_cycle, 0)
        hi = min(first_cycle + count, len(record))
        if hi > lo:
            out[lo - first_cycle:hi - first_cycle] = record[lo:hi]
        return out

    def result(self, cycle, window):
        r = window["lane_index"]
        lane = self.ro_lanes[r]
        n = window["length"]
        first = window.get("c0", window["w0"] // 8)
        w0_u = window.get("w0_u", window["w0"])
        seg = window.get("seg", 0)
        x = self.adc_words(r, first, n)
        samples = (w0_u + 8 * np.arange(n, dtype=np.int64))[:, None] + 2 * np.arange(4)
        weights = self.weights.get(r, np.zeros((1024, 8), dtype=np.int64))
        rows = (window["wrow"] + np.arange(n)) % 1024
        shift = self.reg(0x200 + 256 * r) & 31
        thread = self.threads[window["thread"]]
        for k in range(8):
            if not (window["mask"] >> k) & 1:
                continue
            theta = phases(lane.frames[k], samples.ravel(), seg,
                           window.get("position")).reshape(n, 4)
            cos, sin = nco(theta)
            d_i, d_q = demod_word(x, cos, sin)
            w_i = signed_array(weights[rows, k] & 0xFFFF)
            w_q = signed_array(weights[rows, k] >> 16)
            acc_i = int(np.sum(d_i * w_i - d_q * w_q))
            acc_q = int(np.sum(d_i * w_q + d_q * w_i))
            acc_i = signed(acc_i, 52)
            acc_q = signed(acc_q, 52)
            value_i = int(sat(acc_i >> shift, 32))
            value_q = int(sat(acc_q >> shift, 32))
            base = 0x210 + 256 * r + 16 * k
            ci = signed(self.reg(base), 16)
            cq = signed(self.reg(base + 4), 16)
            threshold = signed(self.reg(base + 8), 32)
            bit = discriminate(value_i, value_q, ci, cq, threshold)
            record = {"m": window["m"], "lane": r, "tone": k, "bit": bit,
                      "thread": window["thread"], "i": value_i, "q": value_q, "cycle": cycle}
            self.records.append(record)
            self.effect(cycle - 2, cycle, "record")
            self.latest_bit[(r, k)] = (bit, window["m"])
            thread.outstanding[(r, k)] = max(thread.outstanding.get((r, k), 0) - 1, 0)
            exclude = window["thread"] if window["nowake"] else None
            self.post(cycle, 8 * r + k, window["m"], exclude)

    def run(self):
        self.start_threads()
        for trig in self.triggers:
            self.push(trig["cycle"] + TRIGGER_DELAY, "trigger", trig["input"])
        end = self.cycles
        while True:
            self.run_threads(end)
            candidates = [h[0] for h in self.heap[:1]]
            for lane in self.ro_lanes:
                cycles = [e["cycle"] for e in lane.entries if not e.get("done")]
                if cycles:
                    candidates.append(min(cycles))
            if not candidates:
                break
            cycle = max(min(candidates), 0)
            if cycle > end + 64 or self.aborted(cycle):
                break
            for r in range(self.n_ro):
                self.process_ro(r, cycle)
            self.posted_this_cycle = {}
            popped = []
            while self.heap and self.heap[0][0] <= cycle:
                popped.append(heapq.heappop(self.heap))
            popped.sort(key=lambda item: (item[2] != "result", item[3]["lane_index"]
                                          if item[2] == "result" else 0, item[1]))
            for _, _, kind, data in popped:
                if kind == "result":
                    self.result(cycle, data)
                elif kind == "timer":
                    index, ident, t = data
                    if ident not in self.threads[index].timers_dropped:
                        self.post(cycle, 20, t, only=index)
                elif kind == "trigger":
                    seen = self.timeline.timebase(cycle - TRIGGER_DELAY)
                    self.post(cycle, 16 + data, (seen + 8 * TRIGGER_DELAY) & TIME_MASK)
                elif kind == "drop":
                    self.drop(data)
            self.unblock(cycle)
        for lane in self.out_lanes:
            self.process_output(lane)
        self.sequencer_end()
        if self.abort is not None:
            for thread in self.threads:
                thread.state = IDLE
        return self

    def sequencer_end(self):
        """Bounds of the cycles in which the sequencer counts as running. It
        surely runs through sure_end, since a thread is active until its last
        wake and its halt, whose dispatch the model knows only as a lower
        bound. It surely stops at stop, or never when a thread sleeps for
        good; otherwise the end is open."""
        active = [t for t in self.threads if t.state in (RUNNING, WAITING, WOKEN)]
        self.sure_end = max([t.active_lb for t in self.threads] + [self.run_cycle])
        self.stop = None
        if self.abort is not None:
            if active:
                self.sure_end = max(self.sure_end, self.abort)
                self.stop = self.abort + 1
            self.running_at_end = False
        elif active:
            self.sure_end = max(self.sure_end, self.cycles)
            if all(t.block is not None for t in active):
                self.stop = float("inf")
            self.running_at_end = True if self.stop else None
        else:
            self.running_at_end = False

    def imem_refused(self, cycle):
        """True while the sequencer runs, None where its end is open. RUN
        acts at run_cycle, and running counts from the cycle after."""
        if cycle <= self.run_cycle:
            return False
        if cycle <= self.sure_end:
            return True
        if self.stop is not None and cycle >= self.stop:
            return False
        if self.abort is not None and cycle >= self.abort + 1:
            return False
        return None

    def queue_timeline(self, lane_index):
        """Output lanes judge their queues on their own time, readout lanes
        and timers on the timebase."""
        return self.lane_timeline if lane_index < 8 else self.timeline

    def release(self, entries):
        """Queue of one output lane, cycle by cycle against the lane's time.
        Sets each entry's cycle (released, or found late), its late flag and
        the order in which it left."""
        timeline = self.lane_timeline
        waiting = sorted(entries, key=lambda e: e["insert"])
        queue = []
        order = 0
        k = 0
        cycle = waiting[0]["insert"] if waiting else 0
        while k < len(waiting) or queue:
            if not queue:
                cycle = max(cycle, waiting[k]["insert"])

            # inserts
            while k < len(waiting) and waiting[k]["insert"] <= cycle:
                entry = waiting[k]
                k += 1
                if time_diff(timeline.timebase(entry["insert"]), due_time(entry["t"])) >= 0:
                    entry["late"], entry["cycle"], entry["order"] = True, entry["insert"], order
                    order += 1
                    continue
                entry["late"] = False
                place = next((i for i, other in enumerate(queue) if queue_before(entry, other)),
                             len(queue))
                queue.insert(place, entry)

            # up to two releases at the head
            count = 0
            while queue and count < 2:
                lag = time_diff(timeline.timebase(cycle), due_time(queue[0]["t"]))
                if lag < 0:
                    break
                entry = queue.pop(0)
                entry["cycle"], entry["order"] = cycle, order
                entry["late"] = lag > 8 * SLACK
                order += 1
                count += 1

            following = []
            if queue:
                following.append(cycle + 1 if count == 2
                                 else timeline.reach(due_time(queue[0]["t"]), cycle + 1))
            if k < len(waiting):
                following.append(waiting[k]["insert"])
            if following:
                cycle = max(min(following), cycle + 1)

    def process_output(self, lane):
        timeline = self.lane_timeline
        self.release(lane.entries)
        entries = sorted((e for e in lane.entries if not self.aborted(e["cycle"])),
                         key=lambda e: (e["cycle"], e["order"]))
        lane.pulses = []
        slots = [[], []]
        changes = {}
        seg = 0
        for entry in entries:
            lane.take(entry)
            t = entry["t"]
            cycle = entry["cycle"]
            if timeline.segment(cycle) != seg:
                # a load cuts every pulse released before it
                seg = timeline.segment(cycle)
                slots = [[], []]
            u = timeline.to_unwrapped(t, cycle)
            word = u & ~7
            entry["seg"], entry["u"] = seg, u
            word_cycle = timeline.cycle_of(word, seg)
            cut = timeline.cut(seg)
            if entry["late"]:
                lane.faults["LATE"] = True
                muted = cycle + LATE_MUTE_DELAY
                by_load = timeline.segment(entry["insert"]) != seg
                lane.fault_cycles.append(muted)
                lane.fault_raised["LATE"].append(muted)
                if by_load:
                    lane.load_mutes.append((seg, muted))
                self.effect(cycle, muted + 16, f"lane {lane.index} LATE")
                self.log.append(("late", lane.index, t, entry["thread"], entry["op"], cycle))
                if entry["op"] in FRAME_OPS:
                    lane.apply_frame(entry)
                continue
            if cut is not None and word >= cut:
                # released before a load, for a word the lane never outputs
                if entry["op"] in FRAME_OPS:
                    lane.apply_frame(entry)
                else:
                    self.load_late(lane, seg)
                self.log.append(("cut", lane.index, t, entry["thread"], entry["op"], cycle))
                continue
            if entry["op"] in FRAME_OPS:
                lane.apply_frame(entry)
                for s, pulses in enumerate(slots):
                    if pulses and pulses[-1]["frame"] == entry["frame"] \
                            and pulses[-1]["start"] <= u <= pulses[-1]["end"]:
                        self.change(lane, changes, (seg, s, word), word_cycle, cycle)
                continue
            if entry["op"] != "play":
                continue
            free = [s for s in (0, 1) if not slots[s] or slots[s][-1]["end"] < u]
            if not free:
                self.collision(lane, word_cycle, "both slots busy", entry, cycle)
                continue
            s = free[0]
            if slots[s] and u - slots[s][-1]["start"] < SPACING:
                self.collision(lane, word_cycle, "spacing", entry, cycle)
                continue
            if changes.get((seg, s, word), 0) >= 2:
                self.collision(lane, word_cycle, "third change", entry, cycle)
                continue
            changes[(seg, s, word)] = changes.get((seg, s, word), 0) + 1
            end = u + entry["length"] - 1
            last_cycle = timeline.cycle_of(end, seg)
            if cut is not None and end >= cut:
                last_cycle = timeline.cycle_of(cut, seg) - 1
                self.load_late(lane, seg)
            pulse = dict(entry, slot=s, start=u, end=end, first_cycle=word_cycle,
                         last_cycle=last_cycle)
            slots[s].append(pulse)
            lane.pulses.append(pulse)
        self.bank_swaps(lane)

    def bank_swaps(self, lane):
        """A request acting in cycle r is judged from the word of cycle r + 8,
        and the swap falls on the first word with both slots idle and no
        pulse starting in the next two words."""
        active = (self.reg(REG_BANK_SEL) >> lane.index) & 1
        swaps = [(None, active)]
        requested = active
        judged_from = None

        def swap_cycle(first):
            cycle = first
            while True:
                cycle = first_idle_cycle(lane.pulses, cycle)
                starts = [p["first_cycle"] for p in lane.pulses
                          if cycle < p["first_cycle"] <= cycle + 2]
                if not starts:
                    return cycle
                cycle = min(starts)

        writes = sorted((w["cycle"] + 1, (w["value"] >> lane.index) & 1)
                        for w in self.timed_writes if w["addr"] == REG_BANK_SEL)
        for acts, value in writes + [(None, None)]:
            if judged_from is not None:
                cycle = swap_cycle(judged_from)
                if acts is None or cycle < acts + 8:
                    active = requested
                    swaps.append((cycle, active))
                    self.log.append(("bank", lane.index, cycle, active))
                    judged_from = None
            if acts is None:
                break
            if value != requested or judged_from is None:
                judged_from = acts + 8 if value != active else None
            requested = value
        lane.swaps = swaps
        for pulse in lane.pulses:
            pulse["bank"] = [bank for cycle, bank in swaps
                             if cycle is None or cycle <= pulse["first_cycle"]][-1]

    def load_late(self, lane, seg):
        """A load that cuts a pulse of the lane raises LATE in L + 8, and the
        lane mutes from the word of L + 9."""
        cycle = self.lane_timeline.cycle_of(self.lane_timeline.cut(seg), seg)
        if cycle in lane.fault_raised["LATE"] or self.aborted(cycle):
            return
        self.effect(cycle, cycle, f"lane {lane.index} LATE at a load")
        lane.faults["LATE"] = True
        lane.fault_cycles.append(cycle)
        lane.fault_raised["LATE"].append(cycle)
        self.log.append(("load_late", lane.index, cycle))

    def change(self, lane, changes, key, cycle, released):
        changes[key] = changes.get(key, 0) + 1
        if changes[key] > 2:
            self.collision(lane, cycle, "third change", None, released)

    def collision(self, lane, cycle, why, entry, released):
        self.effect(released, cycle, f"lane {lane.index} COLLISION")
        lane.faults["COLLISION"] = True
        lane.fault_cycles.append(cycle)
        lane.fault_raised["COLLISION"].append(cycle)
        self.log.append(("collision", lane.index, cycle, why, entry and entry["thread"]))

    def lane_samples(self, lane, first_cycle, count, mute=True):
        """Mixer words of cycles first_cycle on, after mute, LANE_EN and
        abort."""
        timeline = self.lane_timeline
        total = np.zeros(8 * count, dtype=np.int64)
        for seg in range(timeline.output_segment(first_cycle),
                         timeline.output_segment(first_cycle + count - 1) + 1):
            low = first_cycle if seg == 0 else max(first_cycle, timeline.starts[seg] + LOAD_LAG)
            cut = timeline.cut(seg)
            last = first_cycle + count
            if cut is not None:
                last = min(last, timeline.cycle_of(cut, seg))
            start = timeline.output_unwrapped(low)
            offset = 8 * (low - first_cycle)
            for pulse in lane.pulses:
                if pulse["seg"] != seg:
                    continue
                lo = max(pulse["start"], start)
                hi = min(pulse["end"], start + 8 * (last - low) - 1)
                if hi < lo:
                    continue
                s = np.arange(lo, hi + 1, dtype=np.int64)
                n = s - pulse["start"]
                mem = self.wave.get((lane.index, pulse["bank"]), np.zeros(4096, dtype=np.int64))
                points = mem[(16 * pulse["row"] + np.arange(4096)) % 4096]
                v_i = interpolate(signed_array(points & 0xFFFF), n, pulse["interp"])
                v_q = interpolate(signed_array(points >> 16), n, pulse["interp"])
                u_i = scale(v_i, pulse["amp"])
                u_q = scale(v_q, pulse["amp"])
                theta = phases(lane.frames[pulse["frame"]], s, seg, pulse["position"])
                cos, sin = nco(theta)
                total[offset + lo - start:offset + hi - start + 1] += u_i * cos - u_q * sin
        out = mix_sum(total).reshape(count, 8)
        self.silence_after_abort(out, first_cycle)
        for w in range(count if mute else 0):
            if self.muted(lane, first_cycle + w):
                out[w] = 0
        for w in range(count):
            if not self.lane_enabled(lane, first_cycle + w):
                out[w] = 0
        return out

    def lane_enabled(self, lane, cycle):
        """LANE_EN gates the mixer words from the second cycle after its
        write handshake."""
        value = self.reg(REG_LANE_EN)
        for write in sorted(self.timed_writes, key=lambda w: w["cycle"]):
            if write["addr"] == REG_LANE_EN and write["cycle"] + 2 <= cycle:
                value = write["value"]
        return bool((value >> lane.index) & 1)

    def muted(self, lane, cycle):
        """Muted from a fault until every raised bit is cleared by a write of
        its own, then until the first cycle with both slots idle from the
        cycle in which the bits read zero."""
        cleared_all = None
        for kind, raised in lane.fault_raised.items():
            raised = [f for f in raised if f <= cycle]
            if not raised:
                continue
            bit = lane.index + (8 if kind == "COLLISION" else 0)
            clears = [w["cycle"] + 1 for w in self.timed_writes
                      if w["addr"] == REG_LANE_FAULT and (w["value"] >> bit) & 1
                      and max(raised) <= w["cycle"] + 1 <= cycle]
            if not clears:
                return True
            cleared_all = max(cleared_all or 0, min(clears))
        if cleared_all is None:
            return False
        # the clear acts in cleared_all and the bits read zero from the next
        # cycle, which is the first mixer word with no fault bit set
        return first_idle_cycle(lane.pulses, cleared_all + 1) > cycle

    def load_mutes(self):
        """Mutes by entries that a forward load made late which fall in the
        words computed before the load, each with the first word on
        dac_data_o that the mute silences."""
        found = []
        for lane in self.out_lanes:
            first = {}
            for seg, muted in lane.load_mutes:
                first[seg] = min(muted, first.get(seg, muted))
            for seg, muted in sorted(first.items()):
                load = self.timeline.starts[seg]
                last = load + LOAD_LAG - 1
                if not load <= muted <= last or self.aborted(muted):
                    continue
                words = self.lane_samples(lane, muted, last - muted + 1, mute=False)
                sounding = [muted + k for k, word in enumerate(words) if word.any()]
                sounding = [c for c in sounding if self.lane_enabled(lane, c)]
                if sounding and self.muted(lane, sounding[0]):
                    found.append({"lane": lane.index, "load": load,
                                  "muted": muted + pd.LATENCY,
                                  "silenced": sounding[0] + pd.LATENCY})
        return found

    def timebases(self, first_cycle=0, count=None):
        count = self.cycles - first_cycle if count is None else count
        return [self.timeline.timebase(c) for c in range(first_cycle, first_cycle + count)]

    def lane_zero(self, lane, count):
        """Mixer words of cycles 0 to count - 1 that mute or LANE_EN zero."""
        return np.array([self.muted(lane, c) or not self.lane_enabled(lane, c)
                         for c in range(count)], dtype=bool)

    def dac(self, first_cycle=0, count=None):
        """Words on dac_data_o: every lane's mixer stream through its
        predistorter, 5 cycles later. A lane whose active set stays the
        identity passes its mixer words through unchanged."""
        count = self.cycles - first_cycle if count is None else count
        last = first_cycle + count
        mixer = {lane.index: self.lane_samples(lane, 0, last) for lane in self.out_lanes}
        commits = self.pd_regs.active_sets()
        plain = [lane for lane in range(self.n_out)
                 if all(is_identity(c) for c in commits[lane].values())]
        out = {}
        self.clips = {}
        for lane in plain:
            words = np.zeros((last, 8), dtype=np.int64)
            words[pd.LATENCY:] = mixer[lane][:last - pd.LATENCY]
            out[lane] = words
        if len(plain) < self.n_out:
            zero = [self.lane_zero(lane, last) for lane in self.out_lanes]
            filtered, clip, _, _ = pd.run([mixer[k] for k in range(self.n_out)], zero,
                                          np.zeros(last, dtype=bool), commits, n_out=self.n_out)
            for lane in range(self.n_out):
                if lane not in plain:
                    out[lane] = filtered[lane]
                # words from the abort on are free or zero, see abort_clips
                self.clips[lane] = [c for c in range(last)
                                    if clip[lane][c] and not self.aborted(c)]
        for lane in out:
            self.silence_after_abort(out[lane], 0)
            out[lane] = out[lane][first_cycle:last]
        return out

    def lane_fault_set(self, lane, kind):
        """A lane fault bit stays set when it was raised after the last write of one that clears it."""
        if not lane.faults[kind]:
            return False
        bit = lane.index + (8 if kind == "COLLISION" else 0)
        clears = [w["cycle"] + 1 for w in self.timed_writes
                  if w["addr"] == REG_LANE_FAULT and (w["value"] >> bit) & 1]
        if not clears or not lane.fault_raised[kind]:
            return True
        return max(lane.fault_raised[kind]) >= max(clears)

    def faults(self):
        return {
            "lane_late": [k for k, l in enumerate(self.out_lanes) if self.lane_fault_set(l, "LATE")],
            "lane_collision": [k for k, l in enumerate(self.out_lanes)
                               if self.lane_fault_set(l, "COLLISION")],
            "ro_late": [k for k, l in enumerate(self.ro_lanes) if l.faults["LATE"]],
            "ro_collision": [k for k, l in enumerate(self.ro_lanes) if l.faults["COLLISION"]],
            "thread": {k: sorted(v) for k, v in self.thread_faults.items()},
            "pd_clip": [k for k in range(self.n_out) if (self.pd_clip()[0] >> k) & 1],
        }

    def pd_reads(self):
        """Expected predistorter register reads of the case. A PD_CLIP read
        leaves out the lanes whose bit is not decided in its cycle."""
        states = self.clip_bits()
        expected = []
        for read in self.reads:
            if read["addr"] == pd_regs.REG_PD_CLIP:
                cycle = read["cycle"]
                if not 0 <= cycle <= self.cycles:
                    raise ValueError(f"PD_CLIP read at cycle {cycle} lies outside the case")
                value = mask = 0
                for lane, bits in states.items():
                    if bits[cycle] is None:
                        continue
                    mask |= 1 << lane
                    value |= bits[cycle] << lane
                if mask != (1 << self.n_out) - 1:
                    self.log.append(("pd_clip_read_open", cycle, [
                        lane for lane, bits in states.items() if bits[cycle] is None]))
                expected.append(dict(read, value=value, mask=mask, resp=0))
                continue
            answer = self.pd_regs.readback(read["addr"], read["cycle"])
            if answer is not None:
                expected.append(dict(read, value=answer[0], mask=0xFFFFFFFF, resp=answer[1]))
        return expected

    def clip_bits(self):
        """CLIP of every lane by read cycle, 0 to cycles, None where not decided."""
        if self.clip_states is None:
            # clips of the whole case, whatever span an earlier call asked for
            self.dac()
            self.quiet_end()
            self.clip_states = self.pd_regs.clip_timeline(self.clips, self.cycles,
                                                          self.abort_clips())
        return self.clip_states

    def pd_clip(self):
        """PD_CLIP at the end of the case, and the lanes whose bit is not
        decided there."""
        bits, open_lanes = 0, []
        for lane, states in self.clip_bits().items():
            if states[-1] is None:
                open_lanes.append(lane)
            else:
                bits |= states[-1] << lane
        return bits, open_lanes

    def clip_irq(self):
        """irq_o as the clip group drives it in cycles 0 to cycles - 1, as
        runs [first, last, value], value None where it is not decided. It
        follows CLIP and IRQ_EN bit 4 one cycle late."""
        enable = self.reg(pd_regs.REG_IRQ_EN)
        writes = sorted((w for w in self.timed_writes if w["addr"] == pd_regs.REG_IRQ_EN),
                        key=lambda w: w["cycle"])
        states = self.clip_bits()
        values = [0]
        for cycle in range(self.cycles - 1):
            for write in writes:
                if write["cycle"] < cycle:
                    enable = write["value"]
            if not (enable >> pd_regs.IRQ_CLIP) & 1:
                values.append(0)
                continue
            bits = [states[lane][cycle] for lane in states]
            values.append(1 if 1 in bits else None if None in bits else 0)
        runs = []
        for cycle, value in enumerate(values):
            if runs and runs[-1][2] == value:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle, value])
        return runs

    def abort_clips(self):
        """Per lane, the free words after an abort that may clip. A free word
        takes each of its mixer samples as the model has it or as zero, so it
        may clip when the sum of its taps' magnitudes times the largest
        samples in their reach saturates."""
        if self.abort is None:
            return {}
        first, last = self.free_words()
        low = max(0, first - pd.LATENCY - 2)
        mixer = {lane.index: np.abs(self.lane_samples(lane, low, last - low + 1)).max(axis=1)
                 for lane in self.out_lanes}
        commits = self.pd_regs.active_sets()
        maybe = {}
        for lane in range(self.n_out):
            acting = sorted(commits[lane])
            for cycle in range(first, last + 1):
                # word w = cycle - 5 takes own words w - 2 to w + 1 and source
                # words w - 1 to w + 1, with the set of a commit acting by w + 1
                before = [k for k in acting if k <= cycle - pd.LATENCY + 1]
                coef = commits[lane][before[-1]] if before else pd.identity()
                own = max(mixer[lane][max(0, cycle - pd.LATENCY - 2 - low):
                                      cycle - pd.LATENCY + 2 - low], default=0)
                reach = sum(abs(h) for h in coef.taps) * int(own)
                for source in coef.sources:
                    if source.enable and source.lane < self.n_out:
                        peak = max(mixer[source.lane][max(0, cycle - pd.LATENCY - 1 - low):
                                                      cycle - pd.LATENCY + 2 - low], default=0)
                        reach += sum(abs(g) for g in source.taps) * int(peak)
                if pd.round_sat([reach, -reach])[1].any():
                    maybe.setdefault(lane, []).append(cycle)
        return maybe

    def quiet_end(self):
        """Fails when a lane that a non-identity set filters, or one of its
        sources, still sounds in the mixer words that reach dac_data_o after
        the case's last cycle, since a clip there would set CLIP unseen."""
        if self.abort is not None:
            return
        first = self.cycles - pd.LATENCY - 2
        sounding = set()
        for lane in self.out_lanes:
            ends = [p["last_cycle"] for p in lane.pulses if p["last_cycle"] >= first]
            if ends and self.lane_samples(lane, first, max(ends) - first + 1).any():
                sounding.add(lane.index)
        for lane, sets in self.pd_regs.active_sets().items():
            for coef in sets.values():
                if is_identity(coef):
                    continue
                heard = {lane} | {s.lane for s in coef.sources if s.enable}
                if heard & sounding:
                    raise ValueError(
                        f"lane {lane} can still clip after the last cycle of the case, so "
                        "PD_CLIP at its end is not decided; run the case longer")

    def thread_states(self):
        return [t.state for t in self.threads]

    def min_margin(self):
        margins = [e["margin"] for e in self.entries]
        return min(margins) if margins else None

    def result_stream(self, pattern):
        """Records through the FIFO and the stream under a TREADY pattern."""
        clears = [w["cycle"] + 1 for w in self.timed_writes
                  if w["addr"] == REG_MISC_FAULT and (w["value"] >> 1) & 1]
        return stream.outcome(self.records, pattern, clears, self.cycles, self.reads, self.abort)

    def illegal_bundles(self):
        return [{"thread": item[1], "pc": item[2], "cycle": item[3]}
                for item in self.log if item[0] == "illegal"]


class HostPort:
    """Outcome of the host's memory bursts, beat by beat in each beat's access
    cycle. Without the handshake cycles seen in the simulation, a burst's
    address goes out in its cycle X and its beats access the memory within
    SPAN + 2 beats cycles of X, and a beat whose outcome changes in that span
    is an edge beat, left to the run with the handshakes."""

    SPAN = 10
    GUARD = 4

    def __init__(self, model):
        self.model = model
        self.undecided = []
        self.violations = []
        self.imem = {}
        self.unsure = set()

    def decode(self, address):
        model = self.model
        if address < 16 * model.imem_depth:
            return ("imem", address // 16)
        if 0x0010_0000 <= address < 0x0010_0000 + 0x8000 * model.n_out:
            offset = address - 0x0010_0000
            return ("wave", offset // 0x8000, (offset >> 14) & 1, (offset & 0x3FFF) // 4)
        if 0x0020_0000 <= address < 0x0020_0000 + 0x8000 * model.n_ro:
            offset = address - 0x0020_0000
            return ("weight", offset // 0x8000, (offset & 0x7FFF) // 32, (offset >> 4) & 1)
        return None

    def refused(self, target, cycle):
        """True or False, or None where the manual leaves it open."""
        model = self.model
        if target[0] == "imem":
            return model.imem_refused(cycle)
        if target[0] == "wave":
            lane, bank = target[1], target[2]
            active = [b for c, b in getattr(model.out_lanes[lane], "swaps", [(None, 0)])
                      if c is None or c - 7 <= cycle][-1]
            requested = (model.reg(REG_BANK_SEL) >> lane) & 1
            for write in model.timed_writes:
                if write["addr"] == REG_BANK_SEL and write["cycle"] + 1 <= cycle:
                    requested = (write["value"] >> lane) & 1
            return bank in (active, requested)
        return any(first <= cycle <= last for first, last in model.locks.get(target[1], []))

    def words(self, target):
        """The keys of one beat: a bundle, or four 32-bit words."""
        if target[0] == "imem":
            return [target]
        if target[0] == "wave":
            _, lane, bank, point = target
            return [("wave", lane, bank, (point + k) % 4096) for k in range(4)]
        _, lane, row, half = target
        return [("weight", lane, row, 4 * half + k) for k in range(4)]

    def read_word(self, key):
        model = self.model
        if key[0] == "imem":
            if key[1] in self.imem:
                return self.imem[key[1]]
            if key[1] < len(model.imem) and model.imem[key[1]] is not None:
                return model.imem[key[1]]
            return 0
        if key[0] == "wave":
            mem = model.wave.get((key[1], key[2]))
            return 0 if mem is None else int(mem[key[3]]) & 0xFFFFFFFF
        mem = model.weights.get(key[1])
        return 0 if mem is None else int(mem[key[2], key[3]]) & 0xFFFFFFFF

    def known(self, key):
        if key in self.unsure:
            return False
        if key[0] == "imem":
            loaded = key[1] < len(self.model.imem) and self.model.imem[key[1]] is not None
            return key[1] in self.imem or loaded
        if key[0] == "wave":
            return key in self.model.known
        return ("weight", key[1], key[2]) in self.model.known

    def write_word(self, key, value, used):
        model = self.model
        self.unsure.discard(key)
        if key[0] == "imem":
            if key[1] < len(model.imem) and model.imem[key[1]] not in (None, value):
                raise ValueError(f"host write changes bundle {key[1]} of the program; "
                                 f"not modelled")
            self.imem[key[1]] = value
            return
        if key[0] == "wave":
            mem = model.wave.setdefault((key[1], key[2]), np.zeros(4096, dtype=np.int64))
            index = key[3]
            model.known.add(key)
        else:
            mem = model.weights.setdefault(key[1], np.zeros((1024, 8), dtype=np.int64))
            index = (key[2], key[3])
            model.known.add(("weight", key[1], key[2]))
        if key in used and int(mem[index]) & 0xFFFFFFFF != value:
            raise ValueError(f"host write changes {key}, which the program reads; not modelled")
        mem[index] = value

    def beat_value(self, keys):
        if keys[0][0] == "imem":
            return self.read_word(keys[0])
        return sum(self.read_word(key) << (32 * j) for j, key in enumerate(keys))

    def store(self, keys, value, used):
        if keys[0][0] == "imem":
            self.write_word(keys[0], value, used)
            return
        for j, key in enumerate(keys):
            self.write_word(key, (value >> (32 * j)) & 0xFFFFFFFF, used)

    def used(self):
        """Memory words that the program's pulses and windows read."""
        model = self.model
        words = set()
        for lane in model.out_lanes:
            for pulse in lane.pulses:
                count = (pulse["length"] - 1) // pulse["interp"] + 2
                for k in range(count):
                    words.add(("wave", lane.index, pulse["bank"], (16 * pulse["row"] + k) % 4096))
        for r, windows in model.windows.items():
            for window in windows:
                for n in range(window["length"]):
                    for k in range(8):
                        words.add(("weight", r, (window["wrow"] + n) % 1024, k))
        return words

    def beat_cycles(self, access, seen, busy=()):
        """Access cycle of each beat, as a list of candidates. A write beat
        accesses its memory in the cycle after its W handshake. Read beats
        take the cycles from the second after the AR handshake that no write
        beat uses (busy), one a cycle, and beat k waits for a cycle after the
        R handshake of beat k - 4."""
        beats = access["beats"]
        if seen is None:
            first = access["cycle"]
            span = range(first - self.GUARD, first + self.SPAN + 2 * beats + self.GUARD + 1)
            return [list(span)] * beats
        if access["kind"] == "write":
            return [[cycle + 1] for cycle in seen["beats"]]
        cycles = []
        for k in range(beats):
            low = seen["address"] + 2 if k == 0 else cycles[-1] + 1
            if k >= 4:
                low = max(low, seen["beats"][k - 4] + 1)
            while low in busy:
                low += 1
            cycles.append(low)
        return [[cycle] for cycle in cycles]

    def offer_cycles(self, access, seen, cycles):
        """Cycle from which each read beat is offered on the R channel: the
        third after its access, or the one after the R handshake of the beat
        before it if that is later."""
        offers = []
        for k in range(access["beats"]):
            offer = cycles[k][-1] + 3
            if k > 0:
                offer = max(offer, seen["beats"][k - 1] + 1)
            offers.append(offer)
        return offers

    def run(self, timing=None, ready_held=True):
        """Responses and read data of every burst, None for an edge beat.
        timing maps (cycle, kind) of a burst to the handshake cycles seen:
        address, and beats (W or R). With ready_held, RREADY was high
        throughout, so every R handshake falls in the cycle its beat is first
        offered."""
        used = self.used()
        results = []
        busy = set()
        for (_, kind), seen in (timing or {}).items():
            if kind == "write":
                busy.update(cycle + 1 for cycle in seen["beats"])
        for access in sorted(self.model.host, key=lambda a: a["cycle"]):
            first = access["cycle"]
            seen = None
            if timing is not None:
                seen = timing.get((first, access["kind"]))
                if seen is None or len(seen["beats"]) < access["beats"]:
                    results.append({"cycle": first, "kind": access["kind"],
                                    "addr": access["addr"], "missing": True})
                    continue
            cycles = self.beat_cycles(access, seen, busy)
            offers = None
            if seen is not None and access["kind"] == "read":
                offers = self.offer_cycles(access, seen, cycles)
            responses, data, edge = [], [], False
            for beat in range(access["beats"]):
                address = access["addr"] + 16 * beat
                target = self.decode(address)
                if target is None:
                    responses.append(DECERR)
                    data.append(0)
                    continue
                outcomes = {self.refused(target, c) for c in cycles[beat]}
                if None in outcomes:
                    self.undecided.append((first, address, "the end of the run is open"))
                    outcomes.discard(None)
                if offers is not None:
                    handshake = seen["beats"][beat]
                    if handshake < offers[beat] or ready_held and handshake != offers[beat]:
                        self.violations.append(
                            f"read {access['addr']:08x} at cycle {first} beat {beat}: R "
                            f"handshake in cycle {handshake}, offered from cycle "
                            f"{offers[beat]} after its access in cycle {cycles[beat][-1]}")
                keys = self.words(target)
                if len(outcomes) != 1:
                    if seen is not None and outcomes:
                        self.undecided.append((first, address, "the read-ahead order is open"))
                    edge = True
                    responses.append(None)
                    data.append(None)
                    if access["kind"] == "write":
                        self.unsure.update(keys)
                    continue
                if outcomes.pop():
                    responses.append(SLVERR)
                    data.append(0)
                elif access["kind"] == "write":
                    value = int(access["data"][beat], 16)
                    self.store(keys, value, used)
                    responses.append(OKAY)
                    data.append(value)
                elif any(key in self.unsure for key in keys):
                    # written by an edge beat, known once the handshakes are
                    edge = True
                    responses.append(OKAY)
                    data.append(None)
                else:
                    if not all(self.known(key) for key in keys):
                        self.undecided.append((first, address, "content unknown"))
                    responses.append(OKAY)
                    data.append(self.beat_value(keys))
            result = {"cycle": first, "kind": access["kind"], "addr": access["addr"],
                      "resp": responses, "edge": edge,
                      "data": [None if d is None else f"{d:032x}" for d in data]}
            if access["kind"] == "write":
                for code in (DECERR, SLVERR, None, OKAY):
                    if code in responses:
                        result["bresp"] = code
                        break
            results.append(result)
        return results

    def readback(self, regions, running):
        """Expected beats of a read after the program of each (address,
        beats) region, with the lanes on the banks that the program loaded.
        running is None where the manual leaves it open."""
        beats = []
        for address, count in regions:
            for beat in range(count):
                target = self.decode(address + 16 * beat)
                keys = self.words(target)
                if target[0] == "imem" and running is None:
                    beats.append(None)
                elif target[0] == "imem" and running:
                    beats.append((SLVERR, 0))
                elif not all(self.known(key) for key in keys):
                    beats.append(None)
                    self.undecided.append((None, address + 16 * beat, "content unknown"))
                else:
                    beats.append((OKAY, self.beat_value(keys)))
        return beats


def first_idle_cycle(pulses, cycle):
    moved = True
    while moved:
        moved = False
        for pulse in pulses:
            if pulse["first_cycle"] <= cycle <= pulse["last_cycle"]:
                cycle = pulse["last_cycle"] + 1
                moved = True
    return cycle


def is_identity(coef):
    reference = pd.identity()
    return coef.taps == reference.taps and not any(s.enable for s in coef.sources)


def latest_time(times):
    latest = times[0]
    for t in times[1:]:
        if time_diff(t, latest) > 0:
            latest = t
    return latest


def due_time(t):
    return (word_of(t) - 8 * RELEASE_LEAD) & TIME_MASK


def queue_before(entry, other):
    """A new entry goes ahead of the first queued entry that it comes before."""
    diff = time_diff(entry["t"], other["t"])
    return diff < 0 or (diff == 0 and entry["thread"] < other["thread"])


def queue_key(entry, reference):
    return (time_diff(entry["t"], reference), entry["thread"], entry["seq"])


def signed_array(values):
    values = np.asarray(values, dtype=np.int64) & 0xFFFF
    return np.where(values >= 0x8000, values - 0x10000, values)


def dac_hex(words):
    text = []
    for row in words:
        value = 0
        for j, sample in enumerate(row):
            value |= (int(sample) & 0xFFFF) << (16 * j)
        text.append(f"{value:032x}")
    return text


def record_hex(record):
    value = record["m"] & TIME_MASK
    value |= record["lane"] << 48
    value |= record["tone"] << 52
    value |= record["bit"] << 55
    value |= record["thread"] << 56
    value |= (record["i"] & 0xFFFFFFFF) << 64
    value |= (record["q"] & 0xFFFFFFFF) << 96
    return f"{value:032x}"


def main(argv):
    import argparse
    import os
    import adc

    parser = argparse.ArgumentParser(description="run the reference model on a case")
    parser.add_argument("case")
    parser.add_argument("--out", help="folder for expected-value files")
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        case = json.load(handle)
    record = adc.record(case)
    model = Model(case, record).run()
    print("faults", model.faults())
    print("records", len(model.records), "branches", len(model.branches),
          "min margin", model.min_margin())
    for line in model.log:
        print("log", *line)
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        for lane, words in model.dac().items():
            with open(os.path.join(args.out, f"dac{lane}.hex"), "w") as handle:
                handle.write("\n".join(dac_hex(words)) + "\n")
        for lane, words in record.items():
            with open(os.path.join(args.out, f"adc{lane}.hex"), "w") as handle:
                handle.write("\n".join(adc.word_hex(words)) + "\n")
        with open(os.path.join(args.out, "timebase.hex"), "w") as handle:
            handle.write("".join(f"{t:012x}\n" for t in model.timebases()))
        records = model.records
        delivery = None
        if "stream" in case:
            delivery = model.result_stream(case["stream"])
            records = [model.records[index] for index, _ in delivery["accepted"]]
            with open(os.path.join(args.out, "tready.txt"), "w") as handle:
                handle.write("".join("1\n" if bit else "0\n" for bit in delivery["ready"]))
        with open(os.path.join(args.out, "results.hex"), "w") as handle:
            handle.write("".join(record_hex(r) + "\n" for r in records))
        summary = {"records": records, "branches": model.branches,
                   "events": model.events, "faults": model.faults(),
                   "thread_states": model.thread_states(), "min_margin": model.min_margin(),
                   "abort": model.abort, "free_words": model.free_words(),
                   "effects": sorted(model.effects), "illegal": model.illegal_bundles(),
                   "load_mutes": model.load_mutes(), "pd_clip": model.faults()["pd_clip"],
                   "pd_clip_open": model.pd_clip()[1], "irq_clip": model.clip_irq(),
                   "write_responses": [w for w in model.pd_regs.write_responses()
                                       if w["cycle"] is not None],
                   "reads": model.pd_reads()}
        if delivery is not None:
            summary["stream"] = {
                "drops": delivery["drops"], "overflow": delivery["overflow"],
                "decided": delivery["decided"], "disagree": delivery["disagree"],
                "reads": delivery["reads"],
                "dropped": [dict(model.records[index], dropped_at=cycle)
                            for index, cycle in delivery["dropped"]],
                "flushed": [dict(model.records[index], flushed_at=cycle)
                            for index, cycle in delivery["flushed"]]}
        if model.host:
            port = HostPort(model)
            summary["host"] = port.run()
            summary["host_undecided"] = port.undecided
            summary["sequencer"] = {"sure_end": model.sure_end, "stop": model.stop,
                                    "running_at_end": model.running_at_end}
        with open(os.path.join(args.out, "expected.json"), "w") as handle:
            json.dump(summary, handle, indent=1, default=str)


if __name__ == "__main__":
    main(sys.argv[1:])
