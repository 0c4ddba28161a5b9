"""Vectors of the per-sample predistorter testbench.

usage: vectors.py OUT_DIR SEED

Writes OUT_DIR/vectors.txt for the seeds SEED to SEED + SEEDS - 1, one
sample a line, and prints the cases and what each seed holds. The operands
of every sample are placed in the mixer streams of a victim lane and its two
sources, and its value is the output of the model in dv/model/pd.py for that
sample. The model flags clips per word, so the flag of one sample is the
model's rounding of its sum, and the eight flags of a word must agree with
the model's flag for the word.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import pd  # noqa: E402

SEEDS = 4
LANES = 1 + pd.SOURCES
TERMS = pd.TAPS + pd.SOURCES * pd.SOURCE_TAPS
# words of the streams that one vector takes, and the word of its sample.
# the own taps of a word reach two words back and one ahead, so windows of
# four words never share an operand.
WINDOW = 4
TARGET = 2
RANDOM_WINDOWS = 160
UNITY = pd.UNITY
HALF = 1 << (pd.FRAC_W - 1)
COEF_MIN = -(1 << (pd.COEF_W - 1))
COEF_MAX = (1 << (pd.COEF_W - 1)) - 1
# the last sums that give 32767 and -32768 unclipped
HIGH_LIMIT = pd.SAMPLE_MAX * UNITY + HALF - 1
LOW_LIMIT = pd.SAMPLE_MIN * UNITY - HALF
EDGES = [pd.SAMPLE_MIN, pd.SAMPLE_MIN + 1, -1, 0, 1, pd.SAMPLE_MAX - 1, pd.SAMPLE_MAX]

CASES = [
    "random_full",
    "random_scaled",
    "identity",
    "full_scale",
    "limit_high",
    "limit_low",
    "tie",
    "zero_coefficients",
    "tap_alone",
]


class Vector:
    """One sample. terms[t] is the operand and coefs[t] the coefficient of
    term t: own tap k is term k, source i tap k is term 16 + 4i + k."""

    def __init__(self, case, operands, coefs, sample):
        self.case = CASES.index(case)
        self.operands = [int(v) for v in operands]
        self.coefs = [int(v) for v in coefs]
        self.sample = int(sample)
        assert len(self.operands) == TERMS and len(self.coefs) == TERMS
        assert all(pd.SAMPLE_MIN <= v <= pd.SAMPLE_MAX for v in self.operands)
        assert all(COEF_MIN <= v <= COEF_MAX for v in self.coefs)

    def total(self):
        return sum(x * h for x, h in zip(self.operands, self.coefs))


def source_term(source, k):
    return pd.TAPS + source * pd.SOURCE_TAPS + k


def full_range(rng, size):
    return rng.integers(pd.SAMPLE_MIN, pd.SAMPLE_MAX + 1, size=size)


def nonzero(rng, size):
    values = full_range(rng, size)
    values[values == 0] = 1
    return values


def scaled(rng, size, scale):
    values = rng.integers(-scale, scale, size=size)
    edge = rng.random(size) < 0.1
    values[edge] = rng.choice(EDGES, size=int(edge.sum()))
    return values


def hit(rng, target):
    """Coefficients and operands whose exact sum is target, for |target| up to
    about 2^29. A few random terms make a background, two coarse terms with
    coefficients of magnitude 1 to 2 carry most of the rest, and a fine term
    with a coefficient of one LSB takes the remainder."""
    while True:
        operands = nonzero(rng, TERMS)
        coefs = np.zeros(TERMS, dtype=np.int64)
        order = rng.permutation(TERMS)
        coarse_a, coarse_b, fine = order[:3]
        background = order[3:3 + int(rng.integers(0, 10))]
        coefs[background] = rng.integers(-2048, 2048, size=len(background))
        partial = int(np.dot(operands[background], coefs[background]))
        if abs(partial) >= 1 << 28:
            continue
        for term in (coarse_a, coarse_b):
            magnitude = int(rng.integers(UNITY, COEF_MAX + 2))
            coefs[term] = -magnitude if rng.random() < 0.5 else min(magnitude, COEF_MAX)
        rest = target - partial
        operands[coarse_a] = int(round(rest / 2 / int(coefs[coarse_a])))
        rest -= int(operands[coarse_a]) * int(coefs[coarse_a])
        operands[coarse_b] = rest // int(coefs[coarse_b])
        rest -= int(operands[coarse_b]) * int(coefs[coarse_b])
        sign = 1 if rng.random() < 0.5 else -1
        coefs[fine] = sign
        operands[fine] = sign * rest
        if all(pd.SAMPLE_MIN <= int(v) <= pd.SAMPLE_MAX for v in operands[[coarse_a, coarse_b, fine]]):
            assert int(np.dot(operands, coefs)) == target
            return operands, coefs


def directed(rng):
    vectors = []

    def add(case, operands, coefs, sample=None):
        sample = int(rng.integers(0, pd.SAMPLES)) if sample is None else sample
        vectors.append(Vector(case, operands, coefs, sample))

    # identity at every sample offset, with full-scale and edge operands
    identity = np.zeros(TERMS, dtype=np.int64)
    identity[pd.PRECURSOR] = UNITY
    for j in range(pd.SAMPLES):
        for _ in range(3):
            add("identity", full_range(rng, TERMS), identity, j)
        for edge in EDGES:
            operands = full_range(rng, TERMS)
            operands[pd.PRECURSOR] = edge
            add("identity", operands, identity, j)

    # coefficients of -2 and just under 2 against full-scale operands
    for coef in (COEF_MIN, COEF_MAX):
        for operand in (pd.SAMPLE_MIN, pd.SAMPLE_MAX):
            add("full_scale", np.full(TERMS, operand), np.full(TERMS, coef))
    for _ in range(24):
        coefs = rng.choice([COEF_MIN, COEF_MAX], size=TERMS)
        operands = rng.choice([pd.SAMPLE_MIN, pd.SAMPLE_MAX], size=TERMS)
        add("full_scale", operands, coefs)
    for _ in range(8):
        # every product of one sign, so the sum is as far out as it goes
        coefs = rng.choice([COEF_MIN, COEF_MAX], size=TERMS)
        sign = 1 if rng.random() < 0.5 else -1
        operands = np.where(coefs * sign < 0, pd.SAMPLE_MIN, pd.SAMPLE_MAX)
        add("full_scale", operands, coefs)

    # sums one LSB either side of both saturation limits
    for offset in (-2, -1, 0, 1, 2):
        for _ in range(4):
            add("limit_high", *hit(rng, HIGH_LIMIT + offset))
            add("limit_low", *hit(rng, LOW_LIMIT - offset))

    # rounding ties above and below zero, and one LSB off each tie
    quotients = [0, 1, 2, -1, -2, -3, pd.SAMPLE_MAX - 1, pd.SAMPLE_MIN, pd.SAMPLE_MIN + 1]
    quotients += [int(q) for q in rng.integers(pd.SAMPLE_MIN, pd.SAMPLE_MAX, size=12)]
    for q in quotients:
        for offset in (0, 0, -1, 1):
            add("tie", *hit(rng, q * UNITY + HALF + offset))
    for _ in range(8):
        # a half-unity main tap against odd operands
        coefs = np.zeros(TERMS, dtype=np.int64)
        coefs[pd.PRECURSOR] = HALF
        operands = full_range(rng, TERMS) | 1
        add("tie", operands, coefs)

    # zero coefficients against nonzero operands
    for _ in range(8):
        add("zero_coefficients", nonzero(rng, TERMS), np.zeros(TERMS, dtype=np.int64))
    add("zero_coefficients", np.full(TERMS, pd.SAMPLE_MIN), np.zeros(TERMS, dtype=np.int64))
    add("zero_coefficients", np.full(TERMS, pd.SAMPLE_MAX), np.zeros(TERMS, dtype=np.int64))

    # each term alone, at unity, at -2 against -32768 and at a random value
    for term in range(TERMS):
        for coef in (UNITY, COEF_MIN, int(rng.integers(COEF_MIN, COEF_MAX + 1))):
            coefs = np.zeros(TERMS, dtype=np.int64)
            coefs[term] = coef
            operands = nonzero(rng, TERMS)
            if coef == COEF_MIN:
                operands[term] = pd.SAMPLE_MIN
            add("tap_alone", operands, coefs)
    return vectors


def random_windows(rng):
    """Eight samples a window, all of them vectors, with their operands
    drawn over the window's streams."""
    windows = []
    for n in range(RANDOM_WINDOWS):
        if n % 2 == 0:
            case = "random_full"
            coefs = full_range(rng, TERMS)
            streams = full_range(rng, (LANES, WINDOW * pd.SAMPLES))
        else:
            case = "random_scaled"
            scale = int(rng.choice([1 << 15, 1 << 13, 1 << 11, 1 << 8]))
            coefs = scaled(rng, TERMS, int(rng.choice([1 << 15, 1 << 13, 1 << 11, 1 << 8])))
            streams = scaled(rng, (LANES, WINDOW * pd.SAMPLES), scale)
        windows.append((case, streams, coefs))
    return windows


def coef_set(coefs):
    coefs = [int(h) for h in coefs]
    sources = [pd.Source(True, 1 + i, coefs[source_term(i, 0):source_term(i, pd.SOURCE_TAPS)])
               for i in range(pd.SOURCES)]
    return pd.CoefSet(coefs[:pd.TAPS], sources)


def operands_of(samples, position):
    """The operands of the sample at stream position s, read off the streams
    as the ports take them: own tap k gets x(s + 4 - k), source i tap k gets
    a_i(s + 1 - k)."""
    own = [samples[0][position + pd.PRECURSOR - k] for k in range(pd.TAPS)]
    source = [samples[1 + i][position + pd.SOURCE_PRECURSOR - k]
              for i in range(pd.SOURCES) for k in range(pd.SOURCE_TAPS)]
    return own + source


def build(seed):
    """The seed's vectors in the order of the testbench, each with the
    model's value and clip flag."""
    rng = np.random.default_rng(seed)
    windows = random_windows(rng)
    for vector in directed(rng):
        windows.append(vector)
    order = rng.permutation(len(windows))
    windows = [windows[i] for i in order]

    cycles = WINDOW * len(windows) + pd.LATENCY + 1
    samples = np.zeros((LANES, cycles * pd.SAMPLES), dtype=np.int64)
    # lane 0 takes its sources from lanes 1 and 2 from the first word on, so
    # the commits of the windows change coefficients alone and keep the
    # history
    commits = [{0: coef_set(np.zeros(TERMS, dtype=np.int64))}, {}, {}]
    picks = []
    for n, window in enumerate(windows):
        first = WINDOW * n * pd.SAMPLES
        word = WINDOW * n + TARGET
        if isinstance(window, Vector):
            vector = window
            samples[:, first:first + WINDOW * pd.SAMPLES] = full_range(rng, (LANES, WINDOW * pd.SAMPLES))
            position = word * pd.SAMPLES + vector.sample
            for k in range(pd.TAPS):
                samples[0][position + pd.PRECURSOR - k] = vector.operands[k]
            for i in range(pd.SOURCES):
                for k in range(pd.SOURCE_TAPS):
                    samples[1 + i][position + pd.SOURCE_PRECURSOR - k] = \
                        vector.operands[source_term(i, k)]
            coefs = vector.coefs
            picks.append((vector.case, word, [vector.sample]))
        else:
            case, streams, coefs = window
            samples[:, first:first + WINDOW * pd.SAMPLES] = streams
            picks.append((CASES.index(case), word, list(range(pd.SAMPLES))))
        # word w is computed with the set in force from cycle w + 1
        commits[0][word + 1] = coef_set(coefs)

    words = samples.reshape(LANES, cycles, pd.SAMPLES)
    zero = np.zeros((LANES, cycles), dtype=bool)
    reset = np.zeros(cycles, dtype=bool)
    out, clip, _, _ = pd.run(words, zero, reset, commits)

    vectors = []
    for n, (case, word, chosen) in enumerate(picks):
        coefs = [int(h) for h in commits[0][word + 1].taps]
        for source in commits[0][word + 1].sources:
            coefs += source.taps
        totals = []
        for j in range(pd.SAMPLES):
            operands = operands_of(samples, word * pd.SAMPLES + j)
            totals.append(sum(x * h for x, h in zip(operands, coefs)))
        value, clamped = pd.round_sat(totals)
        result = out[0][word + pd.LATENCY]
        if list(value) != list(result) or bool(clamped.any()) != bool(clip[0][word + pd.LATENCY]):
            raise SystemExit(f"ERROR seed {seed} word {word}: the operands read off the streams "
                             f"give {list(value)} clip {bool(clamped.any())}, the model's stream "
                             f"gives {list(result)} clip {bool(clip[0][word + pd.LATENCY])}")
        for j in chosen:
            operands = operands_of(samples, word * pd.SAMPLES + j)
            vectors.append((case, operands, coefs, int(result[j]), bool(clamped[j]), totals[j]))
    return vectors


def sample_rule(total):
    """The interface manual's rounding and saturation, written apart from the
    model, which must agree with it."""
    value = (total + HALF) // UNITY
    return min(max(value, pd.SAMPLE_MIN), pd.SAMPLE_MAX), not pd.SAMPLE_MIN <= value <= pd.SAMPLE_MAX


def pack(values, width):
    packed = 0
    for k, value in enumerate(values):
        packed |= (int(value) & ((1 << width) - 1)) << (width * k)
    return packed


def main():
    out_dir, first_seed = sys.argv[1], int(sys.argv[2])
    os.makedirs(out_dir, exist_ok=True)
    for number, name in enumerate(CASES):
        print(f"case {number}: {name}")
    totals = {}
    own_digits = pd.TAPS * 16 // 4
    source_digits = pd.SOURCES * pd.SOURCE_TAPS * 16 // 4
    with open(os.path.join(out_dir, "vectors.txt"), "w") as text:
        for seed in range(first_seed, first_seed + SEEDS):
            counts = {"vectors": 0, "clipped_high": 0, "clipped_low": 0, "unclipped": 0,
                      "ties": 0, "at_limits": 0}
            for case, operands, coefs, value, clipped, total in build(seed):
                expected = sample_rule(total)
                if expected != (value, clipped):
                    print(f"ERROR seed {seed} case {CASES[case]}: sum {total} gives {expected[0]} "
                          f"clip {expected[1]} by the sample rule, the model gives {value} clip {clipped}")
                    return 1
                if CASES[case] == "identity" and (value != operands[pd.PRECURSOR] or clipped):
                    print(f"ERROR seed {seed}: the identity gives {value} for {operands[pd.PRECURSOR]}")
                    return 1
                own, source = operands[:pd.TAPS], operands[pd.TAPS:]
                taps, source_taps = coefs[:pd.TAPS], coefs[pd.TAPS:]
                text.write(f"{seed} {case} {pack(own, 16):0{own_digits}x} {pack(source, 16):0{source_digits}x} "
                           f"{pack(taps, 16):0{own_digits}x} {pack(source_taps, 16):0{source_digits}x} "
                           f"{value & 0xFFFF:04x} {int(clipped)}\n")
                counts["vectors"] += 1
                counts["clipped_high"] += int(clipped and value == pd.SAMPLE_MAX)
                counts["clipped_low"] += int(clipped and value == pd.SAMPLE_MIN)
                counts["unclipped"] += int(not clipped)
                counts["ties"] += int(total % UNITY == HALF)
                counts["at_limits"] += int(total in (HIGH_LIMIT, HIGH_LIMIT + 1, LOW_LIMIT, LOW_LIMIT - 1))
            print(f"seed {seed}: " + ", ".join(f"{value} {name}" for name, value in counts.items()))
            for name, value in counts.items():
                totals[name] = totals.get(name, 0) + value

    # a seed set that misses a corner is a fault of this generator
    for name in ("clipped_high", "clipped_low", "unclipped", "ties", "at_limits"):
        if totals[name] == 0:
            print(f"ERROR vectors miss a corner: no {name}")
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
