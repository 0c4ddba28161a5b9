"""Stimulus and expected words of the predistorter testbench.

usage: vectors.py OUT_DIR SEED

Writes OUT_DIR/stimulus.txt and OUT_DIR/expected.txt for the seeds SEED to
SEED + SEEDS - 1, one line a cycle, and prints what each seed holds. Every
expected value comes from the model in dv/model/pd.py.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import pd  # noqa: E402

LANES = 3
SEEDS = 4
RANDOM_CYCLES = 1600
RESET_CYCLES = 4
DRAIN_CYCLES = 12


def pack_word(samples):
    value = 0
    for j, sample in enumerate(samples):
        value |= (int(sample) & 0xFFFF) << (16 * j)
    return value


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.words = []
        self.zero = []
        self.reset = []
        self.abort = []
        self.commit = []
        self.shadow = []
        self.sets = [pd.identity() for _ in range(LANES)]
        self.last_commit = [-10] * LANES
        self.pending = [None] * LANES
        self.pending_abort = None

    @property
    def cycle(self):
        return len(self.reset)

    # one cycle; words[l] is None for an idle lane, zero[l] marks a muted or
    # disabled word, which the lane drives as zero
    def step(self, words=None, zero=None, reset=False, abort=False):
        words = words or [None] * LANES
        zero = zero or [False] * LANES
        row = np.zeros((LANES, pd.SAMPLES), dtype=np.int64)
        for lane in range(LANES):
            if words[lane] is not None and not zero[lane] and not reset:
                row[lane] = words[lane]
        commit = [False] * LANES
        # the host's commit pulse comes a cycle before the commit acts, and never in reset
        after_reset = bool(self.reset) and self.reset[-1]
        for lane in range(LANES):
            # a commit and an abort are two writes, so never in one cycle
            if self.pending[lane] is not None and not reset and not abort and not after_reset \
                    and self.cycle - self.last_commit[lane] >= 2:
                self.sets[lane] = self.pending[lane]
                self.pending[lane] = None
                self.last_commit[lane] = self.cycle
                commit[lane] = True
            elif self.pending[lane] is None and self.rng.random() < 0.05:
                # the shadow set changes between commits too, and only its
                # value in a commit cycle may count
                self.sets[lane] = self.random_set(lane)
        self.words.append(row)
        self.zero.append([bool(z) and not reset for z in zero])
        self.reset.append(bool(reset))
        self.abort.append(bool(abort) and not reset)
        self.commit.append(commit)
        self.shadow.append([s for s in self.sets])

    def request(self, lane, coef):
        self.pending[lane] = coef

    def random_word(self, scale=None):
        rng = self.rng
        if scale is None:
            scale = rng.choice([64, 2048, 8000, 16000, 32768], p=[0.2, 0.3, 0.25, 0.2, 0.05])
        word = rng.integers(-scale, scale, size=pd.SAMPLES)
        if rng.random() < 0.1:
            word[rng.random(pd.SAMPLES) < 0.5] = 0
        if rng.random() < 0.05:
            word = rng.choice([-32768, 32767, -32767], size=pd.SAMPLES)
        return word

    def random_source(self, lane, enable=None, other=None):
        rng = self.rng
        if enable is None:
            enable = rng.random() < 0.7
        if other is None:
            other = int(rng.choice([l for l in range(LANES) if l != lane])) if enable \
                else int(rng.integers(0, 16))
        return pd.Source(enable, other, [int(g) for g in rng.integers(-8000, 8000, size=4)])

    def random_set(self, lane, wild=False, sources=None):
        rng = self.rng
        if wild:
            taps = [int(h) for h in rng.integers(-32768, 32768, size=pd.TAPS)]
        else:
            taps = [int(h) for h in rng.integers(-1000, 1000, size=pd.TAPS)]
            taps[pd.PRECURSOR] += int(rng.integers(8000, 16384))
        if sources is None:
            sources = [self.random_source(lane), self.random_source(lane)]
        return pd.CoefSet(taps, sources)


def directed(program):
    rng = program.rng
    for _ in range(RESET_CYCLES):
        program.step(reset=True)

    # a one-word pulse on each lane under the identity, then the drain
    for lane in range(LANES):
        words = [None] * LANES
        words[lane] = program.random_word(32768)
        program.step(words)
        for _ in range(DRAIN_CYCLES):
            program.step()

    # every tap across the word boundaries: an impulse at each sample offset
    for lane in range(LANES):
        sources = [program.random_source(lane, True), program.random_source(lane, True)]
        program.request(lane, program.random_set(lane, sources=sources))
    for _ in range(3):
        program.step()
    for j in range(pd.SAMPLES):
        words = []
        for lane in range(LANES):
            impulse = np.zeros(pd.SAMPLES, dtype=np.int64)
            impulse[(j + 3 * lane) % pd.SAMPLES] = int(rng.choice([16384, -16384, 32767, -32768]))
            words.append(impulse)
        program.step(words)
        for _ in range(4):
            program.step()

    # rounding ties of both signs through a main tap of one half
    for lane in range(LANES):
        taps = [0] * pd.TAPS
        taps[pd.PRECURSOR] = 1 << (pd.FRAC_W - 1)
        program.request(lane, pd.CoefSet(taps, [program.random_source(lane, False)] * 2))
    for _ in range(3):
        program.step()
    for _ in range(4):
        program.step([2 * program.rng.integers(-16384, 16384, size=pd.SAMPLES) + 1
                      for _ in range(LANES)])
    for _ in range(3):
        program.step()

    # saturation of both signs, with a full-scale own and aggressor word
    for lane in range(LANES):
        taps = [0] * pd.TAPS
        taps[pd.PRECURSOR] = 0x7FFF
        taps[pd.PRECURSOR + 1] = -0x8000
        sources = [pd.Source(True, (lane + 1) % LANES, [0, 0x7FFF, 0, 0]), pd.Source()]
        program.request(lane, pd.CoefSet(taps, sources))
    for _ in range(3):
        program.step()
    # the word of lane 1 between full-scale words is muted, and would clip
    for pattern in ([32767, -32768], [-32768, 32767]):
        for _ in range(3):
            program.step([np.array(pattern * 4)] * LANES)
        program.step([np.array(pattern * 4)] * LANES, [False, True, False])
        program.step([np.full(pd.SAMPLES, pattern[0])] * LANES)
        for _ in range(3):
            program.step()

    # a one-word pulse under wild taps, then the drain
    for lane in range(LANES):
        program.request(lane, program.random_set(lane, wild=True))
    for _ in range(3):
        program.step()
    program.step([program.random_word(32768) for _ in range(LANES)])
    for _ in range(DRAIN_CYCLES):
        program.step()


def traffic(program):
    rng = program.rng
    remain = [0] * LANES
    playing = [False] * LANES
    muted = [0] * LANES
    events = {}

    def at(offset, name):
        events.setdefault(offset, []).append(name)

    # the same events in every seed, at drawn cycles
    at(0, "mild")
    at(int(rng.integers(100, 200)), "move")
    at(int(rng.integers(300, 400)), "each_other")
    at(int(rng.integers(450, 550)), "mute_victim")
    at(int(rng.integers(600, 700)), "mute_aggressor")
    at(int(rng.integers(750, 850)), "abort")
    at(int(rng.integers(900, 1000)), "reset")
    at(int(rng.integers(1050, 1150)), "abort_quiet")
    at(int(rng.integers(1200, 1300)), "reset")
    at(int(rng.integers(1350, 1450)), "wild")
    at(int(rng.integers(1480, 1560)), "burst")
    force_play = {}

    for offset in range(RANDOM_CYCLES):
        for name in events.get(offset, []):
            if name == "move":
                # lane 0's source 1 moves from lane 1 to lane 2 while both play
                program.request(0, program.random_set(0, sources=[
                    program.random_source(0, True, 1), program.random_source(0, False)]))
                for lane in range(LANES):
                    force_play[lane] = offset + 30
                    muted[lane] = 0
                at(offset + 12, "move_on")
            elif name == "move_on":
                program.request(0, program.random_set(0, sources=[
                    program.random_source(0, True, 2), program.random_source(0, False)]))
            elif name == "each_other":
                program.request(0, program.random_set(0, sources=[
                    program.random_source(0, True, 1), program.random_source(0, True, 2)]))
                program.request(1, program.random_set(1, sources=[
                    program.random_source(1, False), program.random_source(1, True, 0)]))
                for lane in range(LANES):
                    force_play[lane] = offset + 20
            elif name == "mute_victim":
                muted[0] = int(rng.integers(1, 6))
                force_play[1] = force_play[2] = offset + 12
            elif name == "mute_aggressor":
                muted[1] = int(rng.integers(1, 6))
                muted[2] = int(rng.integers(1, 3))
                force_play[0] = offset + 12
            elif name in ("abort", "abort_quiet"):
                program.pending_abort = name
            elif name == "reset":
                # a commit waits through the reset and acts in the second cycle after it
                lane = int(rng.integers(0, LANES))
                program.request(lane, program.random_set(lane))
                for _ in range(int(rng.integers(1, 4))):
                    program.step(reset=True)
                for lane in range(LANES):
                    force_play[lane] = offset + 4
            elif name == "burst":
                # commits two cycles apart that move lane 0's sources back and
                # forth, then one on every lane in one cycle, all while playing
                for step in range(5):
                    at(offset + 2 * step, f"burst_{step}")
                at(offset + 12, "every_lane")
                for lane in range(LANES):
                    force_play[lane] = offset + 30
                    muted[lane] = 0
            elif name.startswith("burst_"):
                step = int(name[6:])
                program.request(0, program.random_set(0, sources=[
                    program.random_source(0, True, 1 + step % 2),
                    program.random_source(0, step % 3 != 1, 2 - step % 2)]))
            elif name == "every_lane":
                for lane in range(LANES):
                    program.request(lane, program.random_set(lane))
            elif name == "wild":
                for lane in range(LANES):
                    program.request(lane, program.random_set(lane, wild=True))
                at(offset + 60, "mild")
            elif name == "mild":
                for lane in range(LANES):
                    program.request(lane, program.random_set(lane))

        if rng.random() < 0.015:
            lane = int(rng.integers(0, LANES))
            program.request(lane, program.random_set(lane, wild=rng.random() < 0.05))

        abort = program.pending_abort
        program.pending_abort = None
        words = [None] * LANES
        zero = [False] * LANES
        for lane in range(LANES):
            if remain[lane] == 0:
                playing[lane] = not playing[lane]
                remain[lane] = int(rng.integers(1, 40)) if playing[lane] else int(rng.integers(1, 15))
            if force_play.get(lane, -1) >= offset:
                playing[lane] = True
            if muted[lane] == 0 and rng.random() < 0.01:
                muted[lane] = int(rng.integers(1, 8))
            if playing[lane]:
                words[lane] = program.random_word()
            if muted[lane]:
                zero[lane] = True
                muted[lane] -= 1
            remain[lane] -= 1
        # the lane zeroes its own words after an abort, for a while or not at all
        if abort == "abort_quiet":
            program.step(words, zero, abort=True)
            for _ in range(int(rng.integers(2, 10))):
                program.step()
        elif abort == "abort":
            program.step(words, zero, abort=True)
        else:
            program.step(words, zero)

    for _ in range(DRAIN_CYCLES):
        program.step()


def build(seed):
    program = Program(np.random.default_rng(seed))
    directed(program)
    traffic(program)
    words = np.array(program.words)
    words = np.transpose(words, (1, 0, 2))
    zero = np.array(program.zero).T
    commits = [dict() for _ in range(LANES)]
    for c, flags in enumerate(program.commit):
        for lane in range(LANES):
            if flags[lane]:
                commits[lane][c] = program.shadow[c][lane]
    out, clip, closed, counts = pd.run(words, zero, program.reset, commits, program.abort)

    # a second crossbar with selects drawn every cycle, lanes above N_OUT among them
    rng = program.rng

    def draw():
        return [[(bool(rng.random() < 0.8), int(rng.choice([0, 1, 2, 3, 7, 15])))
                 for _ in range(pd.SOURCES)] for _ in range(LANES)]

    selects = [draw() for _ in range(program.cycle)]
    sources = [draw() for _ in range(program.cycle)]
    crossbar = pd.crossbar(words, program.reset, selects, sources, LANES)
    # the flag of the lane that the pre-cursor select names, as the crossbar's flag of that select
    source_nonzero = pd.crossbar(words, program.reset, sources, sources, LANES)[1]
    program.crossbar = (selects, sources) + crossbar + (source_nonzero,)
    return program, words, zero, out, clip, closed, counts


def main():
    out_dir, first_seed = sys.argv[1], int(sys.argv[2])
    os.makedirs(out_dir, exist_ok=True)
    totals = {}
    with open(os.path.join(out_dir, "stimulus.txt"), "w") as stimulus, \
            open(os.path.join(out_dir, "expected.txt"), "w") as expected:
        for seed in range(first_seed, first_seed + SEEDS):
            program, words, zero, out, clip, closed, counts = build(seed)
            for c in range(program.cycle):
                fields = [str(seed), str(int(not program.reset[c])), str(int(program.abort[c]))]
                results = []
                for lane in range(LANES):
                    fields += [str(int(program.commit[c][lane])), str(int(zero[lane][c])),
                               f"{pack_word(words[lane][c]):032x}",
                               f"{program.shadow[c][lane].pack():0{(pd.PACKED_BITS + 3) // 4}x}"]
                    results += [f"{pack_word(out[lane][c]):032x}", str(int(clip[lane][c])),
                                str(int(closed[lane][c]))]
                selects, sources, xt_word, xt_nonzero, xt_precursor, xt_source_nonzero = \
                    program.crossbar
                for v in range(LANES):
                    for s in range(pd.SOURCES):
                        fields += [f"{int(selects[c][v][s][0]) << 4 | selects[c][v][s][1]:02x}",
                                   f"{int(sources[c][v][s][0]) << 4 | sources[c][v][s][1]:02x}"]
                        results += [f"{pack_word(xt_word[c][v][s]):032x}",
                                    str(int(xt_nonzero[c][v][s])),
                                    str(int(xt_source_nonzero[c][v][s])),
                                    f"{int(xt_precursor[c][v][s]) & 0xFFFF:04x}"]
                stimulus.write(" ".join(fields) + "\n")
                expected.write(" ".join(results) + "\n")
            counts["cycles"] = program.cycle
            counts["commits"] = int(np.sum(program.commit))
            counts["aborts"] = int(np.sum(program.abort))
            counts["resets"] = int(np.sum(np.diff(np.array(program.reset, dtype=int)) == 1)) + 1
            counts["gate_closed_cycles"] = int(closed.sum())
            print(f"seed {seed}: " + ", ".join(f"{value} {name}" for name, value in counts.items()))
            for name, value in counts.items():
                totals[name] = totals.get(name, 0) + value

    # a seed set that misses a corner is a fault of this generator
    for name in ("saturated_high", "saturated_low", "moved_sources", "history_clears",
                 "aggressor_muted", "zeroed_words", "zeroed_clips", "clipped_words", "ties", "closed_commits",
                 "gate_closed_cycles"):
        if totals.get(name, 0) == 0:
            print(f"ERROR stimulus misses a corner: no {name}")
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
