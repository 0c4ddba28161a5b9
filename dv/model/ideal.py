import numpy as np

from datapath import PHASE_MASK

NCO_SCALE = ((1 << 17) - 1) / (1 << 17)
FFT_SIZE = 65536


def interpolate(points, n, interp):
    n = np.asarray(n, dtype=np.int64)
    p = n // interp
    frac = (n % interp) / interp
    e0 = points[p % len(points)].astype(float)
    e1 = points[(p + 1) % len(points)].astype(float)
    return e0 + (e1 - e0) * frac


def lane_output(model, lane_index, first_cycle, count):
    from tmg_model import phases, signed_array

    lane = model.out_lanes[lane_index]
    start = 8 * first_cycle
    total = np.zeros(8 * count)
    for pulse in lane.pulses:
        lo = max(pulse["start"], start)
        hi = min(pulse["end"], start + 8 * count - 1)
        if hi < lo:
            continue
        s = np.arange(lo, hi + 1, dtype=np.int64)
        mem = model.wave.get((lane_index, pulse["bank"]), np.zeros(4096, dtype=np.int64))
        points = mem[(16 * pulse["row"] + np.arange(4096)) % 4096]
        n = s - pulse["start"]
        scale = pulse["amp"] / 32768.0
        v_i = interpolate(signed_array(points & 0xFFFF), n, pulse["interp"]) * scale
        v_q = interpolate(signed_array(points >> 16), n, pulse["interp"]) * scale
        phase = phases(lane.frames[pulse["frame"]], s, 0, pulse.get("position"))
        theta = 2 * np.pi * phase / (PHASE_MASK + 1)
        total[lo - start:hi - start + 1] += (v_i * np.cos(theta) - v_q * np.sin(theta)) * NCO_SCALE
    return total


def error_rms(actual, ideal):
    return float(np.sqrt(np.mean((np.asarray(actual, dtype=float) - ideal) ** 2)))


def coherent_freq(bin_index):
    return (bin_index * (1 << 40) // FFT_SIZE) & PHASE_MASK


def sfdr_dbc(samples, guard=0, signals=()):
    """signals holds the bins of wanted tones beside the carrier, such as a
    crosstalk term, which are not counted as spurs."""
    x = np.asarray(samples[:FFT_SIZE], dtype=float)
    spectrum = np.abs(np.fft.rfft(x)) ** 2
    spectrum[0] = 0.0
    carrier = int(np.argmax(spectrum))
    spurs = spectrum.copy()
    spurs[max(carrier - guard, 0):carrier + guard + 1] = 0.0
    spurs[list(signals)] = 0.0
    return float(10 * np.log10(spectrum[carrier] / np.max(spurs)))


def predistort(x, taps, sources=()):
    """The predistorter in double precision over one lane's samples, without
    rounding or saturation. sources holds (aggressor samples, four taps)
    pairs, and every tap is a Q2.14 integer as in the coefficient set."""
    x = np.asarray(x, dtype=float)
    y = np.zeros(len(x))

    def ahead(v, d):
        shifted = np.zeros(len(v))
        if d >= 0:
            shifted[:len(v) - d] = v[d:]
        else:
            shifted[-d:] = v[:len(v) + d]
        return shifted

    for k, h in enumerate(taps):
        y += h * ahead(x, 4 - k)
    for a, g in sources:
        a = np.asarray(a, dtype=float)
        for k, gk in enumerate(g):
            y += gk * ahead(a, 1 - k)
    return y / (1 << 14)


def dac_output(model, lane_index, first_cycle, count):
    """The lane's words on dac_data_o in double precision: the ideal mixer
    output through the set in force over the whole span. A commit inside
    the span is not modelled here."""
    import pd

    commits = model.pd_regs.active_sets()
    # a word on dac_data_o in cycle c uses the set of the commit acting by c - 4
    inside = [k for k in commits[lane_index] if first_cycle - 4 < k <= first_cycle + count - 4]
    if inside:
        raise ValueError(f"lane {lane_index} commits in cycle {inside[0]}, inside the span")
    acting = [k for k in commits[lane_index] if k <= first_cycle - 4]
    coef = commits[lane_index][max(acting)] if acting else pd.identity()
    pad = 2
    x = lane_output(model, lane_index, first_cycle - pad, count + 2 * pad)
    sources = [(lane_output(model, s.lane, first_cycle - pad, count + 2 * pad), s.taps)
               for s in coef.sources if s.enable and s.lane < model.n_out]
    y = predistort(x, coef.taps, sources)
    return y[8 * pad:8 * (pad + count)]
