import math

import numpy as np

PHASE_BITS = 40
PHASE_MASK = (1 << PHASE_BITS) - 1
TIME_MASK = (1 << 48) - 1
NCO_MAX = (1 << 17) - 1
KD = 51472
RECIP = [0] + [math.floor((1 << 15) / n + 0.5) for n in range(1, 17)]


def round_away(x):
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


SINE_TABLE = np.array(
    [round_away(NCO_MAX * math.sin(2 * math.pi * (k + 0.5) / 2048)) for k in range(512)],
    dtype=np.int64,
)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(x, bits):
    low = -(1 << (bits - 1))
    return np.clip(x, low, -low - 1)


def nco(theta):
    theta = np.asarray(theta, dtype=np.int64) & PHASE_MASK
    quadrant = (theta >> 38) & 3
    index = (theta >> 29) & 511
    rest = theta & ((1 << 29) - 1)
    d = (rest >> 13) - (1 << 15)
    e = (d * KD) >> 16
    s0 = SINE_TABLE[index]
    c0 = SINE_TABLE[511 - index]
    sinq = np.clip(s0 + ((c0 * e + (1 << 23)) >> 24), -NCO_MAX, NCO_MAX)
    cosq = np.clip(c0 - ((s0 * e + (1 << 23)) >> 24), -NCO_MAX, NCO_MAX)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cosq, -sinq, -cosq], sinq)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [sinq, cosq, -sinq], -cosq)
    return cos, sin


def frame_phase(state, samples):
    freq, phase, t_ref = state
    delta = (np.asarray(samples, dtype=np.int64).astype(np.uint64) - np.uint64(t_ref)) & np.uint64(TIME_MASK)
    product = delta * np.uint64(freq & PHASE_MASK)
    return ((product + np.uint64(phase)) & np.uint64(PHASE_MASK)).astype(np.int64)


def interpolate(points, n, interp):
    n = np.asarray(n, dtype=np.int64)
    p = n // interp
    r = n % interp
    weight = r * RECIP[interp]
    size = len(points)
    e0 = points[p % size]
    e1 = points[(p + 1) % size]
    return e0 + (((e1 - e0) * weight + (1 << 14)) >> 15)


def scale(v, amplitude):
    return sat((v * amplitude + (1 << 14)) >> 15, 16)


def mix_sum(terms):
    return sat((terms + (1 << 16)) >> 17, 16)


def demod_word(x, cos, sin):
    d_i = (np.sum(x * cos, axis=-1) + (1 << 15)) >> 16
    d_q = (np.sum(-x * sin, axis=-1) + (1 << 15)) >> 16
    return d_i, d_q


def freq_word(mhz):
    return round(mhz * 1e6 / 2.56e9 * (1 << 40)) & PHASE_MASK


def phase_word(turns):
    return round(turns * (1 << 40)) & PHASE_MASK


def discriminate(value_i, value_q, ci, cq, threshold):
    return int(ci * value_i + cq * value_q >= threshold * (1 << 16))
