import numpy as np

SAMPLE_RATE = 2.56e9
ADC_MAX = (1 << 13) - 1


def lane_samples(stim, cycles):
    times = (8 * np.arange(cycles, dtype=np.int64))[:, None] + 2 * np.arange(4)
    t = times.ravel()
    signal = np.zeros(t.size)
    shots = sorted(stim.get("shots", []), key=lambda shot: shot["at"])
    tau = stim.get("tau", 0)
    for shot_index, shot in enumerate(shots):
        end = shots[shot_index + 1]["at"] if shot_index + 1 < len(shots) else None
        inside = (t >= shot["at"]) if end is None else ((t >= shot["at"]) & (t < end))
        age = (t[inside] - shot["at"]).astype(float)
        ring = 1.0 - np.exp(-age / tau) if tau > 0 else np.ones(age.size)
        for tone in stim.get("tones", []):
            state = (shot["state"] >> tone["tone"]) & 1
            phase = tone["phase"][state]
            amplitude = tone["amp"] * tone.get("gain", [1.0, 1.0])[state]
            omega = 2 * np.pi * tone["freq_mhz"] * 1e6 / SAMPLE_RATE
            signal[inside] += amplitude * ring * np.cos(omega * t[inside] + 2 * np.pi * phase)
    rng = np.random.default_rng(stim.get("seed", 1))
    signal += rng.normal(0.0, stim.get("noise", 0.0), t.size)
    samples = np.clip(np.round(signal), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
    return samples.reshape(cycles, 4)


def record(case):
    cycles = case["cycles"]
    return {stim["lane"]: lane_samples(stim, cycles) for stim in case.get("adc", [])}


def word_hex(words):
    text = []
    for row in words:
        value = 0
        for j, sample in enumerate(row):
            value |= (int(sample) & 0x3FFF) << (14 * j)
        text.append(f"{value:014x}")
    return text
