"""Predistorter of the output lanes, bit for bit, over streams of mixer words.

Every stream is indexed by cycle. Lane l's mixer word of cycle c (the word on
its mix_pd_word_i) is words[l][c], eight signed samples with the earliest
first, and its zero flag is zero[l][c]. The word on pd_dac_data_o in cycle c
is the output of the word of cycle c - LATENCY.
"""

import numpy as np

SAMPLES = 8
TAPS = 16
PRECURSOR = 4
SOURCES = 2
SOURCE_TAPS = 4
SOURCE_PRECURSOR = 1
COEF_W = 16
FRAC_W = 14
LATENCY = 5
GATE_DEPTH = 7
SAMPLE_MAX = (1 << 15) - 1
SAMPLE_MIN = -(1 << 15)
UNITY = 1 << FRAC_W


class Source:
    def __init__(self, enable=False, lane=0, taps=(0, 0, 0, 0)):
        self.enable = bool(enable)
        self.lane = int(lane)
        self.taps = [int(g) for g in taps]

    def select(self):
        return (self.enable, self.lane)


class CoefSet:
    """h[k] multiplies x(s + 4 - k), so h[4] is the main tap. sources[0] is
    source 1, and its taps[k] multiplies a(s + 1 - k)."""

    def __init__(self, taps, sources=None):
        self.taps = [int(h) for h in taps]
        self.sources = list(sources) if sources else [Source(), Source()]
        assert len(self.taps) == TAPS and len(self.sources) == SOURCES

    def pack(self):
        """The set as the bits of pd_set_t, the struct's first field highest."""
        value = 0
        for source in reversed(self.sources):
            value = (value << 5) | (int(source.enable) << 4) | (source.lane & 0xF)
            for g in reversed(source.taps):
                value = (value << COEF_W) | (g & 0xFFFF)
        for h in reversed(self.taps):
            value = (value << COEF_W) | (h & 0xFFFF)
        return value


PACKED_BITS = SOURCES * (5 + SOURCE_TAPS * COEF_W) + TAPS * COEF_W


def identity():
    taps = [0] * TAPS
    taps[PRECURSOR] = UNITY
    return CoefSet(taps)


def round_sat(total):
    """floor((S + 2^13) / 2^14), clamped to 16 bits, and whether it was clamped."""
    value = (np.asarray(total, dtype=np.int64) + (1 << (FRAC_W - 1))) >> FRAC_W
    clamped = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)
    return clamped, clamped != value


def run(words, zero, reset, commits, abort=None, n_out=None):
    """words[l][c] and zero[l][c] as above; reset[c] is true while rst_n is
    low; commits[l] maps each cycle with a commit pulse to the lane's shadow
    set in that cycle; abort[c] is true in a cycle in which an abort acts.

    Returns out[l][c] (the eight samples on pd_dac_data_o), clip[l][c],
    closed[l][c] (no reload of the clock gate counter in the last
    GATE_DEPTH + 1 cycles, so the gate must be closed) and counts of the
    cases that were met."""
    words = np.asarray(words, dtype=np.int64)
    lanes, cycles = words.shape[0], words.shape[1]
    n_out = lanes if n_out is None else n_out
    zero = np.asarray(zero, dtype=bool)
    reset = np.asarray(reset, dtype=bool)
    abort = np.zeros(cycles, dtype=bool) if abort is None else np.asarray(abort, dtype=bool)

    # muted, disabled and reset words are zero at the input
    words = words.copy()
    words[zero] = 0
    words[:, reset] = 0

    # latest reset cycle at or before each cycle
    last_reset = np.full(cycles, -1, dtype=np.int64)
    for c in range(cycles):
        last_reset[c] = c if reset[c] else (last_reset[c - 1] if c else -1)

    pad = 2 * SAMPLES
    samples = np.zeros((lanes, SAMPLES * cycles + 2 * pad), dtype=np.int64)
    samples[:, pad:pad + SAMPLES * cycles] = words.reshape(lanes, -1)
    zero_samples = np.zeros((lanes, SAMPLES * cycles + 2 * pad), dtype=bool)
    zero_samples[:, pad:pad + SAMPLES * cycles] = np.repeat(zero, SAMPLES, axis=1)

    own_index = (np.arange(SAMPLES)[:, None] + PRECURSOR - np.arange(TAPS)[None, :])
    source_index = (np.arange(SAMPLES)[:, None] + SOURCE_PRECURSOR
                    - np.arange(SOURCE_TAPS)[None, :])

    out = np.zeros((lanes, cycles, SAMPLES), dtype=np.int64)
    clip = np.zeros((lanes, cycles), dtype=bool)
    closed = np.zeros((lanes, cycles), dtype=bool)
    counts = {"saturated_high": 0, "saturated_low": 0, "zeroed_words": 0,
              "history_clears": 0, "moved_sources": 0, "aggressor_muted": 0,
              "clipped_words": 0, "zeroed_clips": 0, "ties": 0, "closed_commits": 0}

    for victim in range(lanes):
        # active set after each cycle, and the first word of each source's history
        active = []
        boundary = []
        current = identity()
        first_word = [0, 0]
        for c in range(cycles):
            if reset[c]:
                current = identity()
                first_word = [c + 1, c + 1]
            elif c in commits[victim]:
                new = commits[victim][c]
                for s in range(SOURCES):
                    if new.sources[s].select() != current.sources[s].select():
                        first_word[s] = c - 1
                        counts["history_clears"] += 1
                        if current.sources[s].enable and new.sources[s].enable:
                            counts["moved_sources"] += 1
                current = new
            active.append(current)
            boundary.append(list(first_word))

        for w in range(cycles - 1):
            if reset[w:w + LATENCY + 1].any() or w + LATENCY >= cycles:
                continue
            coef = active[w + 1]
            floor = SAMPLES * (last_reset[w] + 1) + pad
            base = SAMPLES * w + pad
            muted_source = False

            index = base + own_index
            x = np.where(index >= floor, samples[victim][index], 0)
            total = x @ np.asarray(coef.taps, dtype=np.int64)

            for s, source in enumerate(coef.sources):
                if not source.enable or source.lane >= n_out:
                    continue
                index = base + source_index
                start = max(floor, SAMPLES * boundary[w + 1][s] + pad)
                keep = (index >= start) & ~zero_samples[victim][index]
                if (zero_samples[victim][index] & (index >= start) & (samples[source.lane][index] != 0)).any():
                    muted_source = True
                a = np.where(keep, samples[source.lane][index], 0)
                total = total + a @ np.asarray(source.taps, dtype=np.int64)

            value, clamped = round_sat(total)
            if zero[victim][w]:
                counts["zeroed_words"] += 1
                counts["zeroed_clips"] += int(clamped.any())
                continue
            counts["aggressor_muted"] += int(muted_source)
            counts["ties"] += int(((total & ((1 << FRAC_W) - 1)) == 1 << (FRAC_W - 1)).sum())
            out[victim][w + LATENCY] = value
            clip[victim][w + LATENCY] = clamped.any()
            counts["saturated_high"] += int(((value == SAMPLE_MAX) & clamped).sum())
            counts["saturated_low"] += int(((value == SAMPLE_MIN) & clamped).sum())
            counts["clipped_words"] += int(clamped.any())

        # reloads of the gate counter, then the cycles in which it must be closed.
        # The old source's word in a commit cycle may reload the counter as
        # well, so it counts here, which only loosens the check.
        reload = reset | abort | words[victim].any(axis=1)
        for d in range(1, cycles):
            if zero[victim][d - 1] or reset[d - 1]:
                continue
            coef = commits[victim].get(d, active[d - 1])
            for source in coef.sources:
                if source.enable and source.lane < n_out and words[source.lane][d - 1].any():
                    reload[d] = True
            for source in active[d - 1].sources:
                if source.enable and source.lane < n_out and words[source.lane][d - 1].any():
                    reload[d] = True
        for t in range(cycles):
            closed[victim][t] = not reload[max(0, t - GATE_DEPTH):t + 1].any()
            if closed[victim][t] and t in commits[victim]:
                counts["closed_commits"] += 1

    return out, clip, closed, counts


def crossbar(words, reset, selects, sources, n_out):
    """tmg_xt alone. selects[c][v][s] and sources[c][v][s] are (enable, lane)
    pairs in cycle c. Returns the selected words, their nonzero flags and the
    pre-cursor samples of every cycle, as [c][v][s]."""
    words = np.asarray(words, dtype=np.int64)
    lanes, cycles = words.shape[0], words.shape[1]
    victims = len(selects[0])
    word = np.zeros((cycles, victims, SOURCES, SAMPLES), dtype=np.int64)
    precursor = np.zeros((cycles, victims, SOURCES), dtype=np.int64)
    for c in range(1, cycles):
        if reset[c] or reset[c - 1]:
            continue
        for v in range(victims):
            for s in range(SOURCES):
                enable, lane = selects[c][v][s]
                if enable and lane < min(n_out, lanes):
                    word[c][v][s] = words[lane][c - 1]
                enable, lane = sources[c][v][s]
                if enable and lane < min(n_out, lanes):
                    precursor[c][v][s] = words[lane][c - 1][0]
    return word, word.any(axis=3), precursor
