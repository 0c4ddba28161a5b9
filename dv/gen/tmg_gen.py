#!/usr/bin/env python3
"""Seeded random programs for tmg_top in the encoder's language."""
import argparse
import json
import random
import sys

BUILDS = {
    "large": {"n_out": 8, "n_ro": 2, "n_thr": 8},
    "small": {"n_out": 2, "n_ro": 1, "n_thr": 4},
}

# knobs, each a probability or a range
KNOBS = {
    "saturated_shares": 0.5,     # shares sum to exactly 64
    "zero_share": 0.15,          # a thread gets share 0
    "lane_disabled": 0.15,       # one output lane left out of LANE_EN
    "blocks_per_thread": (2, 5),
    "pair": 0.3,                 # overlapping pair on one lane
    "equal_time": 0.15,          # entries of two threads at one time
    "retune": 0.5,               # freq, phase or vz inside a pulse
    "register_operand": 0.2,     # amplitude, offset or vz from a register
    "packed_bundle": 0.3,        # ALU operation in the bundle of a play
    "compare_branch": 0.2,       # register compare skipping a play
    "loop": 0.3,                 # counted loop of plays at the end of a player
    "late": 0.2,                 # deliberately late entry, per thread
    "late_clear": 0.8,           # LATE cleared by the host afterwards
    "collision": 0.12,           # deliberate collision, per block
    "collision_clear": 0.7,
    "windows": (2, 5),           # accepted windows per readout lane
    "adjacent": 0.35,            # window starts one word after the last
    "overlap": 0.3,              # dropped acquire inside a window
    "nowake": 0.3,
    "late_acquire": 0.1,
    "brr": 0.8,                  # result branch on a window
    "timer_waiter": 0.7,
    "trigger_waiter": 0.6,
    "result_waiter": 0.6,
    "extra_wake": 0.5,           # random wake mask on a thread that never waits
    "overflow": 0.3,             # one thread that never waits takes every source
    "bank_swap": 0.25,           # host selects the other bank in mid-run
    "envelopes": (3, 5),
    "interp": (1, 16),
    "span_words": (500, 900),
    "loads": (0, 0),             # timebase loads in mid-run
    "load_sync": 0.5,            # a load on sync_i rather than at once
    "load_back": 0.5,            # a load that moves the timebase backwards
    "load_words": (4, 300),      # how far a load moves the timebase
    "load_clear": 0.7,           # the host clears LATE after a load
    "load_sounding": 0,          # a forward load that makes an entry late on a sounding lane
    "host_bursts": (0, 0),       # host memory bursts in mid-run
    "host_refused": 0.4,         # a burst that the active bank or a weight lock refuses
    "host_imem": 0,              # instruction memory bursts across RUN and in mid-run
    "host_imem_bursts": (1, 3),  # refused instruction memory bursts while threads wait
    "host_bank_sel": 0,          # BANK_SEL write while a waveform burst to its lane is open
    "stream_stall": 0,           # TREADY stalls long enough to fill the result FIFO
    "stalls": (1, 2),
    "stall_records": (70, 110),  # records that arrive in one stall
    "overflow_clear": 0.5,       # host clears RESULT_OVERFLOW after a stall
    "all_tones": 0,              # a window takes all eight tones
    "irq_enable": 0,             # IRQ_EN written with random groups
    "illegal": 0,                # illegal bundle, per player thread
    "illegal_shadow": 0,         # illegal bundle on a mispredicted path, per player
    "reserved_bits": 0,          # reserved bits set in a timed operation's bundle
    "pd": 0,                     # predistorter sets, sources and commits in the program
    "pd_commits": (1, 3),        # commits in mid-run, each in the middle of a pulse
    "pd_source": 0.5,            # a crosstalk source enabled, per source
    "pd_move": 0.6,              # a mid-run commit moves an enabled source to another lane
    "pd_clip": 0.3,              # a lane with a gain near 2 that clips
    "rate": 0,                   # register writes back to back at the port's rate
    "rate_bursts": (2, 4),       # shadow writes, commit, shadow writes at once, second commit
    "rate_mute": 0.8,            # commits at a collision's mute and next to a LANE_EN drop
    "rate_clear": 0.8,           # a commit next to a fault clear
    "tone_ops": 0,               # frame operations of the reader on a window's tones, per window
    "tone_groups": (1, 3),       # groups of them around one window
    "tone_crowd": 0,             # a crowd of changes of one tone in one word, per window
    "tone_threads": 0,           # a change of a window's tone issued by another thread
    "burst_extra": 0,            # entries a word past the generator's own limit on a readout lane
    "chain": 0,                  # single-word windows back to back, per readout lane
    "chain_windows": (17, 20),   # windows in a chain
    "loop_branches": 0,          # a loop with several taken branches a pass
}

# knobs that a tag in a seed's name sets, as in large-200-overflow
PROFILES = {
    "load": {"loads": (1, 3), "windows": (1, 3), "timer_waiter": 0.4, "trigger_waiter": 0.4,
             "result_waiter": 0.3, "span_words": (700, 1200), "load_sounding": 0.5},
    "host": {"host_bursts": (4, 8), "host_refused": 0.5, "bank_swap": 0, "windows": (3, 5),
             "host_imem": 1.0, "host_bank_sel": 0.8},
    "overflow": {"stream_stall": 1.0, "windows": (12, 16), "all_tones": 0.8, "irq_enable": 0.7},
    "illegal": {"illegal": 0.6, "illegal_shadow": 0.4, "reserved_bits": 0.3, "irq_enable": 0.7},
    "pd": {"pd": 1.0},
    "rate": {"pd": 1.0, "rate": 1.0, "collision": 0.3, "collision_clear": 0.9},
    "frames": {"tone_ops": 0.9, "windows": (2, 4), "late_acquire": 0},
    "tones": {"tone_ops": 0.9, "windows": (1, 3), "late_acquire": 0, "tone_crowd": 0.6,
              "tone_threads": 0.4, "burst_extra": 2, "chain": 0.7},
    "loops": {"loop": 1.0, "loop_branches": 0.9},
}

IMEM_BASE = 0x0000_0000
WAVE_BASE = 0x0010_0000
WEIGHT_BASE = 0x0020_0000
# weight rows from here on are never read by a window
FREE_WEIGHT_ROW = 128

SPACING = 32
ENTRY_GAP = 40            # samples between reserved intervals of one lane
PD_TAPS = 16
PD_WRITE_GAP = 12         # cycles between the predistorter's register writes
PD_BOUNDARY = 5           # a commit's first word is on the DAC 5 cycles after its handshake
PORT_GAP = 2              # cycles between handshakes at the register port's rate
REG_LANE_EN = 0x028
REG_LANE_FAULT = 0x040
PD_BASE = 0x400
PD_STRIDE = 64
PD_XT_OFFSETS = (0x24, 0x28, 0x34, 0x38)
REACTION_MIN = 48         # words after M


def words(samples):
    sign = "-" if samples < 0 else "+"
    w, s = divmod(abs(samples), 8)
    return f"{sign}{w}.{s}" if s else f"{sign}{w}"


class Lane:
    def __init__(self, index):
        self.index = index
        self.busy = []            # reserved [first, last] sample intervals
        self.entries = {}         # thread -> count
        self.words = []           # entry words

    def free(self, first, last):
        return all(last + ENTRY_GAP < a or first > b + ENTRY_GAP for a, b in self.busy)

    def reserve(self, first, last):
        self.busy.append((first, last))


class Generator:
    def __init__(self, seed, build, knobs=None, bank=1, run_cycle=64):
        self.rng = random.Random(seed)
        self.seed = seed
        self.build_name = build
        self.build = BUILDS[build]
        self.knobs = dict(KNOBS, **(knobs or {}))
        self.bank = bank
        self.run_cycle = run_cycle
        self.n_out = self.build["n_out"]
        self.n_ro = self.build["n_ro"]
        self.n_thr = self.build["n_thr"]
        self.imem_depth = {"large": 4096, "small": 1024}[build]
        self.shared = 32 - 2 * self.n_thr
        self.lanes = [Lane(k) for k in range(self.n_out)]
        self.ro_lanes = [Lane(8 + r) for r in range(self.n_ro)]
        self.threads = [{"pre": [], "post": [], "wake": set(), "labels": 0}
                        for _ in range(self.n_thr)]
        self.writes = []          # (cycle, address, value), relative to C0 unless absolute
        self.triggers = []        # (input, cycle relative to C0)
        self.marks = []           # (feature, sample relative to C0, lane or -1)
        self.shots = {r: [] for r in range(self.n_ro)}
        self.late_lanes = []
        self.timer_times = []
        self.loads = []           # (count cycle, words moved, on sync), relative to C0
        self.case_marks = []      # (feature, case cycle, lane)
        self.host_lines = []
        self.readback = []        # (address, beats) read after the program
        self.busy_until = []      # cycles through which some thread surely waits
        self.bank_sel = None
        self.collisions = []      # (lane, sample of the offending play), relative to C0
        self.emitted = []         # (case cycle, address, value) of the timed writes

    def chance(self, name):
        return self.rng.random() < self.knobs[name]

    def between(self, name):
        low, high = self.knobs[name]
        return self.rng.randint(low, high)

    # entry bookkeeping, conservative: every entry of a thread counts as queued
    def room(self, lane, thread, count=1):
        entries = dict(lane.entries)
        entries[thread] = entries.get(thread, 0) + count
        return sum(max(0, n - 2) for n in entries.values()) <= self.shared

    def fits(self, lane, counts):
        """Room for count more entries of each thread together."""
        entries = dict(lane.entries)
        for thread, count in counts.items():
            entries[thread] = entries.get(thread, 0) + count
        return sum(max(0, n - 2) for n in entries.values()) <= self.shared

    def add_entry(self, lane, thread, sample):
        lane.entries[thread] = lane.entries.get(thread, 0) + 1
        lane.words.append(sample // 8)

    def burst_ok(self, lane, samples, extra=0):
        moved = sorted(lane.words + [s // 8 for s in samples])
        for i in range(len(moved)):
            for j in range(i, len(moved)):
                span = moved[j] - moved[i] + 1
                if span <= 16 and j - i + 1 > 2 * span + 4 + extra:
                    return False
        return True

    # shares, lanes, envelopes
    def plan_setup(self):
        rng = self.rng
        total = 64 if self.chance("saturated_shares") else rng.randint(self.n_thr, 63)
        cuts = sorted(rng.randint(0, total) for _ in range(self.n_thr - 1))
        shares = [b - a for a, b in zip([0] + cuts, cuts + [total])]
        rng.shuffle(shares)
        for t in range(self.n_thr):
            if shares[t] and self.chance("zero_share"):
                shares[t] = 0
        self.shares = shares
        self.lane_enable = list(range(self.n_out))
        if self.n_out > 1 and self.chance("lane_disabled"):
            self.lane_enable.remove(rng.randrange(self.n_out))

        self.envelopes = []
        row = 0
        for k in range(self.between("envelopes")):
            # the first envelope has interpolation 16 and the second 1
            interp = (16, 1)[k] if k < 2 else rng.randint(*self.knobs["interp"])
            length = rng.randint(max(8, interp), min(400, 24 * interp + 40))
            points = (length - 1) // interp + 2
            rows = (points + 15) // 16
            if row + rows > 256:
                break
            shape = rng.choice(("gauss", "drag", "const"))
            amp = round(rng.uniform(0.3, 1.0), 3)
            if shape == "const":
                text = (f"shape const i {round(rng.uniform(-1, 1), 3)} "
                        f"q {round(rng.uniform(-1, 1), 3)}")
            else:
                text = f"shape {shape} sigma {round(rng.uniform(0.1, 0.4) * length, 2)} amp {amp}"
                if shape == "drag":
                    text += f" beta {round(rng.uniform(-3, 3), 2)}"
            self.envelopes.append({"name": f"e{k}", "row": row, "interp": interp,
                                   "length": length, "text": text})
            row += rows

    def envelope(self):
        return self.rng.choice(self.envelopes)

    def amplitude(self):
        return round(self.rng.choice((1, -1)) * self.rng.uniform(0.05, 1.0), 4)

    def frequency(self):
        return round(self.rng.uniform(-600, 600), 4)

    # readout plan: windows, results and the reader's result branches
    def plan_readout(self):
        rng = self.rng
        self.tone_freq = {}
        self.windows = {r: [] for r in range(self.n_ro)}
        readers = rng.sample(range(self.n_thr), self.n_ro)
        self.readers = readers
        for r, thread in enumerate(readers):
            info = self.threads[thread]
            info["role"] = "reader"
            lane = self.ro_lanes[r]
            freqs = rng.sample(range(20, 320, 12), 8)
            for k in range(8):
                self.tone_freq[(r, k)] = freqs[k]
                info["pre"].append(f"frame r{r}.t{k} freq {freqs[k]} MHz phase 0 at T+{k}")
                self.add_entry(lane, thread, 8 * k)
            cursor = 8 * rng.randint(40, 80)
            accepted = []
            for n in range(self.between("windows")):
                length = rng.randint(8, 40)
                if accepted and self.chance("adjacent"):
                    w0 = accepted[-1]["m"] + 8
                else:
                    w0 = cursor + 8 * rng.randint(16, 60)
                mask = self.tone_range()
                window = {"w0": w0, "m": w0 + 8 * (length - 1), "len": length, "mask": mask,
                          "row": rng.randint(0, 127 - length), "thread": thread,
                          "nowake": self.chance("nowake"), "lane": r}
                accepted.append(window)
                cursor = window["m"]
                self.shots[r].append((w0 - 16, rng.randint(0, 255)))
                if n and w0 == accepted[-2]["m"] + 8:
                    self.marks.append(("adjacent_windows", window["m"] + 8 * 14, -1))
            self.windows[r] = accepted
            for window in accepted:
                window["text"] = self.acquire_text(window)
                info["pre"].append(window["text"])
                self.add_entry(lane, thread, window["w0"])
            # a dropped acquire starting inside an accepted window
            if self.chance("overlap"):
                inside = rng.choice(accepted)
                w0 = inside["w0"] + 8 * rng.randint(1, max(1, inside["len"] - 1))
                w0 = min(w0, inside["m"])
                other = rng.choice([t for t in range(self.n_thr) if t not in readers] or [thread])
                drop = {"w0": w0, "len": rng.randint(4, 20), "mask": self.tone_range(),
                        "row": 0, "nowake": False, "lane": r}
                self.threads[other]["pre"].append(self.acquire_text(drop))
                self.add_entry(lane, other, w0)
                self.marks.append(("overlap_window", w0, -1))
            if self.chance("late_acquire"):
                info["pre"].append(f"acquire r{r} tones {rng.randint(0, 7)} row 0 len 4 "
                                   f"at T{{late}}")
                self.add_entry(lane, thread, 0)
                self.marks.append(("late_acquire", 0, -1))
            if self.knobs["chain"]:
                self.plan_chain(r, thread, accepted)

    # Single-word windows back to back after the lane's other windows, from
    # every thread, since the queue has to hold all of them at once. An
    # acquire leaves the queue 16 cycles ahead of its word, so seventeen of
    # them fill every place that the lane keeps for open and accepted
    # windows. No thread has more than six acquires on one tone, to stay
    # clear of the seventh outstanding.
    def plan_chain(self, r, reader, accepted):
        rng = random.Random(f"{self.seed}-chain-{r}")
        if rng.random() >= self.knobs["chain"]:
            return
        lane = self.ro_lanes[r]
        counts = {}
        for window in accepted:
            for k in range(8):
                if (window["mask"] >> k) & 1:
                    counts[(reader, k)] = counts.get((reader, k), 0) + 1
        w0 = accepted[-1]["m"] + 8 * rng.randint(16, 60)
        low, high = self.knobs["chain_windows"]
        chain = []
        for n in range(rng.randint(low, high)):
            length = 1 if n < low or rng.random() < 0.5 else rng.randint(2, 4)
            for _ in range(40):
                issuer = rng.randrange(self.n_thr)
                # the acquire's text names a range of tones
                width = 1 if rng.random() < 0.7 else 2
                first = rng.randrange(9 - width)
                tones = list(range(first, first + width))
                if all(counts.get((issuer, k), 0) < 6 for k in tones) \
                        and self.room(lane, issuer) and self.burst_ok(lane, [w0]):
                    break
            else:
                break
            for k in tones:
                counts[(issuer, k)] = counts.get((issuer, k), 0) + 1
            window = {"w0": w0, "m": w0 + 8 * (length - 1), "len": length,
                      "mask": sum(1 << k for k in tones), "row": rng.randint(0, 127 - length),
                      "thread": issuer, "nowake": rng.random() < 0.3, "lane": r}
            window["text"] = self.acquire_text(window)
            self.threads[issuer]["pre"].append(window["text"])
            self.add_entry(lane, issuer, w0)
            chain.append(window)
            w0 = window["m"] + 8
        accepted += chain
        if chain:
            self.shots[r].append((chain[0]["w0"] - 16, rng.randint(0, 255)))
        if len(chain) > 1:
            self.marks.append(("adjacent_windows", chain[1]["m"] + 8 * 14, -1))

    def tone_range(self):
        if self.knobs["all_tones"] and self.rng.random() < self.knobs["all_tones"]:
            return 0xFF
        low = self.rng.randrange(8)
        high = self.rng.randint(low, 7) if self.rng.random() < 0.6 else low
        return sum(1 << k for k in range(low, high + 1))

    def acquire_text(self, window):
        tones = [k for k in range(8) if (window["mask"] >> k) & 1]
        window["t"] = window["w0"] + self.rng.randint(0, 7)
        text = (f"acquire r{window['lane']} tones {tones[0]}-{tones[-1]} row {window['row']} "
                f"len {window['len']} at T{words(window['t'])}")
        return text + (" nowake" if window.get("nowake") else "")

    # Frame operations of a reader on the tones of its windows, around and
    # inside them. They come from their own stream, so that programs without
    # them stay as they were, and tones that no window takes are not set up,
    # to leave the reader room in its queue.
    def plan_tone_ops(self):
        rng = random.Random(f"{self.seed}-frames")
        crowd = random.Random(f"{self.seed}-crowd")
        for r, thread in enumerate(self.readers):
            lane = self.ro_lanes[r]
            info = self.threads[thread]
            used = 0
            for window in self.windows[r]:
                used |= window["mask"]
            for k in range(8):
                if not (used >> k) & 1:
                    info["pre"].remove(f"frame r{r}.t{k} freq {self.tone_freq[(r, k)]} MHz "
                                       f"phase 0 at T+{k}")
                    lane.entries[thread] -= 1
                    lane.words.remove(k)
            for window in self.windows[r]:
                if rng.random() >= self.knobs["tone_ops"]:
                    continue
                for _ in range(rng.randint(*self.knobs["tone_groups"])):
                    group = self.tone_group(rng, window)
                    ops = [(t, tone, self.tone_issuer(crowd, thread)) for t, tone in group]
                    if self.ops_fit(lane, ops):
                        self.place_tone_ops(rng, r, window, ops)
                if self.knobs["tone_crowd"] and crowd.random() < self.knobs["tone_crowd"]:
                    ops = self.crowd_group(crowd, window, thread)
                    while len(ops) > 2 and not self.ops_fit(lane, ops):
                        ops.pop()
                    if self.ops_fit(lane, ops):
                        self.place_tone_ops(crowd, r, window, ops)

    def tone_issuer(self, rng, reader):
        if self.knobs["tone_threads"] and rng.random() < self.knobs["tone_threads"]:
            return rng.randrange(self.n_thr)
        return reader

    def ops_fit(self, lane, ops):
        counts = {}
        for _, _, issuer in ops:
            counts[issuer] = counts.get(issuer, 0) + 1
        return self.fits(lane, counts) \
            and self.burst_ok(lane, [t for t, _, _ in ops], self.knobs["burst_extra"])

    def place_tone_ops(self, rng, r, window, ops):
        """Changes of a window's tones, beside its acquire in the program of
        the thread that issues it, and at the end of another thread's
        program so far."""
        owner = self.threads[window["thread"]]
        for t, tone, issuer in ops:
            self.add_entry(self.ro_lanes[r], issuer, t)
            line = self.tone_op(rng, r, tone, t)
            if issuer == window["thread"]:
                at = owner["pre"].index(window["text"]) + rng.randint(0, 1)
                owner["pre"].insert(at, line)
            else:
                self.threads[issuer]["pre"].append(line)

    def crowd_group(self, rng, window, reader):
        """Changes of one tone in one word, most often the window's first:
        several at the acquire's own sample from threads on either side of
        the reader in queue order, and more at other samples of that word."""
        tones = [k for k in range(8) if (window["mask"] >> k) & 1]
        tone = rng.choice(tones)
        if rng.random() < 0.7:
            word, at = window["w0"], window["t"]
        else:
            word = window["w0"] + 8 * rng.randint(0, window["len"] - 1)
            at = word + rng.randint(0, 7)
        ops = [(at, tone, rng.randrange(self.n_thr)) for _ in range(rng.randint(2, 4))]
        ops += [(word + rng.randint(0, 7), tone, rng.choice((reader, rng.randrange(self.n_thr))))
                for _ in range(rng.randint(1, 4))]
        return ops

    def tone_group(self, rng, window):
        """(sample, tone) pairs of one group of frame operations."""
        tones = [k for k in range(8) if (window["mask"] >> k) & 1]
        w0, last, length = window["w0"], window["m"], window["len"]
        kind = rng.choice(("before", "first", "first", "later", "several", "tones", "edge"))
        if kind == "before":
            return [(w0 - rng.randint(1, 16), rng.choice(tones))]
        if kind == "first":
            # the acquire's own sample half the time, so queue order decides
            offset = window["t"] - w0
            samples = [offset if rng.random() < 0.5 else rng.randint(0, 7)]
            samples += [rng.randint(0, 7) for _ in range(rng.randint(0, 2))]
            return [(w0 + s, rng.choice(tones)) for s in samples]
        if kind == "later" and length > 1:
            word = w0 + 8 * rng.randint(1, length - 1)
            return [(word + rng.randint(0, 7), rng.choice(tones))]
        if kind == "several":
            word = w0 + 8 * rng.randint(0, length - 1)
            tone = rng.choice(tones)
            return [(word + rng.randint(0, 7), tone) for _ in range(rng.randint(3, 6))]
        if kind == "tones":
            word = w0 + 8 * rng.randint(0, length - 1)
            return [(word + rng.randint(0, 7), tone) for tone in tones[:4]
                    for _ in range(rng.randint(1, 2))]
        word = rng.choice((last, last + 8))
        tone = rng.choice(tones)
        return [(word + rng.randint(0, 7), tone) for _ in range(rng.randint(2, 4))]

    def tone_op(self, rng, r, tone, t):
        name = f"r{r}.t{tone}"
        op = rng.choice(("frame", "freq", "phase", "vz", "vz"))
        freq = round(self.tone_freq[(r, tone)] + rng.uniform(-40, 40), 3)
        if op == "frame":
            return f"frame {name} freq {freq} MHz phase {round(rng.random(), 4)} at T{words(t)}"
        if op == "freq":
            return f"freq {name} {freq} MHz at T{words(t)}"
        if op == "phase":
            return f"phase {name} {round(rng.random(), 4)} at T{words(t)}"
        return f"vz {name} {round(rng.uniform(-0.5, 0.5), 4)} at T{words(t)}"

    # a play of both outcomes of a wake at event time m (samples)
    def reaction(self, thread, m):
        rng = self.rng
        for _ in range(40):
            delay = 8 * rng.randint(REACTION_MIN, REACTION_MIN + 16) + rng.randint(0, 7)
            lane = self.lanes[rng.choice(self.lane_enable)]
            envs = [self.envelope() for _ in range(2)]
            start = m + delay
            last = start + max(e["length"] for e in envs)
            if lane.free(start, last) and self.room(lane, thread, 2):
                break
        else:
            return None
        lane.reserve(start, last)
        self.add_entry(lane, thread, start)
        self.add_entry(lane, thread, start)
        frame = rng.randrange(16)
        self.marks.append(("reaction", start, lane.index))
        plays = [f"play L{lane.index}.f{frame} env {e['name']} amp {self.amplitude()} "
                 f"at M{words(delay)}" for e in envs]
        return lane, frame, start, plays

    def plan_branches(self):
        rng = self.rng
        for r, thread in enumerate(self.readers):
            info = self.threads[thread]
            accepted = self.windows[r]
            last_m = None
            for n, window in enumerate(accepted):
                # the branch resolves on the thread's last window of its tone
                tones = [k for k in range(8) if (window["mask"] >> k) & 1
                         and not any((w["mask"] >> k) & 1 for w in accepted[n + 1:])]
                # a window of another thread leaves the reader nothing to wait for
                if window["thread"] != thread:
                    continue
                if not tones or not self.chance("brr"):
                    continue
                if last_m is not None and window["m"] < last_m + 8 * 24:
                    continue
                found = self.reaction(thread, window["m"])
                if not found:
                    continue
                lane, frame, start, plays = found
                tone = rng.choice(tones)
                value = rng.randint(0, 1)
                relation = rng.choice(("==", "!="))
                label = f"t{thread}b{n}"
                self.busy_until.append(window["m"] // 8 + 14)
                info["post"] += [f"br r{r}.t{tone} {relation} {value} -> {label}",
                                 plays[0], f"jmp {label}x", f"{label}: {plays[1]}", f"{label}x: nop"]
                last_m = window["m"]

    def result_events(self):
        events = []
        for r in range(self.n_ro):
            for window in self.windows[r]:
                for k in range(8):
                    if (window["mask"] >> k) & 1:
                        events.append({"source": 8 * r + k, "cycle": window["m"] // 8 + 14,
                                       "m": window["m"], "thread": window["thread"],
                                       "nowake": window["nowake"]})
        return events

    # waiters: a timer, a trigger input or one tone, each event well apart
    def plan_waiters(self):
        rng = self.rng
        free = [t for t in range(self.n_thr) if self.threads[t].get("role") is None]
        rng.shuffle(free)
        kinds = []
        if self.chance("timer_waiter"):
            kinds.append("timer")
        if self.chance("trigger_waiter"):
            kinds.append("trigger")
        if self.chance("result_waiter"):
            kinds.append("result")
        results = self.result_events()
        for kind in kinds:
            if not free:
                break
            thread = free.pop()
            info = self.threads[thread]
            times = []
            if kind == "timer":
                cursor = 8 * rng.randint(60, 120)
                for _ in range(rng.randint(1, 4)):
                    cursor += 8 * rng.randint(80, 160) + rng.randint(0, 7)
                    times.append(cursor)
                self.timer_times += times
                info["wake"].add(20)
            elif kind == "trigger":
                source = rng.randint(0, 3)
                cursor = rng.randint(60, 120)
                cycles = []
                for _ in range(rng.randint(1, 3)):
                    cursor += rng.randint(80, 160)
                    cycles.append(cursor)
                for cycle in cycles:
                    self.triggers.append((source, cycle))
                    times.append(8 * (cycle + 2))
                    self.marks.append(("trigger", 8 * cycle, -1))
                info["wake"].add(16 + source)
            else:
                by_source = {}
                for event in results:
                    if event["nowake"] and event["thread"] == thread:
                        continue
                    by_source.setdefault(event["source"], []).append(event)
                choices = []
                for source, events in by_source.items():
                    cycles = sorted(e["cycle"] for e in events)
                    if all(b - a >= 64 for a, b in zip(cycles, cycles[1:])):
                        choices.append(source)
                if not choices:
                    free.append(thread)
                    continue
                source = rng.choice(choices)
                events = sorted(by_source[source], key=lambda e: e["cycle"])
                times = [e["m"] for e in events]
                info["wake"].add(source)
            info["role"] = "waiter"
            post = []
            for n, m in enumerate(times):
                if kind == "timer":
                    arm = f"timer at T{words(m)}"
                    (info["pre"] if n == 0 else post).append(arm)
                    self.marks.append(("timer", m, -1))
                post.append("wait")
                self.marks.append(("wait_wake", m, -1))
                found = self.reaction(thread, m)
                if found:
                    post.append(found[3][0])
            self.busy_until += [m // 8 + (14 if kind == "result" else 0) for m in times]
            # a last wait that no event ends
            if rng.random() < 0.2:
                post.append("wait")
                info["sleeps"] = True
            info["post"] += post
        for thread in free:
            info = self.threads[thread]
            info["role"] = "player"
            if self.chance("extra_wake"):
                info["wake"] = {s for s in self.sources() if rng.random() < 0.3}
        if free and self.chance("overflow"):
            self.threads[rng.choice(free)]["wake"] = set(self.sources())

    def sources(self):
        return [8 * r + k for r in range(self.n_ro) for k in range(8)] + [16, 17, 18, 19]

    # player blocks in the free time of the output lanes
    def place(self, thread, length, count, lanes=None):
        rng = self.rng
        for _ in range(60):
            lane = self.lanes[rng.choice(lanes or self.lane_enable)]
            start = 8 * rng.randint(16, self.span) + rng.randint(0, 7)
            if lane.free(start, start + length) and self.room(lane, thread, count):
                return lane, start
        return None, None

    def block(self, thread):
        rng = self.rng
        env = self.envelope()
        length = rng.randint(max(1, env["length"] // 2), env["length"])
        collide = rng.choice(("third", "spacing")) if self.chance("collision") else None
        pair = collide == "third" or (collide is None and length > 2 and self.chance("pair"))
        equal = (not pair and collide is None and self.n_thr > 1 and self.chance("equal_time"))
        lane, start = self.place(thread, length + 600, 6)
        if lane is None:
            return
        name = f"L{lane.index}"
        frame = rng.randrange(16)
        own = [(start, f"frame {name}.f{frame} freq {self.frequency()} MHz "
                       f"phase {round(rng.random(), 4)} at T{words(start)}")]
        partner_lines = []
        marks = []
        writes = []
        play = f"play {name}.f{frame} env {env['name']} amp {self.amplitude()} len {length}"
        offending = None
        if collide == "spacing":
            # a short pulse and a second one on its slot too soon after it
            at = start + rng.randint(8, SPACING - 1)
            offending = at
            own += [(start, f"play {name}.f{frame} env {env['name']} amp 0.5 len 4 "
                            f"at T{words(start)}"),
                    (at, f"play {name}.f{frame} env {env['name']} amp 0.5 at T{words(at)}")]
            end = at + env["length"]
        elif collide is None and self.chance("register_operand"):
            register = rng.randint(4, 14)
            choice = rng.randint(0, 1)
            if choice == 0:
                own.append((None, f"mov r{register} {rng.randint(-32768, 32767)}"))
                own.append((start, f"play {name}.f{frame} env {env['name']} amp r{register} "
                                   f"len {length} at T{words(start)}"))
            else:
                own.append((None, f"mov r{register} {start}"))
                own.append((start, f"{play} at T+r{register}"))
            end = start + length - 1
        elif collide is None and self.chance("packed_bundle"):
            own.append((start, f"add r{rng.randint(1, 3)} r{rng.randint(1, 3)} "
                               f"{rng.randint(1, 99)} || {play} at T{words(start)}"))
            end = start + length - 1
        else:
            own.append((start, f"{play} at T{words(start)}"))
            end = start + length - 1
        if collide != "spacing" and start % 8 == 7 and length > 1:
            marks.append(("offset7", start, lane.index))
        if collide is None and env["interp"] == 16:
            marks.append(("interp16", start, lane.index))

        starts = {start // 8}
        if pair:
            second = self.envelope()
            at = start + rng.randint(1, max(1, min(length, second["length"]) - 2))
            other = frame if rng.random() < 0.4 else (frame + 1 + rng.randrange(15)) % 16
            if other != frame:
                own.insert(1, (start, f"frame {name}.f{other} freq {self.frequency()} MHz "
                                      f"phase {round(rng.random(), 4)} at T{words(start)}"))
            own.append((at, f"play {name}.f{other} env {second['name']} "
                            f"amp {self.amplitude()} at T{words(at)}"))
            starts.add(at // 8)
            end = max(end, at + second["length"] - 1)
            if collide == "third":
                third = at + 1
                offending = third
                own.append((third, f"play {name}.f{frame} env {env['name']} amp 0.5 "
                                   f"at T{words(third)}"))
            else:
                marks.append(("pair", at, lane.index))
        if collide:
            marks.append(("collision", start, -1))
            if self.chance("collision_clear"):
                clear = end // 8 + 48
                writes.append((clear, 0x040, 1 << (8 + lane.index)))
                end = 8 * (clear + 24)
        elif self.chance("retune") and length > 24:
            for op in rng.sample(("freq", "phase", "vz"), rng.randint(1, 3)):
                at = start + rng.randint(8, length - 1)
                if at // 8 in starts:
                    continue
                starts.add(at // 8)
                value = (f"{self.frequency()} MHz" if op == "freq"
                         else f"{round(rng.uniform(-1, 1), 4)}")
                own.append((at, f"{op} {name}.f{frame} {value} at T{words(at)}"))
                marks.append(("retune", at, lane.index))
        partner = None
        if equal:
            partner = rng.choice([t for t in range(self.n_thr) if t != thread])
            if rng.random() < 0.5:
                # the partner sets the phase of the playing frame at its first sample
                partner_lines = [(start, f"phase {name}.f{frame} {round(rng.random(), 4)} "
                                         f"at T{words(start)}")]
            else:
                other = (frame + 1 + rng.randrange(15)) % 16
                partner_lines = [
                    (start, f"frame {name}.f{other} freq {self.frequency()} MHz phase 0 "
                            f"at T{words(start)}"),
                    (start, f"play {name}.f{other} env {self.envelope()['name']} "
                            f"amp {self.amplitude()} at T{words(start)}")]
                end = max(end, start + max(e["length"] for e in self.envelopes))
            marks.append(("equal_time", start, lane.index))

        samples = [at for at, _ in own + partner_lines if at is not None]
        count = len([at for at, _ in own if at is not None])
        if not self.room(lane, thread, count) or not lane.free(start, end):
            return
        if partner is not None and not self.fits(lane, {thread: count, partner: len(partner_lines)}):
            return
        if not self.burst_ok(lane, samples):
            return
        for at, _ in own:
            if at is not None:
                self.add_entry(lane, thread, at)
        for at, _ in partner_lines:
            self.add_entry(lane, partner, at)
        lane.reserve(start, end)
        self.threads[thread]["pre"] += [line for _, line in own]
        if partner is not None:
            self.threads[partner]["pre"] += [line for _, line in partner_lines]
        self.marks += marks
        self.writes += writes
        if offending is not None:
            self.collisions.append((lane.index, offending))

    def compare_block(self, thread):
        rng = self.rng
        a, b = rng.randint(-1000, 1000), rng.randint(-1000, 1000)
        op, taken = rng.choice((("blt", a < b), ("bge", a >= b), ("beq", a == b), ("bne", a != b)))
        env = self.envelope()
        lane, start = self.place(thread, env["length"] + 8, 2)
        if lane is None:
            return
        label = f"t{thread}c{self.threads[thread]['labels']}"
        self.threads[thread]["labels"] += 1
        play = (f"play L{lane.index}.f{rng.randrange(16)} env {env['name']} amp {self.amplitude()} "
                f"at T{words(start)}")
        self.threads[thread]["pre"] += [f"mov r8 {a}", f"mov r9 {b}", f"{op} r8 r9 {label}", play,
                                        f"{label}: nop"]
        self.add_entry(lane, thread, start)
        lane.reserve(start, start + env["length"])

    def loop_block(self, thread):
        rng = self.rng
        env = self.envelope()
        length = min(env["length"], 8 * rng.randint(4, 20))
        period = 8 * rng.randint(length // 8 + 6, length // 8 + 40)
        count = rng.randint(2, 5)
        for _ in range(40):
            lane = self.lanes[rng.choice(self.lane_enable)]
            start = 8 * rng.randint(16, self.span) + rng.randint(0, 7)
            spans = [(start + k * period, start + k * period + length) for k in range(count)]
            if all(lane.free(a, b) for a, b in spans) and self.room(lane, thread, count + 1):
                break
        else:
            return
        for a, b in spans:
            lane.reserve(a, b)
            self.add_entry(lane, thread, a)
        self.add_entry(lane, thread, start)
        frame = rng.randrange(16)
        amp = rng.randint(-20000, 20000)
        step = rng.randint(-3000, 3000)
        lines = [
            f"frame L{lane.index}.f{frame} freq {self.frequency()} MHz phase 0 at T{words(start)}",
            f"mov r1 {count}", f"mov r3 {amp}", f"tadd {words(start)[1:]}",
            f"t{thread}loop: play L{lane.index}.f{frame} env {env['name']} amp r3 len {length} at T+0",
            f"add r3 r3 {step}", f"tadd {words(period)[1:]}", "sub r1 r1 1",
            f"bne r1 r0 t{thread}loop"]
        info = self.threads[thread]
        if self.knobs["loop_branches"]:
            turns = random.Random(f"{self.seed}-loop-{thread}")
            if turns.random() < self.knobs["loop_branches"]:
                body, cost = self.loop_turns(turns, thread)
                lines[6:6] = body
                info["loop_lines"] = len(lines)
                info["loop_cost"] = count * (5 + cost) + 6
        info["pre"] += lines
        info["loop"] = True

    # Taken branches inside a loop pass, each piece falling through to the
    # next: a jump over a bundle, a jump to a jump that jumps back to a jump,
    # a forward branch that is always taken against its prediction, and a
    # branch to itself that is never taken. Bundles that a jump skips and
    # those behind a mispredicted branch are illegal, so a thread that runs
    # one faults. Returns the lines and the dispatch cost of a pass.
    def loop_turns(self, rng, thread):
        lines, cost = [], 0
        kinds = ["jump", "hop", "forward", "self"]
        for k, kind in enumerate(rng.sample(kinds, rng.randint(2, 4))):
            label = f"t{thread}j{k}"
            if kind == "jump":
                lines += [f"jmp {label}", self.illegal_line(rng), f"{label}: nop"]
                cost += 2
            elif kind == "hop":
                lines += [f"jmp {label}a", self.illegal_line(rng), f"{label}b: jmp {label}c",
                          self.illegal_line(rng), f"{label}a: jmp {label}b",
                          self.illegal_line(rng), f"{label}c: nop"]
                cost += 4
            elif kind == "forward":
                lines += [f"beq r0 r0 {label}", self.illegal_line(rng), f"{label}: nop"]
                cost += 8
            else:
                lines += [f"{label}: beq r1 r0 {label}"]
                cost += 7
        return lines, cost

    def late_entry(self, thread):
        rng = self.rng
        lane = self.lanes[rng.choice(self.lane_enable)]
        if not self.room(lane, thread):
            return
        env = self.envelope()
        frame = rng.randrange(16)
        if rng.random() < 0.5:
            text = f"play L{lane.index}.f{frame} env {env['name']} amp 0.5 at T{{late}}"
        else:
            text = f"vz L{lane.index}.f{frame} {round(rng.random(), 4)} at T{{late}}"
        self.threads[thread]["pre"].insert(0, text)
        self.add_entry(lane, thread, 0)
        self.late_lanes.append(lane.index)
        self.marks.append(("late", 0, -1))

    def generate(self):
        rng = self.rng
        self.plan_setup()
        self.span = rng.randint(*self.knobs["span_words"])
        self.plan_readout()
        if self.knobs["tone_ops"]:
            self.plan_tone_ops()
        self.plan_branches()
        self.plan_waiters()
        for thread in range(self.n_thr):
            info = self.threads[thread]
            for _ in range(self.between("blocks_per_thread")):
                if self.chance("compare_branch"):
                    self.compare_block(thread)
                else:
                    self.block(thread)
            if self.chance("late"):
                self.late_entry(thread)
        players = [t for t in range(self.n_thr) if self.threads[t]["role"] == "player"]
        for thread in players:
            if self.chance("loop"):
                self.loop_block(thread)
        self.defer_acquires()
        self.plan_illegal()
        self.plan_reserved()
        return self.layout()

    def bundles_before_sleep(self, info):
        return 1 + len(info["pre"]) + info.get("loop_cost", 24 if info.get("loop") else 0)

    # timebase loads, drawn from their own stream so that programs without
    # loads stay as they were
    def plan_loads(self, c0):
        low, high = self.knobs["loads"]
        if high <= 0:
            return
        rng = random.Random(f"{self.seed}-load")
        blocked = []
        for r in self.windows:
            for w in self.windows[r]:
                blocked.append((w["w0"] // 8 - 24, w["m"] // 8 + 40))
        for event in self.result_events():
            blocked.append((event["cycle"] - 40, event["cycle"] + 40))
        for at in self.timer_times:
            blocked.append((at // 8 - 40, at // 8 + 40))
        for _, cycle in self.triggers:
            blocked.append((cycle - 40, cycle + 40))
        for cycle, _, _ in self.writes:
            blocked.append((cycle - 24, cycle + 24))
        ends = [b // 8 for lane in self.lanes for _, b in lane.busy]
        last = max(ends + [64])
        floor = 40
        aim = random.Random(f"{self.seed}-sounding")
        for _ in range(rng.randint(low, high)):
            if floor > last:
                break
            found = None
            if self.knobs["load_sounding"] and aim.random() < self.knobs["load_sounding"]:
                found = self.sounding_load(aim, floor, last, blocked)
            for _ in range(0 if found else 60):
                at = rng.randint(floor, last)
                moved = rng.randint(*self.knobs["load_words"])
                if rng.random() < self.knobs["load_back"]:
                    moved = -min(moved, c0 + at - 64)
                band = (at + min(moved, 0) - 40, at + max(moved, 0) + 40)
                if all(band[1] < a or band[0] > b for a, b in blocked) \
                        and self.load_silent(at, moved):
                    found = at, moved
                    break
            if found is None:
                break
            at, moved = found
            band = (at + min(moved, 0) - 40, at + max(moved, 0) + 40)
            self.loads.append((at, moved, rng.random() < self.knobs["load_sync"]))
            blocked.append(band)
            floor = at + max(moved, 0) + 80
        self.load_rng = rng

    def load_silent(self, at, moved):
        """A forward load drawn at random keeps the entries it makes late off
        lanes that sound in the words computed before it, so that the share
        of loads that mute such words is set by load_sounding alone."""
        if moved <= 0:
            return True
        for lane in self.lanes:
            late = any(a <= 8 * (at + moved + 29) and b >= 8 * (at + 21) for a, b in lane.busy)
            sounding = any(a <= 8 * (at + 15) and b >= 8 * (at + 3) for a, b in lane.busy)
            if late and sounding:
                return False
        return True

    def sounding_load(self, rng, floor, last, blocked):
        """A forward load in a cycle in which a lane plays a pulse released
        before it, past the word of a later entry of that lane, which then
        leaves the queue late in the load cycle and mutes the words computed
        before the load."""
        low, high = self.knobs["load_words"]
        lanes = [self.lanes[k] for k in self.lane_enable if self.lanes[k].busy]
        for _ in range(200 if lanes else 0):
            lane = rng.choice(lanes)
            a, b = rng.choice(lane.busy)
            if b // 8 - a // 8 < 2:
                continue
            at = rng.randint(a // 8 - 4, b // 8 - 2)
            targets = [w for w in lane.words if at + 22 <= w <= at + high - 15]
            if at < floor or at > last or not targets:
                continue
            # the entry is at least 3 cycles late in the load cycle
            word = rng.choice(targets)
            need = max(low, word - at - 15)
            moved = rng.randint(need, min(high, need + 80))
            band = (at - 40, at + moved + 40)
            if all(band[1] < c or band[0] > d for c, d in blocked):
                return at, moved
        return None

    # host bursts to the inactive bank and the weights, and refused ones to
    # the active bank and to weights under a window's lock, each clear of the
    # cycles in which its outcome changes
    def plan_host(self, c0):
        low, high = self.knobs["host_bursts"]
        if high <= 0 and not (self.knobs["host_imem"] or self.knobs["host_bank_sel"]):
            return
        rng = random.Random(f"{self.seed}-host")
        locks = {r: [(w["w0"] // 8 - 16, w["m"] // 8 + 11) for w in self.windows[r]]
                 for r in range(self.n_ro)}
        taken = [(at + min(moved, 0) - 48, at + max(moved, 0) + 48) for at, moved, _ in self.loads]
        ends = [b // 8 for lane in self.lanes for _, b in lane.busy]
        ends += [w["m"] // 8 + 40 for r in self.windows for w in self.windows[r]]
        last = max(ends + [200])
        used_rows = max(env["row"] + ((env["length"] - 1) // env["interp"] + 17) // 16
                        for env in self.envelopes)

        def clear(cycle, spans, before=16, after=32):
            return all(cycle + after < a or cycle - before > b for a, b in spans)

        def pick(accept, first=40):
            for _ in range(200 if first < last else 0):
                cycle = rng.randint(first, last)
                if clear(cycle, taken, 32, 32) and accept(cycle):
                    taken.append((cycle, cycle))
                    return cycle
            return None

        def data(beats):
            return ",".join(f"{rng.getrandbits(128):032x}" for _ in range(beats))

        def emit(kind, address, cycle, payload, mark):
            self.emit_host(kind, address, c0 + self.case_cycle(cycle), payload, mark)

        sel = self.plan_bank_sel(taken, last, used_rows)
        for _ in range(rng.randint(low, high) if high > 0 else 0):
            beats = rng.randint(1, 4)
            refused = rng.random() < self.knobs["host_refused"]
            if rng.random() < 0.5 and used_rows < 255:
                lane = rng.randrange(self.n_out)
                bank = self.bank if refused else 1 - self.bank
                row = rng.randint(used_rows, 255)
                address = WAVE_BASE + 0x8000 * lane + 0x4000 * bank + 64 * row \
                    + 16 * rng.randint(0, 4 - beats)
                write = pick(lambda c: True)
                read = write is not None and pick(lambda c: c > write + 48)
                if write is None or not read:
                    continue
                # the lane of the BANK_SEL write keeps its banks to that burst
                if sel and lane == sel["lane"] and max(write, read) > sel["cycle"] - 120:
                    continue
                mark = "host_wave_refused" if refused else "host_wave_done"
                emit("write", address, write, data(beats), mark)
                emit("read", address, read, beats, mark)
                continue
            r = rng.randrange(self.n_ro)
            row = rng.randint(FREE_WEIGHT_ROW, 1023 - 2)
            address = WEIGHT_BASE + 0x8000 * r + 32 * row + 16 * rng.randint(0, 1)
            beats = min(beats, 2)
            if refused:
                # a write before a window, a refused write and read under its
                # lock, and a read after it that finds the first data
                inside = [(a + 8, b - 28) for a, b in locks[r] if b - a >= 36]
                during = pick(lambda c: any(a <= c <= b for a, b in inside), 72)
                if during is None:
                    continue
                write = pick(lambda c: clear(c, locks[r]) and c < during - 32)
                reading = pick(lambda c: any(a <= c <= b for a, b in inside) and c > during)
                after = pick(lambda c: clear(c, locks[r]) and c > max(during, reading or 0) + 32,
                             during + 32)
                if write is None or after is None:
                    continue
                emit("write", address, write, data(beats), "host_weight_done")
                emit("write", address, during, data(beats), "host_weight_refused")
                if reading is not None:
                    emit("read", address, reading, beats, "host_weight_refused")
                emit("read", address, after, beats, "host_weight_done")
                continue
            write = pick(lambda c: clear(c, locks[r]))
            if write is None:
                continue
            read = pick(lambda c: clear(c, locks[r]) and c > write + 48, write + 48)
            if read is None:
                continue
            emit("write", address, write, data(beats), "host_weight_done")
            emit("read", address, read, beats, "host_weight_done")
        self.plan_imem(c0, taken)

    def emit_host(self, kind, address, cycle, payload, mark=None):
        """A burst whose address goes out in case cycle cycle."""
        self.host_lines.append((cycle, f"host {kind} {address:#010x} {payload} at {cycle}"))
        if mark:
            self.case_marks.append((mark, cycle, -1))

    @staticmethod
    def host_data(rng, beats):
        return ",".join(f"{rng.getrandbits(128):032x}" for _ in range(beats))

    # instruction memory: the top 32 bundles loaded before RUN, a burst whose
    # beats straddle the RUN handshake, and refused bursts over the program
    # while a thread surely waits for an event
    def plan_imem(self, c0, taken):
        rng = random.Random(f"{self.seed}-imem")
        if rng.random() >= self.knobs["host_imem"]:
            return
        top = IMEM_BASE + 16 * (self.imem_depth - 32)
        handshake = self.run_cycle - 1
        self.emit_host("write", top, 4, self.host_data(rng, 16))
        self.emit_host("write", top + 256, 30, self.host_data(rng, 16))
        if rng.random() < 0.5:
            self.emit_host("write", top, handshake - rng.randint(1, 10),
                           self.host_data(rng, 16), "host_run_edge")
        else:
            self.emit_host("read", IMEM_BASE, handshake - rng.randint(2, 10), 16,
                           "host_run_edge")
        self.readback += [(top, 16), (top + 256, 16), (IMEM_BASE, 16), (IMEM_BASE + 256, 16)]

        if not self.busy_until:
            return
        low, high = self.run_cycle + 30 - c0, max(self.busy_until) - 60
        for _ in range(self.between_from(rng, "host_imem_bursts")):
            for _ in range(100 if low < high else 0):
                cycle = rng.randint(low, high)
                if all(cycle + 40 < a or cycle - 40 > b for a, b in taken):
                    taken.append((cycle, cycle))
                    break
            else:
                continue
            beats = rng.randint(1, 16)
            address = IMEM_BASE + 16 * rng.randint(0, 32 - beats)
            at = c0 + self.case_cycle(cycle)
            if rng.random() < 0.5:
                self.emit_host("write", address, at, self.host_data(rng, beats),
                               "host_imem_refused")
            else:
                self.emit_host("read", address, at, beats, "host_imem_refused")

    # a BANK_SEL write that moves one lane to its other bank while a burst to
    # that bank is open, so that its later beats meet the pending bank
    def plan_bank_sel(self, taken, last, used_rows):
        rng = random.Random(f"{self.seed}-bank-sel")
        if rng.random() >= self.knobs["host_bank_sel"]:
            return None
        if self.bank != 1 or used_rows > 252 or any(a == 0x02C for _, a, _ in self.writes):
            return None
        lane = rng.choice(self.lane_enable)
        for _ in range(200):
            cycle = rng.randint(120, max(120, last))
            if all(cycle + 40 < a or cycle - 100 > b for a, b in taken):
                break
        else:
            return None
        taken.append((cycle - 90, cycle + 30))
        value = ((1 << self.n_out) - 1) & ~(1 << lane)
        self.writes.append((cycle, 0x02C, value))
        self.bank_sel = {"lane": lane, "cycle": cycle, "row": rng.randint(used_rows, 252),
                         "value": value, "rng": rng}
        return self.bank_sel

    def bank_sel_bursts(self, handshake):
        """The bursts around the BANK_SEL write, whose handshake is in case
        cycle handshake: a load of the other bank well before it, then a
        write or read of the same rows across it."""
        plan = self.bank_sel
        rng = plan["rng"]
        address = WAVE_BASE + 0x8000 * plan["lane"] + 64 * plan["row"]
        self.emit_host("write", address, handshake - 70, self.host_data(rng, 16))
        if rng.random() < 0.5:
            self.emit_host("write", address, handshake - rng.randint(2, 10),
                           self.host_data(rng, 16), "host_bank_sel_edge")
        else:
            self.emit_host("read", address, handshake - rng.randint(2, 10), 16,
                           "host_bank_sel_edge")
        self.readback.append((address, 16))

    def case_cycle(self, cycle):
        """Case cycle, relative to C0, in which the count shows cycle."""
        return cycle - sum(moved for at, moved, _ in self.loads if at < cycle)

    def load_lines(self, c0):
        """Load directives, the case cycles of their writes, and the host's
        clears of LATE after them."""
        lines, used, clears = [], set(), []
        rng = getattr(self, "load_rng", None)
        late_bits = (1 << self.n_out) - 1
        for at, moved, sync in self.loads:
            cycle = c0 + self.case_cycle(at)
            value = 8 * (c0 + at + moved)
            if sync:
                arm = cycle - rng.randint(4, 40)
                lines.append(f"load {value:#x} on sync at {cycle} arm {arm}")
                used |= {arm - 12, arm - 6, arm}
                self.case_marks.append(("load_sync", cycle, -1))
            else:
                lines.append(f"load {value:#x} at {cycle}")
                used |= {cycle - 14, cycle - 8, cycle - 2}
            self.case_marks.append(("load_backward" if moved < 0 else "load_forward", cycle, -1))
            self.case_marks.append(("load_cut", cycle + 13, -1))
            if rng.random() < self.knobs["load_clear"]:
                clears.append((cycle + rng.randint(24, 60), 0x040, late_bits))
        return lines, used, clears

    def layout(self):
        rng = self.rng
        # The model knows dispatch cycles only as a lower bound, so every time
        # is kept far from its release. Dispatch takes any eligible thread, so
        # every bundle before the first sleep has left by four cycles a
        # bundle of all threads, and the first entry is 48 cycles later.
        busy = sum(self.bundles_before_sleep(info) for info in self.threads)
        dispatch_bound = self.run_cycle + 40 + 4 * busy
        c0 = dispatch_bound + 48
        late = -8 * c0 + 8 * rng.randint(1, 8)
        ends = [b for lane in self.lanes + self.ro_lanes for _, b in lane.busy]
        ends += [8 * w["m"] // 8 for r in self.windows for w in self.windows[r]]
        ends += [8 * (cycle + 2) for _, cycle in self.triggers]
        cycles = c0 + max(ends) // 8 + 120
        self.plan_loads(c0)
        cycles += sum(-moved for _, moved, _ in self.loads if moved < 0)
        load_lines, load_used, case_writes = self.load_lines(c0)
        self.plan_host(c0)
        out = [f"# random program, seed {self.seed}, {self.build_name} build",
               f"build {self.build_name}", f"start {self.run_cycle}", f"run {cycles}"]
        out.append("lanes " + " ".join(f"L{k}" for k in self.lane_enable))
        for r in range(self.n_ro):
            out.append(f"shift r{r} {rng.randint(6, 10)}")
            for k in range(8):
                out.append(f"disc r{r}.t{k} ci {rng.choice((-1, 1))} cq {rng.randint(-1, 1)} th 0")
        lanes = ",".join(f"L{k}" for k in range(self.n_out))
        for env in self.envelopes:
            out.append(f"env {env['name']} lane {lanes} bank {self.bank} row {env['row']} "
                       f"interp {env['interp']} len {env['length']} {env['text']}")
        if self.bank_sel:
            rng_sel = self.bank_sel["rng"]
            for env in self.envelopes:
                out.append(f"env {env['name']}b lane L{self.bank_sel['lane']} bank 0 "
                           f"row {env['row']} interp {env['interp']} len {env['length']} "
                           f"shape const i {round(rng_sel.uniform(-1, 1), 3)} "
                           f"q {round(rng_sel.uniform(-1, 1), 3)}")
        # the other bank holds other shapes at the same rows, and the host
        # selects it at a random cycle, so pulses after the swap read them
        if self.bank == 1 and self.chance("bank_swap"):
            for env in self.envelopes:
                out.append(f"env {env['name']}s lane {lanes} bank 0 row {env['row']} "
                           f"interp {env['interp']} len {env['length']} shape const "
                           f"i {round(rng.uniform(-1, 1), 3)} q {round(rng.uniform(-1, 1), 3)}")
            self.writes.append((rng.randint(0, self.span), 0x02C, 0))
        for r in range(self.n_ro):
            out.append(f"weights w{r}a lane r{r} row 0 len 128 tones 0-7 "
                       f"wi {round(rng.uniform(0.3, 1), 3)} wq {round(rng.uniform(-0.3, 0.3), 3)}")
            out.append(f"stim r{r} seed {rng.randint(1, 1000)} noise 2.0 tau 20")
            for k in range(8):
                out.append(f"stim r{r}.t{k} freq {self.tone_freq[(r, k)]} MHz "
                           f"amp {rng.randint(600, 1500)} phase0 0 phase1 0.5")
            for at, state in sorted(self.shots[r]):
                at = 8 * self.case_cycle(at // 8) + at % 8
                out.append(f"shot r{r} at {words(8 * c0 + at)[1:]} state {state:#x}")
        for lane in self.late_lanes:
            if rng.random() < self.knobs["late_clear"]:
                self.writes.append((dispatch_bound + 16 - c0, 0x040, 1 << lane))
        out += self.plan_stream(c0, cycles, case_writes)
        merged = {}
        for cycle, address, value in self.writes:
            cycle = c0 + self.case_cycle(cycle)
            merged[(cycle, address)] = merged.get((cycle, address), 0) | value
        for cycle, address, value in case_writes:
            merged[(cycle, address)] = merged.get((cycle, address), 0) | value
        used = set(load_used)
        for (cycle, address), value in sorted(merged.items()):
            while any(abs(cycle - other) < 12 for other in used):
                cycle += 4
            used.add(cycle)
            self.emitted.append((cycle, address, value))
            out.append(f"write {address:#05x} {value:#x} at {cycle}")
            if self.bank_sel and address == 0x02C and value == self.bank_sel["value"]:
                self.bank_sel_bursts(cycle)
        out += self.plan_pd(c0, used)
        out += self.plan_rate(c0, used)
        out += load_lines
        out += [line for _, line in sorted(self.host_lines)]
        out += [f"host readback {address:#010x} {beats}" for address, beats in self.readback]
        for source, cycle in self.triggers:
            out.append(f"trig {source} at {c0 + self.case_cycle(cycle)}")
        for thread, info in enumerate(self.threads):
            wake = " ".join(self.source_name(s) for s in sorted(info["wake"]))
            out.append("")
            out.append(f"thread t{thread} share {self.shares[thread]}/64"
                       + (f" wake on {wake}" if wake else ""))
            out.append(f"        tabs {c0}")
            for line in info["pre"] + info["post"]:
                line = line.replace("{late}", words(late))
                if ":" in line.split()[0]:
                    out.append(line)
                else:
                    out.append("        " + line)
            if not info.get("sleeps"):
                out.append("        halt")
        marks = [(name, c0 + self.case_cycle(at // 8), lane) for name, at, lane in self.marks]
        marks += self.case_marks
        return "\n".join(out) + "\n", {"c0": c0, "dispatch_bound": dispatch_bound,
                                        "cycles": cycles, "marks": marks}

    # predistorter, drawn from its own stream so that programs without it
    # stay as they were. Sets are written before the run and committed, and
    # each mid-run commit rewrites some of a lane's shadow set in the middle
    # of one of its pulses.
    def plan_pd(self, c0, used):
        if not self.knobs["pd"]:
            return []
        rng = random.Random(f"{self.seed}-pd")
        if rng.random() >= self.knobs["pd"]:
            return []
        lines = []
        sources = {}
        for lane in range(self.n_out):
            sources[lane] = []
            for index in (1, 2):
                others = [k for k in range(self.n_out) if k != lane]
                if rng.random() < self.knobs["pd_source"]:
                    other = rng.choice(others)
                    sources[lane].append((index, other))
                    lines.append(f"pd L{lane} src{index} lane L{other} on g "
                                 + " ".join(self.pd_value(rng, 0.4) for _ in range(4)))
            lines.append(f"pd L{lane} taps " + " ".join(self.pd_taps(rng, lane)))
        clipping = [lane for lane in self.lane_enable if rng.random() < self.knobs["pd_clip"]]
        for lane in clipping:
            lines.append(f"pd L{lane} taps h4=1.95 h5=0.4")
        if clipping:
            lines.append("irq clip lane")
            self.marks.append(("pd_clip", 0, -1))
        lines.append("pd commit " + ",".join(f"L{k}" for k in range(self.n_out)))

        # commits in the middle of a pulse
        taken = set(used)
        wanted = rng.randint(*self.knobs["pd_commits"])
        placed = 0
        for _ in range(6 * wanted):
            if placed == wanted:
                break
            lane = self.lanes[rng.choice(self.lane_enable)]
            if not lane.busy:
                continue
            first, last = rng.choice(lane.busy)
            if last - first < 64:
                continue
            commit = c0 + self.case_cycle(rng.randint(first + 24, last - 24) // 8) - PD_BOUNDARY
            writes = []
            if rng.random() < 0.7:
                taps = self.pd_taps(rng, lane.index)
                writes += [f"pd L{lane.index} taps {' '.join(taps)}"]
            move = None
            if sources[lane.index] and rng.random() < self.knobs["pd_move"]:
                index, old = rng.choice(sources[lane.index])
                choices = [k for k in range(self.n_out) if k not in (lane.index, old)]
                if choices:
                    move = (index, rng.choice(choices))
                    writes.append(f"pd L{lane.index} src{index} lane L{move[1]} on")
            elif rng.random() < 0.5:
                index = rng.choice((1, 2))
                writes.append(f"pd L{lane.index} src{index} g "
                              + " ".join(self.pd_value(rng, 0.4) for _ in range(4)))
            count = sum(8 if " taps " in w else 1 if " lane " in w else 2 for w in writes)
            start = commit - PD_WRITE_GAP * (count + 1)
            span = range(start - 12, commit + 13)
            if start < self.run_cycle + 24 or any(c in taken for c in span):
                continue
            taken |= set(span)
            cycle = start
            for write in writes:
                step = 8 if " taps " in write else 1 if " lane " in write else 2
                # the directive steps its writes by the encoder's spacing of 6
                lines.append(f"{write} at {cycle}")
                cycle += PD_WRITE_GAP * step
            lines.append(f"pd commit L{lane.index} at {commit}")
            placed += 1
            if move:
                sources[lane.index] = [s for s in sources[lane.index] if s[0] != move[0]] + [move]
                self.case_marks.append(("pd_source_move", commit + PD_BOUNDARY, -1))
            self.case_marks.append(("pd_commit_mid", commit + PD_BOUNDARY, lane.index))
        used |= taken
        return lines

    @staticmethod
    def pd_value(rng, limit):
        return f"{rng.uniform(-limit, limit):.4f}"

    def pd_taps(self, rng, lane):
        """A main tap near one and a few small taps on either side of it."""
        taps = [f"h4={rng.uniform(0.6, 1.1):.4f}"]
        for index in rng.sample([k for k in range(PD_TAPS) if k != 4], rng.randint(0, 6)):
            taps.append(f"h{index}={self.pd_value(rng, 0.15)}")
        return taps

    # register writes back to back at the port's rate, drawn from a stream of
    # their own. Each burst writes shadow registers of one lane every second
    # cycle and commits the lane in the next cycle that the port takes.
    # Bursts put the commit in the middle of a pulse with shadow writes at
    # once after it and a second commit that copies them, at the mute of a
    # collision, next to a LANE_EN write that drops the lane and next to a
    # fault clear. Every burst keeps 12 cycles from every other write.
    def plan_rate(self, c0, used):
        if not (self.knobs["pd"] and self.knobs["rate"]):
            return []
        rng = random.Random(f"{self.seed}-rate")
        if rng.random() >= self.knobs["rate"]:
            return []
        lines, taken = [], set(used)
        lanes_mask = sum(1 << k for k in self.lane_enable)

        def clear(first, last, allowed=()):
            return first > self.run_cycle + 24 and all(
                c not in taken or c in allowed for c in range(first - 12, last + 13))

        def shadow(lane, count, first):
            """count shadow writes of the lane, every second cycle from first"""
            out = []
            for k, offset in enumerate(rng.sample(list(range(0, 32, 4)) + list(PD_XT_OFFSETS),
                                                  count)):
                if offset >= 32:
                    pair = [rng.uniform(-0.4, 0.4) for _ in range(2)]
                elif offset == 8:
                    pair = [rng.uniform(0.6, 1.1), rng.uniform(-0.15, 0.15)]
                else:
                    pair = [rng.uniform(-0.15, 0.15) for _ in range(2)]
                value = sum((round(v * 0x4000) & 0xFFFF) << (16 * j) for j, v in enumerate(pair))
                out.append((first + PORT_GAP * k, PD_BASE + PD_STRIDE * lane + offset, value))
            return out

        def pulse_cycle(lane):
            """A case cycle whose DAC word lies inside a long pulse of the lane."""
            spans = [(a, b) for a, b in lane.busy if b - a >= 200]
            if not spans:
                return None
            first, last = rng.choice(spans)
            return c0 + self.case_cycle(rng.randint(first + 64, last - 64) // 8)

        def emit(writes, marks):
            first = min(c for c, _, _ in writes)
            last = max(c for c, _, _ in writes)
            taken.update(range(first - 12, last + 13))
            for cycle, address, value in sorted(writes):
                if address == 0x064:
                    lines.append(f"pd commit L{value.bit_length() - 1} at {cycle}")
                else:
                    lines.append(f"write {address:#05x} {value:#x} at {cycle}")
            self.case_marks.extend(marks)

        # shadow writes on both sides of a commit, in the middle of a pulse
        wanted, placed = rng.randint(*self.knobs["rate_bursts"]), 0
        for _ in range(6 * wanted):
            if placed == wanted:
                break
            lane = self.lanes[rng.choice(self.lane_enable)]
            cycle = pulse_cycle(lane)
            if cycle is None:
                continue
            before, after = rng.randint(2, 6), rng.randint(1, 3)
            commit = cycle - PD_BOUNDARY
            second = commit + PORT_GAP * (after + 1) + PORT_GAP * rng.choice((0, 0, 1, 3))
            if not clear(commit - PORT_GAP * before, second):
                continue
            writes = shadow(lane.index, before, commit - PORT_GAP * before)
            writes += shadow(lane.index, after, commit + PORT_GAP)
            writes += [(commit, 0x064, 1 << lane.index), (second, 0x064, 1 << lane.index)]
            emit(writes, [("pd_shadow_next", commit + PD_BOUNDARY, lane.index)])
            placed += 1

        # commits that act two cycles before, in or two cycles after the
        # cycle in which a collision's mute acts, its first muted word
        if self.collisions and rng.random() < self.knobs["rate_mute"]:
            for lane, sample in rng.sample(self.collisions, len(self.collisions)):
                muted = c0 + self.case_cycle(sample // 8)
                commit = muted - PD_BOUNDARY - 1 + PORT_GAP * rng.choice((-1, 0, 1))
                count = rng.randint(2, 4)
                if clear(commit - PORT_GAP * count, commit):
                    writes = shadow(lane, count, commit - PORT_GAP * count)
                    emit(writes + [(commit, 0x064, 1 << lane)],
                         [("pd_commit_collision", muted, lane)])
                    break

        # LANE_EN drops the lane two cycles before or after its commit, and
        # the next writes enable it again
        if self.lane_enable and rng.random() < self.knobs["rate_mute"]:
            for _ in range(12):
                lane = self.lanes[rng.choice(self.lane_enable)]
                cycle = pulse_cycle(lane)
                if cycle is None:
                    continue
                drop = cycle - 7
                commit = drop + PORT_GAP * rng.choice((-1, 1))
                back = max(drop, commit) + PORT_GAP * rng.randint(1, 3)
                count = rng.randint(2, 4)
                first = min(drop, commit) - PORT_GAP * count
                if clear(first, back):
                    writes = shadow(lane.index, count, first)
                    writes += [(commit, 0x064, 1 << lane.index),
                               (drop, REG_LANE_EN, lanes_mask & ~(1 << lane.index)),
                               (back, REG_LANE_EN, lanes_mask)]
                    emit(writes, [("pd_commit_lane_en", drop + 7, lane.index)])
                    break

        # a commit of the lane whose fault is cleared, two cycles before or
        # after the clear, with shadow writes at once before it
        clears = [(c, v) for c, a, v in self.emitted if a == REG_LANE_FAULT and v]
        if clears and rng.random() < self.knobs["rate_clear"]:
            for cycle, value in rng.sample(clears, len(clears)):
                lane = ((value & -value).bit_length() - 1) % 8
                commit = cycle + PORT_GAP * rng.choice((-1, 1))
                count = rng.randint(2, 4)
                first = min(commit, cycle) - PORT_GAP * count
                if clear(first, max(commit, cycle), allowed=(cycle,)):
                    writes = shadow(lane, count, first)
                    emit(writes + [(commit, 0x064, 1 << lane)], [("pd_commit_clear", commit, -1)])
                    break
        used |= taken
        return lines

    # result stream stalls that fill the FIFO, placed between result batches
    # so that the FIFO is empty when a stall starts and drains before the next
    # batch after it
    def plan_stream(self, c0, cycles, case_writes):
        lines = []
        rng = random.Random(f"{self.seed}-stream")
        if self.knobs["irq_enable"] and rng.random() < self.knobs["irq_enable"]:
            self.writes.append((self.run_cycle + 10 - c0, 0x050, rng.randint(1, 15)))
        if not (self.knobs["stream_stall"] and rng.random() < self.knobs["stream_stall"]):
            return lines
        lines.append(f"stream ready 0.75 seed {rng.randint(1, 1 << 30)}")
        batches = {}
        for r in range(self.n_ro):
            for window in self.windows[r]:
                cycle = c0 + self.case_cycle(window["m"] // 8) + 14
                batches[cycle] = batches.get(cycle, 0) + bin(window["mask"]).count("1")
        times = sorted(batches)
        stalls = []
        wanted = self.between("stalls")
        for attempt in range(200):
            if len(stalls) == wanted or not times:
                break
            target = self.between_from(rng, "stall_records")
            i = rng.randrange(len(times))
            start = times[i] - rng.randint(16, 40)
            if i and times[i - 1] + 20 + 2 * batches[times[i - 1]] > start:
                continue
            if stalls and start < stalls[-1][1] + 400:
                continue
            total, j = 0, i
            while j < len(times) and total < target:
                total += batches[times[j]]
                j += 1
            end = times[j - 1] + rng.randint(48, 90)
            # a batch close to the end joins the stall
            while j < len(times) and times[j] < end + 30:
                total += batches[times[j]]
                end = times[j] + rng.randint(48, 90)
                j += 1
            if total <= 64 + 8 and attempt < 150:
                continue
            if not self.drains(batches, times[j:], end, min(total, 65)):
                continue
            stalls.append((start, end))
        for start, end in stalls:
            lines.append(f"stall at {start} len {end - start}")
            # the level, count and flag while the full FIFO waits
            for k, address in enumerate((0x054, 0x058, 0x04C)):
                lines.append(f"read {address:#05x} at {end - 24 + 6 * k}")
            clear = end + rng.randint(30, 150)
            if rng.random() < self.knobs["overflow_clear"] and clear < cycles - 40:
                case_writes.append((clear, 0x04C, 0x2))
        return lines

    @staticmethod
    def drains(batches, later, end, held):
        """The FIFO, drained at a cautious 0.6 records a cycle from the end of
        a stall, keeps ten places free for every later batch."""
        level, cycle = held, end
        for when in later:
            level = max(0.0, level - 0.6 * (when - cycle)) + batches[when]
            cycle = when
            if level > 54:
                return False
        return True

    def between_from(self, rng, name):
        low, high = self.knobs[name]
        return rng.randint(low, high)

    # An eighth outstanding acquire on a tone holds its thread until a result
    # comes back, so a reader with more windows issues the later ones after
    # its player blocks, where that wait delays nothing else.
    def defer_acquires(self):
        for r, thread in enumerate(self.readers):
            pre = self.threads[thread]["pre"]
            lines = [k for k, line in enumerate(pre)
                     if line.startswith(f"acquire r{r} ") and "{late}" not in line]
            counts = [0] * 8
            deferred = set()
            own = [w for w in self.windows[r] if w["thread"] == thread]
            for index, window in zip(lines, own):
                tones = [k for k in range(8) if (window["mask"] >> k) & 1]
                if deferred or any(counts[k] >= 7 for k in tones):
                    deferred.add(index)
                for k in tones:
                    counts[k] += 1
            self.threads[thread]["pre"] = ([line for k, line in enumerate(pre) if k not in deferred]
                                           + [pre[k] for k in sorted(deferred)])

    # illegal bundles in player and waiter threads, some on the path of a branch that is
    # predicted not taken and taken, so that the flush must discard them
    def plan_illegal(self):
        if not (self.knobs["illegal"] or self.knobs["illegal_shadow"]):
            return
        rng = random.Random(f"{self.seed}-illegal")
        for thread in range(self.n_thr):
            info = self.threads[thread]
            if info.get("role") not in ("player", "waiter"):
                continue
            # the loop's nine lines stay whole, so its dispatch bound holds
            limit = len(info["pre"]) - (info.get("loop_lines", 9) if info.get("loop") else 0)
            if rng.random() < self.knobs["illegal_shadow"]:
                at = rng.randint(0, limit)
                label = f"t{thread}s"
                info["pre"][at:at] = [f"beq r0 r0 {label}", self.illegal_line(rng),
                                      f"{label}: nop"]
                limit = at
            if rng.random() < self.knobs["illegal"]:
                info["pre"].insert(rng.randint(0, limit), self.illegal_line(rng))

    # reserved bits that a legal bundle carries and the block must ignore:
    # bundle bits [113:112] and the unlisted payload bits of each timed operation
    RESERVED = {"play": (1 << 30) | (3 << 16), "freq": 0xFF << 40, "phase": 0xFF << 40,
                "vz": 0x7F << 40, "acquire": 0x1FFFF << 16}

    def plan_reserved(self):
        if not self.knobs["reserved_bits"]:
            return
        rng = random.Random(f"{self.seed}-reserved")
        for info in self.threads:
            for part in ("pre", "post"):
                lines = info[part]
                for k, line in enumerate(lines):
                    op = line.split(":")[-1].split("||")[-1].split()
                    if not op or op[0] not in self.RESERVED or "bundle" in line:
                        continue
                    if rng.random() >= self.knobs["reserved_bits"]:
                        continue
                    bits = (rng.getrandbits(2) << 112) | (rng.getrandbits(52)
                                                         & self.RESERVED[op[0]])
                    if bits:
                        lines[k] = f"{line} || bits {bits:#x}"

    def illegal_line(self, rng):
        word, kind = self.illegal_word(rng)
        return f"bundle {word:#034x}  # illegal, {kind.replace('_', ' ')}"

    def illegal_word(self, rng):
        n_out, n_ro = self.n_out, self.n_ro
        bad_out = list(range(n_out, 16))
        bad_frame_lane = list(range(n_out, 8)) + list(range(8 + n_ro, 16))
        bad_ro = list(range(0, 8)) + list(range(8 + n_ro, 16))
        env = self.envelopes[0]

        def control(op, rd=0, rs1=0, imm_sel=0, imm=0):
            return (op << 123) | (rd << 119) | (rs1 << 115) | (imm_sel << 114) \
                | ((imm & 0xFFFFFFFF) << 80)

        def timed(op, lane, payload=0):
            # far enough ahead that a leaked entry would sound on time
            offset = 8 * rng.randint(200, 2000) + rng.randint(0, 7)
            return (op << 76) | (lane << 72) | ((offset & 0x3FFFF) << 52) | payload

        def play(lane, length=None):
            length = env["length"] if length is None else length
            return timed(1, lane, (rng.randrange(16) << 48) | (0x4000 << 32)
                         | (env["row"] << 22) | ((env["interp"] - 1) << 18) | length)

        def retune(lane, frame=None):
            frame = rng.randrange(16) if frame is None else frame
            return timed(rng.choice((3, 4, 5)), lane,
                         (frame << 48) | rng.getrandbits(40))

        def acquire(lane, mask=None, length=None):
            mask = rng.randint(1, 255) if mask is None else mask
            length = rng.randint(1, 16) if length is None else length
            return timed(6, lane, (mask << 44) | (rng.randrange(1024) << 34) | length)

        good_lane = rng.choice(self.lane_enable)
        kinds = ["control_opcode", "timed_opcode", "wide_alone", "frame_alone", "play_lane",
                 "frame_lane", "readout_frame", "acquire_lane", "acquire_empty", "play_empty",
                 "wait_timed"]
        # only the small build has targets and readout lanes that its fields can name
        if self.imem_depth < 4096:
            kinds.append("branch_target")
        if n_ro < 2:
            kinds.append("brr_lane")
        kind = rng.choice(kinds)
        alu = control(rng.randint(1, 12), rng.randint(1, 15), rng.randint(0, 15), 1,
                      rng.getrandbits(32))
        if kind == "control_opcode":
            word = control(rng.choice((13, 14, 15, 29)), rng.randint(0, 15), rng.randint(0, 15),
                           rng.randint(0, 1), rng.getrandbits(32)) | play(good_lane)
        elif kind == "timed_opcode":
            word = alu | (rng.randint(8, 15) << 76) | rng.getrandbits(76)
        elif kind == "wide_alone":
            word = control(31, imm=rng.getrandbits(32)) \
                | rng.choice((0, play(good_lane), retune(good_lane)))
        elif kind == "frame_alone":
            word = rng.choice((0, alu)) | timed(2, good_lane, (rng.randrange(16) << 48)
                                                | rng.getrandbits(40))
        elif kind == "play_lane":
            word = alu | play(rng.choice(bad_out))
        elif kind == "frame_lane":
            word = alu | retune(rng.choice(bad_frame_lane))
        elif kind == "readout_frame":
            word = alu | retune(8 + rng.randrange(n_ro), rng.randint(8, 15))
        elif kind == "acquire_lane":
            word = alu | acquire(rng.choice(bad_ro))
        elif kind == "acquire_empty":
            lane = 8 + rng.randrange(n_ro)
            word = alu | (acquire(lane, mask=0) if rng.random() < 0.5 else acquire(lane, length=0))
        elif kind == "play_empty":
            word = alu | play(good_lane, 0)
        elif kind == "wait_timed":
            if rng.random() < 0.5:
                head = control(24)
            else:
                head = control(23, rs1=8 * rng.randrange(n_ro) + rng.randrange(8), imm_sel=1,
                               imm=rng.randint(0, 1))
            word = head | play(good_lane)
        elif kind == "branch_target":
            target = rng.randint(self.imem_depth, 4095)
            word = control(rng.randint(16, 22), rs1=0, imm_sel=1, imm=target << 16)
        else:
            # brr on a readout lane that the build does not have
            word = control(23, rs1=8 + rng.randrange(8), imm_sel=1, imm=rng.randint(0, 1))
        return word, kind

    def source_name(self, source):
        if source < 16:
            return f"r{source // 8}.t{source % 8}"
        if source < 20:
            return f"trig{source - 16}"
        return "timer"


def parse_knobs(parser, items):
    """Knob overrides given as NAME=VALUE, the value in JSON."""
    knobs = {}
    for item in items:
        name, _, value = item.partition("=")
        if name not in KNOBS:
            parser.error(f"unknown knob {name}")
        knobs[name] = json.loads(value)
    return knobs


def main(argv):
    parser = argparse.ArgumentParser(description="write a random tmg program")
    parser.add_argument("seed", type=int)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--bank", type=int, default=1)
    parser.add_argument("--knob", action="append", default=[], metavar="NAME=VALUE",
                        help="override a knob, for example late=0")
    parser.add_argument("-o", "--output")
    parser.add_argument("--plan", help="write the layout and feature marks as JSON")
    args = parser.parse_args(argv)
    knobs = parse_knobs(parser, args.knob)
    text, plan = Generator(args.seed, args.build, knobs, args.bank).generate()
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    if args.plan:
        with open(args.plan, "w") as handle:
            json.dump(plan, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
