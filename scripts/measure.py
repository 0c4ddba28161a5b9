#!/usr/bin/env python3
import argparse
import json
import os
import random
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "encoder"))

import adc  # noqa: E402
import ideal  # noqa: E402
import pd  # noqa: E402
import tmg_asm  # noqa: E402
from tmg_model import Model  # noqa: E402

RUNNER = os.path.join(ROOT, "dv", "run_case.py")
WINDOW = 64

FEEDBACK_TARGET = 48
WAKE_FIGURE = 4
# the specification's known limit: the fifth to eighth of simultaneous wakes
# issue within 8 cycles
WAKE_LIMIT = 8
SFDR_TARGET = 90.0
ERROR_TARGET = 1.5
# odd bins visit every phase of the 65,536-point record, and round
# frequencies (100, 500 and 800 MHz) only a few, which concentrates the spurs
PURITY_BINS = (1031, 2560, 9001, 12800, 17011, 20480, 25013, 29009)
PURITY_START = 200
SHARE_CONFIGS = ("A", "B", "C", "D", "E")
SHARE_CYCLES = 100_000
# simulations at once, to stay within a make -j3 share of the machine
SHARE_JOBS = 3


class Unmeasured(Exception):
    pass


def verdict(ok):
    return "PASS" if ok else "FAIL"


def run_case(source, work):
    os.makedirs(work, exist_ok=True)
    log = os.path.join(work, "run.log")
    with open(log, "w") as handle:
        status = subprocess.run([sys.executable, RUNNER, source, "--out", work], cwd=ROOT,
                                stdout=handle, stderr=subprocess.STDOUT).returncode
    if not os.path.exists(os.path.join(work, "dac_seen.txt")):
        raise Unmeasured(f"{source}: no DAC capture, see {log}")
    return status == 0, log


def read_hex(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle.read().split()]


def dac_seen(work):
    seen = {}
    with open(os.path.join(work, "dac_seen.txt")) as handle:
        for line in handle:
            lane, time, word = line.split()[:3]
            seen[(int(lane), int(time, 16))] = int(word, 16)
    return seen


def word_samples(word):
    values = [(word >> (16 * j)) & 0xFFFF for j in range(8)]
    return [v - 0x10000 if v & 0x8000 else v for v in values]


# feedback

def feedback_header(lanes, tones, window):
    text = ["start 64", "lanes " + " ".join(f"L{k}" for k in lanes), "shift r0 8"]
    text += [f"disc r0.t{k} ci -1 cq 0 th 0" for k in tones]
    text += ["env flat lane " + ",".join(f"L{k}" for k in lanes)
             + " row 0 len 64 shape const i 0.5 q 0",
             f"weights w0 lane r0 row 0 len {window} tones 0-7 wi 1.0 wq 0",
             "stim r0 seed 5 noise 2.0 tau 20"]
    text += [f"stim r0.t{k} freq {25 * (k + 1)} MHz amp 800 phase0 0 phase1 0.5" for k in tones]
    return text


def shot_thread(delays, period, window, first, share):
    """Thread 7 acquires, branches on the result and plays at M + D, shot by
    shot on lanes 0 to 7 in turn."""
    lanes = range(8)
    text = feedback_header(lanes, [3], window)
    text += [f"run {first + period * len(delays) + 200}",
             f"shot r0 at {first} state t3=1",
             f"thread t7 share {share}/64", "        tabs 256",
             "        frame r0.t3 freq 100 MHz phase 0 at T+0"]
    text += [f"        frame L{k}.f0 freq 100 MHz phase 0 at T+1" for k in lanes]
    text.append(f"        tabs {first}")
    for k, delay in enumerate(delays):
        text += [f"shot{k}:  acquire r0 tones 3 weights w0 at T+0 len {window} nowake",
                 f"        br r0.t3 == 1 -> play{k}",
                 f"        play L{k % 8}.f0 env flat amp 0.3 at M+{delay}",
                 f"        jmp next{k}",
                 f"play{k}:  play L{k % 8}.f0 env flat amp 0.9 at M+{delay}",
                 f"next{k}:  tadd {period}"]
    text.append("        halt")
    return text


def busy_case(delays, period, window=24, first=300):
    """Thread 7 acquires, branches on the result and plays at M + D, shot by
    shot on lanes 0 to 7 in turn, while threads 0 to 6 run ALU loops."""
    text = shot_thread(delays, period, window, first, 8)
    for t in range(7):
        text.append(f"thread t{t} share 8/64 start busy")
    text += ["busy:   add r1 r1 1", "        add r2 r2 r1", "        xor r3 r3 r2",
             "        jmp busy"]
    return "\n".join(text) + "\n"


def wake_case(delays, period, window=40, first=300, wait_all=False):
    """One window on tones 0 to 7 wakes threads 0 to 7 in one cycle, shot by
    shot; thread k plays on lane k at M + D after its result branch. With
    wait_all, thread 0 takes its own result as an event and runs wait before
    its branch like the others, which is the slowest of eight wakes."""
    lanes = range(8)
    text = feedback_header(lanes, lanes, window)
    text += [f"run {first + period * len(delays) + 200}",
             f"shot r0 at {first} state 0xff",
             "thread t0 share 8/64" + (" wake on r0.t0" if wait_all else ""),
             "        tabs 256"]
    text += [f"        frame r0.t{k} freq {25 * (k + 1)} MHz phase 0 at T+{k}" for k in lanes]
    text += ["        frame L0.f0 freq 100 MHz phase 0 at T+0",
             f"        tabs {first}", f"        mov r4 {8 * delays[0]}",
             f"        mov r5 {len(delays)}",
             f"again0: acquire r0 tones 0-7 weights w0 at T+0 len {window}"
             + ("" if wait_all else " nowake")]
    if wait_all:
        text.append("        wait")
    text += ["        br r0.t0 == 1 -> play0",
             "        play L0.f0 env flat amp 0.3 at M+r4", "        jmp next0",
             "play0:  play L0.f0 env flat amp 0.9 at M+r4",
             "next0:  sub r4 r4 8", f"        tadd {period}", "        sub r5 r5 1",
             "        bne r5 r0 again0", "        halt"]
    for k in range(1, 8):
        text += [f"thread t{k} share 8/64 wake on r0.t{k}", "        tabs 256",
                 f"        frame L{k}.f0 freq 100 MHz phase 0 at T+0",
                 f"        mov r4 {8 * delays[0]}",
                 f"again{k}: wait", f"        br r0.t{k} == 1 -> play{k}",
                 f"        play L{k}.f0 env flat amp 0.3 at M+r4", "        sub r4 r4 8",
                 f"        jmp again{k}",
                 f"play{k}:  play L{k}.f0 env flat amp 0.9 at M+r4", "        sub r4 r4 8",
                 f"        jmp again{k}"]
    return "\n".join(text) + "\n"


def spent_case(share, delays, period, phases, window=24, first=300):
    """Threads 0 to 6 (share 8 each) run ALU loops. Thread 7 acquires,
    branches on the result and plays at M + D. With a share, it is woken by
    its timer at the end of the window and spends the whole share on ALU
    bundles before its branch sleeps, so the result wakes it with c = s. Each
    delay is tried at as many phases of the share window, on lanes 0 to 7 in
    turn."""
    lanes = range(8)
    shots = [delay for delay in delays for _ in range(phases)]
    text = feedback_header(lanes, [3], window)
    text += [f"run {first + period * len(shots) + 200}",
             f"shot r0 at {first} state t3=1",
             f"thread t7 share {share}/64" + (" wake on timer" if share else ""),
             f"        tabs {first}"]
    for k, delay in enumerate(shots):
        text.append(f"shot{k}:  acquire r0 tones 3 weights w0 at T+0 len {window} nowake")
        if share:
            text += [f"        timer at T+{window}", "        wait"]
            text += ["        add r1 r1 1"] * share
        text += [f"        br r0.t3 == 1 -> play{k}",
                 f"        tadd {period} || play L{k % 8}.f0 env flat amp 0.3 at M+{delay}",
                 f"        jmp shot{k + 1}",
                 f"play{k}:  tadd {period} || play L{k % 8}.f0 env flat amp 0.9 at M+{delay}"]
    text.append(f"shot{len(shots)}: halt")

    # thread 0 sets the frames, since thread 7 may get no slot beside them
    text += ["thread t0 share 8/64", "        tabs 256",
             "        frame r0.t3 freq 100 MHz phase 0 at T+0"]
    text += [f"        frame L{k}.f0 freq 100 MHz phase 0 at T+1" for k in lanes]
    text.append("        jmp busy")
    for t in range(1, 7):
        text.append(f"thread t{t} share 8/64 start busy")
    text += ["busy:   add r1 r1 1", "        add r2 r2 r1", "        xor r3 r3 r2",
             "        jmp busy"]
    return "\n".join(text) + "\n"


def shot_status(work, shots):
    """shots: list of (lane, m, delay). A shot passes when the model has its
    pulse on time and the DAC matches the model over the pulse's words."""
    seen = dac_seen(work)
    expected = {}
    status = []
    failed_lanes = set()
    for lane, m, delay in shots:
        if lane in failed_lanes:
            status.append(("not judged", None))
            continue
        if lane not in expected:
            expected[lane] = read_hex(os.path.join(work, "expected", f"dac{lane}.hex"))
        start = m + 8 * delay
        words = [start + 8 * j for j in range(8)]
        want = [expected[lane][w // 8] if w // 8 < len(expected[lane]) else 0 for w in words]
        got = [seen.get((lane, w)) for w in words]
        if not any(want):
            failed_lanes.add(lane)
            status.append(("late in the model", None))
        elif want != got:
            failed_lanes.add(lane)
            status.append(("late or wrong in the design", None))
        else:
            first = next(w for w, value in zip(words, got) if value)
            status.append(("on time", (first - m) // 8))
    return status


def smallest_passing(results):
    """results: (delay, ok, figure) in decreasing delay. The figure is the
    last one before the first failure."""
    best = None
    for delay, ok, figure in results:
        if not ok:
            break
        best = (delay, figure)
    return best


def sweep_busy(work, delays):
    """(delay, on time, figure) for one shot a delay, on lanes 0 to 7 in turn."""
    with open(os.path.join(work, "expected", "expected.json")) as handle:
        branches = [b for b in json.load(handle)["branches"] if b["op"] == "brr"]
    shots = [(k % 8, b["m"], delays[k]) for k, b in enumerate(branches[:len(delays)])]
    if len(shots) < len(delays):
        raise Unmeasured(f"{work}: {len(shots)} result branches for {len(delays)} shots")
    status = shot_status(work, shots)
    return [(delays[k], s[0] == "on time", s[1]) for k, s in enumerate(status)]


def sweep_wake8(work, delays):
    with open(os.path.join(work, "expected", "expected.json")) as handle:
        branches = [b for b in json.load(handle)["branches"] if b["op"] == "brr"]
    by_thread = {}
    for b in branches:
        by_thread.setdefault(b["thread"], []).append(b)
    results = []
    per_lane = {lane: shot_status(work, [(lane, b["m"], delays[k])
                                         for k, b in enumerate(by_thread.get(lane, []))])
                for lane in range(8)}
    for k, delay in enumerate(delays):
        marks = [per_lane[lane][k] if k < len(per_lane[lane]) else ("missing", None)
                 for lane in range(8)]
        passed = all(mark[0] == "on time" for mark in marks)
        figure = max(mark[1] for mark in marks) if passed else None
        results.append((delay, passed, figure))
    return results


def sweep_phases(phases):
    """A delay passes when its shots at every phase are on time, and its
    figure is the latest of them."""
    def sweep(work, delays):
        shots = sweep_busy(work, [delay for delay in delays for _ in range(phases)])
        results = []
        for k, delay in enumerate(delays):
            group = shots[k * phases:(k + 1) * phases]
            passed = all(ok for _, ok, _ in group)
            results.append((delay, passed, max(f for _, _, f in group) if passed else None))
        return results
    return sweep


FEEDBACK_TITLES = {"busy": "feedback with all eight threads busy",
                   "wake8": "feedback for the last of eight simultaneous wakes",
                   "wake8wait": "feedback for the last of eight simultaneous wakes that each "
                                "run wait and brr",
                   "spent": "feedback of a woken thread without share, shares summing to 56",
                   "spent-full": "feedback of a woken thread that has spent its share, shares "
                                 "summing to 64"}


def measure_feedback(out, cases):
    """cases: name -> (text, delays, sweep). Prints one line a case and returns
    whether each met the target, and its figure."""
    works = {}
    for name, (text, _, _) in cases.items():
        works[name] = os.path.join(out, name)
        os.makedirs(works[name], exist_ok=True)
        with open(os.path.join(out, f"{name}.tmg"), "w") as handle:
            handle.write(text)
    with ThreadPoolExecutor(2) as pool:
        runs = {name: pool.submit(run_case, os.path.join(out, f"{name}.tmg"), works[name])
                for name in cases}
        for name in runs:
            runs[name].result()

    ok = True
    figures = {}
    for name, (_, delays, sweep) in cases.items():
        results = sweep(works[name], delays)
        best = smallest_passing(results)
        lines = [f"M + {d}: " + (f"on time, {f} cycles" if p else "fails")
                 for d, p, f in results]
        with open(os.path.join(out, f"{name}_sweep.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        title = FEEDBACK_TITLES[name]
        if best is None:
            print(f"{title}: no delay from {delays[0]} down is on time, target at most "
                  f"{FEEDBACK_TARGET} cycles: FAIL")
            ok = False
            continue
        delay, figure = best
        first_fail = next((d for d, p, _ in results if not p), None)
        passed = figure <= FEEDBACK_TARGET
        ok &= passed
        figures[name] = figure
        bound = (f"first failing M + {first_fail}" if first_fail is not None
                 else "on time at every delay tried")
        print(f"{title}: {figure} cycles from the last ADC word to the first DAC word "
              f"(smallest on-time delay M + {delay} words, {bound}), "
              f"target at most {FEEDBACK_TARGET}: {verdict(passed)}")
    return ok, figures


def feedback(out):
    period = 112
    delays = list(range(64, 23, -1))
    ok, figures = measure_feedback(out, {
        "busy": (busy_case(delays, period), delays, sweep_busy),
        "wake8": (wake_case(delays, period), delays, sweep_wake8),
        "wake8wait": (wake_case(delays, period, wait_all=True), delays, sweep_wake8)})
    print(f"figure: {figures.get('busy', 'none')} cycles with every thread busy, "
          f"{figures.get('wake8', 'none')} for the last of eight simultaneous wakes, "
          f"{figures.get('wake8wait', 'none')} for the last of eight that each run wait "
          f"and brr (target at most {FEEDBACK_TARGET})")
    return ok


# thread 7 holds no share beside seven busy threads of 8 (56 in all), or
# spends a share of 8 (64 in all). a period of 201 cycles moves each shot 9
# cycles further into the share window, so eight shots meet every phase
# modulo 8, and leaves the spending thread a whole window after its last
# charged bundle.
SPENT_PERIOD = 201
SPENT_PHASES = 8
SPENT_TABLES = {"spent": (0, list(range(80, 64, -4)) + list(range(64, 27, -1))),
                "spent-full": (8, list(range(128, 63, -2)))}


def feedback_spent(out, name):
    share, delays = SPENT_TABLES[name]
    text = spent_case(share, delays, SPENT_PERIOD, SPENT_PHASES)
    ok, figures = measure_feedback(out, {name: (text, delays, sweep_phases(SPENT_PHASES))})
    print(f"figure: {figures.get(name, 'none')} cycles for a woken thread with c = s and "
          f"shares summing to {56 + share}, the latest of {SPENT_PHASES} window phases "
          f"(target at most {FEEDBACK_TARGET})")
    return ok


# purity

# the second pass plays the same tones through the own taps that make
# pd-worth fits to its modelled line, on every lane, and lane 0 also cancels
# lane 1 with that fit's crosstalk term
PURITY_SOURCES = {0: 1}
# the taps lift the tones by up to 7.5 dB, so each tone is scaled until its
# predistorted peak, onset and end included, is 0.98 of full scale. no
# sample may clip, because the double-precision model does not saturate, and
# the margin of some 650 LSB covers the rounding of the mixer and the filter.
PURITY_PEAK = 0.98
# each tone starts at a zero crossing, since one that starts at its crest
# makes the taps overshoot by half the step (1.56 of it for a 40 MHz tone)
PURITY_PHASE = 0.25
# the taps reach 4 samples ahead and 11 back, so the tones of the second pass
# run 8 words before and after the captured record, which must see none of
# their onset or end
PURITY_SETTLE = 8


def purity_case(bins, amplitudes=None, phase=0, setup=(), settle=0):
    """With settle, each tone starts that many words before the captured
    record and ends as many after it."""
    lanes = range(len(bins))
    amplitudes = amplitudes or [1.0] * len(bins)
    first = PURITY_START - settle
    length = 8 * 4096
    text = ["start 64", f"run {first + 2 * 4096 + 2 * settle + 64}",
            "lanes " + " ".join(f"L{k}" for k in lanes),
            "env flat lane " + ",".join(f"L{k}" for k in lanes)
            + f" row 0 interp 16 len {length} shape const i 1.0 q 0"]
    text += list(setup)
    text += ["thread t0 share 64/64", f"        tabs {first}"]
    for lane, index in zip(lanes, bins):
        mhz = index * 2560.0 / ideal.FFT_SIZE
        text.append(f"        frame L{lane}.f0 freq {mhz!r} MHz phase {phase!r} at T+0")
    for offset in (0, 4096):
        text += [f"        play L{lane}.f0 env flat amp {amplitude!r} at T+{offset}"
                 for lane, amplitude in zip(lanes, amplitudes)]
    if settle:
        text += [f"        play L{lane}.f0 env flat amp {amplitude!r} at T+8192 "
                 f"len {8 * 2 * settle}" for lane, amplitude in zip(lanes, amplitudes)]
    text.append("        halt")
    return "\n".join(text) + "\n"


def unit_tone(index, phase, settle):
    """A tone as the case plays it, with a word of silence before and after
    it, as the fraction of full scale that the mixer gives at amp 1.0."""
    n = np.arange(8 * (2 * 4096 + 2 * settle))
    tone = np.cos(2 * np.pi * (index * n / ideal.FFT_SIZE + phase)) * ideal.NCO_SCALE
    silence = np.zeros(pd.SAMPLES)
    return np.concatenate((silence, tone, silence))


def q1_15(value):
    return min(int(np.floor(value * 32768)), 32767) / 32768


def purity_sets(bins):
    """The pd lines of the second pass, each lane's set and each lane's
    amplitude."""
    _, _, own, _, crosstalk = pd_design()
    lanes = range(len(bins))
    sets = {lane: pd.CoefSet(own) for lane in lanes}
    for victim, source in PURITY_SOURCES.items():
        sets[victim] = pd.CoefSet(own, [pd.Source(True, source, crosstalk), pd.Source()])
    setup = [f"pd L{lane} taps " + " ".join(str(h) for h in own) for lane in lanes]
    setup += [f"pd L{victim} src1 lane L{source} on g " + " ".join(str(g) for g in crosstalk)
              for victim, source in PURITY_SOURCES.items()]
    setup.append("pd commit " + ",".join(f"L{lane}" for lane in lanes))

    tones = [unit_tone(index, PURITY_PHASE, PURITY_SETTLE) for index in bins]
    amplitudes = {}
    for lane in lanes:
        if lane not in PURITY_SOURCES:
            peak = np.max(np.abs(ideal.predistort(tones[lane], own)))
            amplitudes[lane] = q1_15(PURITY_PEAK / peak)
    for victim, source in PURITY_SOURCES.items():
        if source in PURITY_SOURCES:
            raise ValueError(f"lane {source} is both a source and a victim")
        term = ideal.predistort(np.zeros_like(tones[victim]), [0] * pd.TAPS,
                                [(amplitudes[source] * tones[source], crosstalk)])
        peak = np.max(np.abs(ideal.predistort(tones[victim], own)))
        amplitudes[victim] = q1_15((PURITY_PEAK - np.max(np.abs(term))) / peak)
    return setup, sets, [amplitudes[lane] for lane in lanes]


def tone_dbfs(samples, index):
    spectrum = np.abs(np.fft.rfft(np.asarray(samples[:ideal.FFT_SIZE], dtype=float)))
    return 20 * np.log10(2 * spectrum[index] / ideal.FFT_SIZE / 32768)


def purity_pass(out, name, title, text, sets=None):
    """One simulation of the tones, each lane's capture against the
    double-precision model with the set in force. sets gives the set that
    every lane must hold from the start, or None for the identity."""
    work = os.path.join(out, name)
    source = os.path.join(out, f"{name}.tmg")
    os.makedirs(out, exist_ok=True)
    with open(source, "w") as handle:
        handle.write(text)
    matched, log = run_case(source, work)
    if not matched:
        print(f"note: the capture differs from the bit-accurate model, see {log}")

    with open(os.path.join(work, "case.json")) as handle:
        case = json.load(handle)
    model = Model(case, adc.record(case)).run()
    commits = model.pd_regs.active_sets()
    for lane in range(len(PURITY_BINS)):
        wanted = pd.identity() if sets is None else sets[lane]
        held = commits[lane].get(0, pd.identity())
        if held.pack() != wanted.pack() or any(cycle > 0 for cycle in commits[lane]):
            raise Unmeasured(f"lane {lane} does not hold the intended set from the start")
    model.dac()
    clipped = [lane for lane, cycles in model.clips.items() if cycles]
    if clipped:
        raise Unmeasured("the bit-accurate model clips on lanes "
                         + ", ".join(str(lane) for lane in clipped))

    seen = dac_seen(work)
    words = ideal.FFT_SIZE // 8
    ok = True
    worst_sfdr, worst_error = None, None
    print(title)
    print(f"{'lane':>4} {'MHz':>10} {'amp':>8} {'dBFS':>6} {'SFDR dBc':>9} {'error LSB rms':>14}")
    for lane, index in enumerate(PURITY_BINS):
        captured = []
        for w in range(words):
            word = seen.get((lane, 8 * (PURITY_START + w)))
            if word is None:
                raise Unmeasured(f"lane {lane}: DAC word {PURITY_START + w} not captured")
            captured += word_samples(word)
        captured = np.array(captured, dtype=float)
        reference = ideal.dac_output(model, lane, PURITY_START, words)
        if not np.any(captured) or not np.any(reference):
            raise Unmeasured(f"lane {lane}: no tone captured")
        sources = [PURITY_BINS[s.lane] for s in (sets[lane].sources if sets else ())
                   if s.enable]
        sfdr = ideal.sfdr_dbc(captured, signals=sources)
        error = ideal.error_rms(captured, reference)
        passed = sfdr >= SFDR_TARGET and error <= ERROR_TARGET
        ok &= passed
        worst_sfdr = sfdr if worst_sfdr is None else min(worst_sfdr, sfdr)
        worst_error = error if worst_error is None else max(worst_error, error)
        amplitude = model.out_lanes[lane].pulses[0]["amp"] / 32768
        print(f"{lane:>4} {index * 2560.0 / ideal.FFT_SIZE:>10.4f} {amplitude:>8.5f} "
              f"{tone_dbfs(captured, index):>6.2f} {sfdr:>9.2f} {error:>14.3f}")
        for other in sources:
            level = tone_dbfs(captured, other) - tone_dbfs(captured, index)
            print(f"     lane {lane} carries the {other * 2560.0 / ideal.FFT_SIZE:.4f} MHz "
                  f"tone at {level:.1f} dBc through its crosstalk term, which the model "
                  "holds too and the SFDR leaves out")
    print(f"{title}: SFDR at least {SFDR_TARGET} dBc and error at most {ERROR_TARGET} LSB rms "
          f"on every tone: {verdict(ok)}")
    return ok, worst_sfdr, worst_error


def purity(out):
    setup, sets, amplitudes = purity_sets(PURITY_BINS)
    victims = ", ".join(f"lane {victim} cancelling lane {source}"
                        for victim, source in PURITY_SOURCES.items())
    passes = [("tones", "identity set", purity_case(PURITY_BINS), None),
              ("tones_pd", f"line equalizer with a crosstalk term on {victims}",
               purity_case(PURITY_BINS, amplitudes=amplitudes, phase=PURITY_PHASE, setup=setup,
                           settle=PURITY_SETTLE),
               sets)]
    ok = True
    for name, title, text, wanted in passes:
        try:
            passed, sfdr, error = purity_pass(out, name, title, text, wanted)
        except (Unmeasured, OSError, ValueError, KeyError) as error:
            print(f"{title}: cannot measure: {error}: FAIL")
            print(f"figure: {title}, not measured")
            ok = False
            continue
        ok &= passed
        print(f"figure: {title}, SFDR at least {sfdr:.1f} dBc (target 90), error at most "
              f"{error:.2f} LSB rms (target {ERROR_TARGET}) on {len(PURITY_BINS)} tones")
    return ok


# share

def sim_command():
    command = os.environ.get("TMG_SIM")
    if command:
        return shlex.split(command)
    rule = "print-sim: ; @echo $(SIM) $(call SIM_RANDOM_START,$(TOP))"
    done = subprocess.run(["make", "-s", "--no-print-directory", f"--eval={rule}", "print-sim"],
                          cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0 or not done.stdout.strip():
        raise Unmeasured("cannot get the simulator command from the Makefile")
    return shlex.split(done.stdout.strip())


def share_run(config, out):
    log = os.path.join(out, f"sim_{config}.log")
    command = sim_command() + ["-f", "dv/tb/tb.f", "--top", "tb", "+test=share_target",
                               f"+share_config={config}", f"+out={out}"]
    with open(log, "w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT).returncode
    with open(log, errors="replace") as handle:
        passed = any(line.strip() == "PASS" for line in handle)
    if status != 0 or not passed:
        raise Unmeasured(f"share run {config} failed, see {log}")
    return os.path.join(out, f"issue_{config}.txt")


def read_issues(path):
    loops, timers, issues = {}, {}, []
    start = end = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "#":
                if fields[1] == "loop":
                    loops[int(fields[2])] = int(fields[3])
                elif fields[1] == "timer":
                    timers[int(fields[2])] = tuple(int(f) for f in fields[3:6])
                elif fields[1] == "start":
                    start = int(fields[2])
                elif fields[1] == "end":
                    end = int(fields[2])
                continue
            issues.append(tuple(int(f) for f in fields))
    if start is None or end is None or not issues:
        raise Unmeasured(f"{path}: issue log incomplete")
    return loops, timers, np.array(issues, dtype=np.int64), start, end


def window_counts(issues, thread, first, count, phase=0):
    cycles = issues[issues[:, 1] == thread, 0] - first - phase
    cycles = cycles[(cycles >= 0) & (cycles < WINDOW * count)]
    return np.bincount(cycles // WINDOW, minlength=count)


def share_check(config, path, figures):
    loops, timers, issues, start, end = read_issues(path)
    # skip two windows after the start so that the shares are in force
    first = (start // WINDOW + 3) * WINDOW
    count = -(-SHARE_CYCLES // WINDOW)
    if first + WINDOW * count > end:
        raise Unmeasured(f"{path}: log shorter than {SHARE_CYCLES} cycles")
    ok = True
    worst = []
    for thread, share in sorted(loops.items()):
        counts = window_counts(issues, thread, first, count)
        short = int(np.sum(counts < share))
        ok &= short == 0
        figures["windows"] += count
        figures["short"] += short
        worst.append(f"t{thread} {share}/{int(counts.min())}"
                     + (f" ({short} windows short)" if short else ""))
    if loops:
        phases_ok = [all(window_counts(issues, t, first, count - 1, p).min() >= s
                         for t, s in loops.items()) for p in range(WINDOW)]
        print(f"share {config}: {count} windows from cycle {first}, share/fewest issues in a "
              "window: " + ", ".join(worst) + f": {verdict(ok)}")
        if not ok and any(phases_ok):
            print(f"  note: the bound holds for windows shifted by "
                  f"{[p for p, good in enumerate(phases_ok) if good][:8]} cycles")

    # the k-th issue after an event shared by n threads
    latencies = {}
    for thread, (event, step, pc) in sorted(timers.items()):
        mine = issues[(issues[:, 1] == thread) & (issues[:, 2] == pc), 0]
        while event + step < end - 64:
            after = mine[mine >= event]
            if after.size == 0:
                raise Unmeasured(f"thread {thread}: no issue after the event at {event}")
            latencies.setdefault(event, []).append((int(after[0] - event), thread))
            event += step
    if timers:
        if not latencies:
            raise Unmeasured(f"{path}: no wake measured")
        wakes = 0
        over = []
        worst = {}
        for event, items in sorted(latencies.items()):
            for rank, (latency, thread) in enumerate(sorted(items), 1):
                wakes += 1
                key = (len(items), rank)
                figures["ranks"][key] = max(figures["ranks"].get(key, 0), latency)
                group = "first" if rank <= 4 else "later"
                limit = WAKE_FIGURE if group == "first" else WAKE_LIMIT
                if latency > worst.get(group, (-1,))[0]:
                    worst[group] = (latency, thread, event, rank, len(items))
                if latency > limit:
                    over.append((event, thread, rank, latency))
        passed = not over
        ok &= passed
        for group, (latency, thread, event, rank, size) in sorted(worst.items()):
            figures[group] = max(figures.get(group, 0), latency)
            title = ("first to fourth" if group == "first" else "fifth to eighth")
            limit = WAKE_FIGURE if group == "first" else WAKE_LIMIT
            print(f"share {config}: {wakes} wakes, event to first dispatch of the {title} of "
                  f"simultaneous wakes at most {latency} cycles (thread {thread}, issue {rank} of "
                  f"{size} at cycle {event}), {'target' if group == 'first' else 'known limit'} "
                  f"within {limit}: {verdict(latency <= limit)}")
        if over:
            print(f"  {len(over)} wakes over, the first: " + ", ".join(
                f"thread {t} issue {r} {lat} cycles after cycle {e}" for e, t, r, lat in over[:4]))
    return ok


def share(out):
    os.makedirs(out, exist_ok=True)
    with ThreadPoolExecutor(SHARE_JOBS) as pool:
        paths = list(pool.map(lambda c: share_run(c, out), SHARE_CONFIGS))
    ok = True
    figures = {"windows": 0, "short": 0, "ranks": {}}
    for config, path in zip(SHARE_CONFIGS, paths):
        ok &= share_check(config, path, figures)
    print(f"share: {verdict(ok)}")
    ranks = figures["ranks"]
    sizes = sorted({size for size, _ in ranks})
    if not sizes or min(sizes) > 4:
        raise Unmeasured("no wake with four or fewer at once")
    few = max(v for (size, _), v in ranks.items() if size <= 4)
    many = ", ".join(f"{ranks[(size, rank)]}" for size in sizes if size > 4
                     for rank in range(1, size + 1))
    together = max(s for s in sizes if s <= 4)
    print(f"figure: {figures['short']} of {figures['windows']} thread windows below share; "
          f"event to first dispatch at most {few} cycles with up to {together} wakes at "
          f"once (target {WAKE_FIGURE}); eight at once: {many} cycles for the first to eighth "
          f"(target {WAKE_FIGURE}, known limit {WAKE_LIMIT} for the fifth to eighth)")
    return ok


# share of threads that run loops. thread 0 runs a counted loop of two to
# four bundles, beside busy threads in loops of one to three bundles or
# halted ones, and after each count it takes tnow and an acquisition whose
# record carries the dispatch cycle of the tnow to the result stream. the mix
# gives every thread a loop drawn from a fixed seed.
LOOP_WINDOWS = 100
LOOP_LEAD = 3
MIX_WINDOWS = -(-SHARE_CYCLES // WINDOW)
MIX_SEED = 7
LOOP_ORG = 64
BUSY_ORG = 512
MIX_ORG = 64
MIX_SPACING = 32
# words from the tnow to its acquisition
ACQUIRE_LEAD = 64
FILLERS = ("add r2 r2 1", "xor r3 r3 r2")
BUSY = ("add r4 r4 1", "xor r5 r5 r4")
STRAIGHT_LENGTH = 400
RUNNING = 1
HALTED = 4
# cycles before the end of the log after which an acquisition may have no
# record yet
RECORD_DRAIN = 200
TIME_MASK = (1 << 48) - 1


def loop_thread(thread, share, body, **info):
    """body: code lines, the first under the thread's label."""
    name = f"t{thread}"
    lines = [f"thread {name} share {share}/64 start {name}", f"org {info.pop('org')}",
             f"{name}: {body[0]}"] + [f"        {line}" for line in body[1:]]
    return {"thread": thread, "share": share, "lines": lines, "state": RUNNING} | info


def counted(thread, share, org, length, count, acquire=True):
    """A loop of length bundles run count times. Its bne is predicted taken, so
    only the exit is mispredicted."""
    name = f"t{thread}"
    body = [f"mov r1 {count}", f"{name}_loop: sub r1 r1 1", *FILLERS[:length - 2],
            f"bne r1 0 {name}_loop"]
    if acquire:
        body += [f"{name}_exit: tnow 0",
                 f"jmp {name} || acquire r0 tones 0 row 0 at T+{ACQUIRE_LEAD} len 1 nowake"]
        info = {"tnow": f"{name}_exit", "iteration": count * length + 3}
    else:
        body.append(f"{name}_exit: jmp {name}")
        info = {}
    return loop_thread(thread, share, body, org=org, exit=f"{name}_exit", **info)


def closed(thread, share, org, length):
    return loop_thread(thread, share, [*BUSY[:length - 1], f"jmp t{thread}"], org=org)


def endless(thread, share, org, length):
    """r1 counts down from zero, so the loop ends after 2^32 turns."""
    body = ["sub r1 r1 1", *FILLERS[:length - 2], f"bne r1 0 t{thread}"]
    return loop_thread(thread, share, body, org=org)


def straight(thread, share, org):
    body = [f"add r{1 + k % 8} r{1 + (k + 3) % 8} {1 + k % 7}" for k in range(STRAIGHT_LENGTH)]
    return loop_thread(thread, share, body + [f"jmp t{thread}"], org=org)


def halted(thread, org):
    return loop_thread(thread, 0, ["halt"], org=org) | {"state": HALTED}


def loop_org(aligned):
    """The org of thread 0's code, so that its loop starts on an even bundle or
    an odd one."""
    return LOOP_ORG - 1 if aligned else LOOP_ORG


ALIGNMENT = {True: "even", False: "odd"}


def loop_configs(build):
    threads = tmg_asm.BUILDS[build]["n_thr"]
    busy_threads = range(1, threads)
    # shares of the busy threads beside thread 0 at 50
    spare = [(64 - 50) // len(busy_threads) + (k < (64 - 50) % len(busy_threads))
             for k in range(len(busy_threads))]
    configs = []

    def add(name, title, first, others, windows=LOOP_WINDOWS):
        configs.append({"name": name, "title": title, "build": build, "windows": windows,
                        "threads": [first] + others})

    for share in (50, 64):
        for length in (2, 3, 4):
            for aligned in (True, False):
                for busy in (1, 2, 3):
                    count = 256 if share == 64 else 200
                    others = [closed(t, spare[k] if share == 50 else 0, BUSY_ORG + 8 * t, busy)
                              for k, t in enumerate(busy_threads)]
                    add(f"s{share}-l{length}-{ALIGNMENT[aligned]}-b{busy}",
                        f"share {share}, {length}-bundle loop from an {ALIGNMENT[aligned]} "
                        f"bundle, beside {busy}-bundle loops",
                        counted(0, share, loop_org(aligned), length, count), others)
    for length in (2, 3, 4):
        for aligned in (True, False):
            add(f"s64-l{length}-{ALIGNMENT[aligned]}-alone",
                f"share 64, {length}-bundle loop from an {ALIGNMENT[aligned]} bundle, the other "
                "threads halted",
                counted(0, 64, loop_org(aligned), length, 300),
                [halted(t, BUSY_ORG + 8 * t) for t in busy_threads])
    add("s50-straight-b1", "share 50 in straight-line code, beside 1-bundle loops",
        straight(0, 50, LOOP_ORG),
        [closed(t, spare[k], BUSY_ORG + 8 * t, 1) for k, t in enumerate(busy_threads)])
    configs.append(mix_config(build, threads))
    return configs


def mix_config(build, threads):
    rng = random.Random(MIX_SEED + threads)
    cuts = sorted(rng.randint(0, 64) for _ in range(threads - 1))
    shares = [b - a for a, b in zip([0] + cuts, cuts + [64])]
    members = []
    for t, share in enumerate(shares):
        org = MIX_ORG + MIX_SPACING * t + rng.randint(0, 7)
        kind = rng.choice(("closed", "endless", "counted"))
        if kind == "closed":
            members.append(closed(t, share, org, rng.randint(1, 4)))
        elif kind == "endless":
            members.append(endless(t, share, org, rng.randint(2, 4)))
        else:
            members.append(counted(t, share, org, rng.randint(2, 4), rng.randint(20, 120),
                                   acquire=False))
    title = f"{threads} threads in loops drawn from seed {MIX_SEED + threads}, shares summing to 64"
    return {"name": "mix", "title": title, "build": build, "windows": MIX_WINDOWS,
            "threads": members}


def loop_program(config):
    text = [f"build {config['build']}"]
    for member in config["threads"]:
        text += member["lines"]
    return "\n".join(text) + "\n"


def loop_prepare(config, out):
    """Encodes the configuration into the program file of the testbench, and
    returns its cycles and labels."""
    name = config["name"]
    text = loop_program(config)
    with open(os.path.join(out, f"{name}.tmg"), "w") as handle:
        handle.write(text)
    try:
        case = tmg_asm.assemble(text)
    except tmg_asm.AsmError as error:
        raise Unmeasured(f"{name}: {error}") from None
    cycles = WINDOW * (LOOP_LEAD + config["windows"] + 1)
    with open(os.path.join(out, f"{name}.program"), "w") as handle:
        for address, word in enumerate(case["imem"]):
            if word is not None:
                handle.write(f"bundle {address:x} {word}\n")
        for write in case["regs"]:
            if "cycle" not in write:
                handle.write(f"reg {write['addr']:x} {write['value']:x}\n")
        handle.write(f"cycles {cycles}\n")
    return cycles, case["labels"]


def loop_batch(names, out, build, index):
    """One simulation runs the programs of names in turn, each from a reset."""
    programs = os.path.join(out, f"batch{index}.txt")
    with open(programs, "w") as handle:
        for name in names:
            handle.write(f"{os.path.join(out, name + '.program')} "
                         f"{os.path.join(out, name + '.issues')}\n")
    size = tmg_asm.BUILDS[build]
    params = [f"-GN_OUT={size['n_out']}", f"-GN_RO={size['n_ro']}",
              f"-GN_THR={size['n_thr']}", f"-GIMEM_DEPTH={size['imem_depth']}"]
    log = os.path.join(out, f"batch{index}.log")
    command = sim_command() + ["-f", "dv/tb/tb.f", "--top", "tb"] + params + [
        "+test=share_target", f"+programs={programs}"]
    with open(log, "w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT).returncode
    with open(log, errors="replace") as handle:
        passed = any(line.strip() == "PASS" for line in handle)
    if status != 0 or not passed:
        raise Unmeasured(f"share run of {', '.join(names)} failed, see {log}")


def read_loop_log(path):
    issues, marks, records = [], {}, []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != "#":
                issues.append(tuple(int(f) for f in fields))
            elif fields[1] == "record":
                records.append(int(fields[2], 16))
            elif fields[1] in ("start", "end"):
                marks[fields[1]] = int(fields[2])
            else:
                marks[fields[1]] = int(fields[2], 16)
    missing = {"start", "end", "state", "thread_fault", "ro_fault"} - set(marks)
    if missing:
        raise Unmeasured(f"{path}: no {', '.join(sorted(missing))} in the log")
    return np.array(issues, dtype=np.int64).reshape(-1, 3), marks, records


def not_ready(mine, branch, exit_pc, first, count):
    """Windows in which the thread waits for the right path after the
    mispredicted exit of its loop: from the dispatch of the branch to that
    of the exit bundle."""
    cycles, pcs = mine[:, 0], mine[:, 2]
    branches = cycles[pcs == branch]
    skipped = np.zeros(count, dtype=bool)
    for end in cycles[pcs == exit_pc]:
        before = branches[branches <= end]
        begin = before[-1] if before.size else end
        low, high = (begin - first) // WINDOW, (end - first) // WINDOW
        skipped[max(low, 0):max(min(high + 1, count), 0)] = True
    return skipped


def loop_check(config, path, labels):
    issues, marks, records = read_loop_log(path)
    name = config["name"]
    start, end = marks["start"], marks["end"]
    first = (start // WINDOW + LOOP_LEAD) * WINDOW
    count = config["windows"]
    if first + WINDOW * count > end:
        raise Unmeasured(f"{path}: log shorter than {count} windows")
    if marks["thread_fault"] or marks["ro_fault"]:
        raise Unmeasured(f"{name}: thread faults {marks['thread_fault']:x}, readout faults "
                         f"{marks['ro_fault']:x}")
    issues = issues[(issues[:, 0] >= start) & (issues[:, 0] < end)]
    threads = {}
    for member in config["threads"]:
        t = member["thread"]
        state = (marks["state"] >> (4 * t)) & 0xF
        if state != member["state"]:
            raise Unmeasured(f"{name}: thread {t} ends in state {state}, not {member['state']}")
        mine = issues[issues[:, 1] == t]
        result = {"share": member["share"], "rate": None}
        if member["share"]:
            counts = window_counts(issues, t, first, count)
            skipped = np.zeros(count, dtype=bool)
            if "exit" in member:
                exit_pc = labels[member["exit"]]
                skipped = not_ready(mine, exit_pc - 1, exit_pc, first, count)
            judged = counts[~skipped]
            if judged.size == 0:
                raise Unmeasured(f"{name}: thread {t} has no window without a loop exit")
            result |= {"fewest": int(judged.min()), "short": int(np.sum(judged < member["share"])),
                       "judged": int(judged.size)}
        if "tnow" in member:
            result["rate"] = tnow_rate(name, member, mine, labels, records, end)
        threads[t] = result
    return threads


def tnow_rate(name, member, mine, labels, records, end):
    """Bundles a window from one tnow to the next, with each tnow's dispatch
    cycle taken from its record and checked against the dispatch log."""
    t = member["thread"]
    logged = mine[mine[:, 2] == labels[member["tnow"]], 0]
    seen = sorted(((r & TIME_MASK) >> 3) - ACQUIRE_LEAD for r in records
                  if (r >> 56) & 0x7 == t)
    expected = [int(c) for c in logged if c < end - RECORD_DRAIN]
    if seen[:len(expected)] != expected or not set(seen) <= set(int(c) for c in logged):
        raise Unmeasured(f"{name}: thread {t}: tnow dispatches {expected[:4]} in the log, "
                         f"{seen[:4]} from the records")
    if len(seen) < 2:
        return (len(seen), None)
    return (len(seen), member["iteration"] * (len(seen) - 1) * WINDOW / (seen[-1] - seen[0]))


def loop_line(config, threads):
    parts = []
    for t, result in sorted(threads.items()):
        if result["share"]:
            parts.append(f"t{t} {result['share']}/{result['fewest']}"
                         + (f" ({result['short']} of {result['judged']} windows short)"
                            if result["short"] else ""))
    rate = threads[0]["rate"]
    if rate:
        records, value = rate
        parts.append(f"{value:.1f} a window from tnow to tnow over {records - 1} turns"
                     if value else f"{records} tnow records, too few for a rate")
    ok = all(not r["share"] or r["short"] == 0 for r in threads.values())
    return ok, f"{config['name']}: {config['title']}: " + ", ".join(parts) + f": {verdict(ok)}"


def loop_figures(build, results):
    def fewest(name):
        return results[name][0]["fewest"]

    def rate(name):
        value = results[name][0]["rate"]
        return f"{value[1]:.1f}" if value and value[1] else "none"

    lines = []
    if build == "large":
        lines.append(
            "case A (thread 0 at 50 in a 2-bundle loop of 200, seven 1-bundle loops at 2): "
            f"fewest {fewest('s50-l2-even-b1')} of 50 in a window with the loop from an even "
            f"bundle, {fewest('s50-l2-odd-b1')} from an odd one ({rate('s50-l2-even-b1')} and "
            f"{rate('s50-l2-odd-b1')} a window from tnow to tnow)")
    lines.append(
        "case B (thread 0 alone at 64 in a 2-bundle loop of 300): fewest "
        f"{fewest('s64-l2-even-alone')} of 64 from an even bundle, "
        f"{fewest('s64-l2-odd-alone')} from an odd one ({rate('s64-l2-even-alone')} and "
        f"{rate('s64-l2-odd-alone')} a window from tnow to tnow), and beside 3-bundle loops "
        f"at share 0 fewest {fewest('s64-l2-even-b3')} and {fewest('s64-l2-odd-b3')}")
    matrix = [name for name in results if name not in ("mix", "s50-straight-b1")]
    short = [name for name in matrix if not all(
        not r["share"] or r["short"] == 0 for r in results[name].values())]
    worst = {share: min(fewest(name) for name in matrix
                        if results[name][0]["share"] == share) for share in (50, 64)}
    lines.append(
        f"{len(short)} of {len(matrix)} loop configurations short (loops of 2 to 4 bundles "
        "from even and odd bundles at shares 50 and 64, beside loops of 1 to 3 bundles or "
        f"halted threads), thread 0 fewest {worst[50]} of 50 and {worst[64]} of 64")
    mix = results["mix"]
    windows = sum(r["judged"] for r in mix.values() if r["share"])
    missed = sum(r["short"] for r in mix.values() if r["share"])
    lines.append(
        f"mix over {MIX_WINDOWS * WINDOW:,} cycles with shares summing to 64: {missed} of "
        f"{windows:,} thread windows short, share/fewest "
        + " ".join(f"t{t} {r['share']}/{r['fewest']}" for t, r in sorted(mix.items())
                   if r["share"]))
    lines.append(f"straight-line code at 50: fewest {fewest('s50-straight-b1')}")
    return lines


def share_loops(out, build):
    os.makedirs(out, exist_ok=True)
    configs = loop_configs(build)
    prepared = {config["name"]: loop_prepare(config, out) for config in configs}

    # the longest runs first, each to the batch with the fewest cycles
    batches = [[0, []] for _ in range(SHARE_JOBS)]
    for name in sorted(prepared, key=lambda name: -prepared[name][0]):
        batch = min(batches, key=lambda batch: batch[0])
        batch[0] += prepared[name][0]
        batch[1].append(name)
    with ThreadPoolExecutor(SHARE_JOBS) as pool:
        list(pool.map(lambda item: loop_batch(item[1][1], out, build, item[0]),
                      enumerate(batches)))

    ok = True
    results = {}
    for config in configs:
        name = config["name"]
        results[name] = loop_check(config, os.path.join(out, f"{name}.issues"),
                                   prepared[name][1])
        passed, line = loop_line(config, results[name])
        ok &= passed
        print(line)
    print(f"share-loops ({build} build): every thread at its share in every window: "
          f"{verdict(ok)}")
    for line in loop_figures(build, results):
        print(f"figure: {line}")
    return ok


# predistortion worth. the requirements give no figure, so the target passes
# when the predistorter lowers both residuals.
SAMPLE_RATE = 2560.0
FULL_SCALE_RMS = 32768 / np.sqrt(2)
LINE_PRECURSOR = 0.10
LINE_POLE = 0.25
ECHO = 0.10
ECHO_DELAY = 7
LINE_LENGTH = 64
COUPLING = 0.03
COUPLING_TAPS = 6
DESIGN_BAND = 1000.0
DESIGN_POINTS = 512
PULSE_SIGMA = 5.0
PULSE_DRAG = 0.5
PULSE_CARRIERS = (100, 200, 300, 400, 500, 600, 700, 800, 900)
PULSE_SLOT = 256
PULSE_AMPLITUDE = 0.40
TONES = tuple(50 + 60 * k for k in range(16))
TONE_PEAK = 0.30
TONE_SAMPLES = 8192
TONE_RAMP = 64
PD_LEAD = 16


def line_lowpass():
    n = np.arange(LINE_LENGTH)
    response = (1 - LINE_PRECURSOR) * (1 - LINE_POLE) * LINE_POLE ** np.maximum(n - 1, 0.0)
    response[0] = LINE_PRECURSOR
    return response


def line_response():
    lowpass = line_lowpass()
    response = lowpass.copy()
    response[ECHO_DELAY:] += ECHO * lowpass[:-ECHO_DELAY]
    return response / (1 + ECHO)


def coupling_response():
    lowpass = line_lowpass()[:COUPLING_TAPS]
    return COUPLING * (lowpass - np.concatenate(([0.0], lowpass[:-1])))


def frequency_response(taps, first, freqs):
    omega = 2 * np.pi * np.asarray(freqs) / SAMPLE_RATE
    return np.exp(-1j * np.outer(omega, np.arange(len(taps)) + first)) @ np.asarray(taps, float)


def least_squares(line, first, count, target, freqs):
    """Real taps t(first) to t(first + count - 1) that bring the line times
    their response closest to the target over the frequencies."""
    omega = 2 * np.pi * freqs / SAMPLE_RATE
    basis = line[:, None] * np.exp(-1j * np.outer(omega, np.arange(count) + first))
    taps, _, _, _ = np.linalg.lstsq(np.vstack([basis.real, basis.imag]),
                                    np.concatenate([target.real, target.imag]), rcond=None)
    return taps


def q2_14(taps):
    coef = np.round(np.asarray(taps) * pd.UNITY).astype(np.int64)
    if coef.min() < -(1 << 15) or coef.max() >= 1 << 15:
        raise Unmeasured(f"a least-squares tap lies outside Q2.14: {coef.tolist()}")
    return [int(c) for c in coef]


def pd_design():
    freqs = np.linspace(0.0, DESIGN_BAND, DESIGN_POINTS)
    line = frequency_response(line_response(), 0, freqs)
    cursor = int(np.argmax(line_response()))
    own = least_squares(line, -pd.PRECURSOR, pd.TAPS,
                        np.exp(-2j * np.pi * freqs * cursor / SAMPLE_RATE), freqs)
    own_coef = q2_14(own)

    # the source samples are the aggressor's mixer words, which reach its
    # line through its own rounded taps, so the crosstalk term cancels both
    aggressor = frequency_response(np.array(own_coef) / pd.UNITY, -pd.PRECURSOR, freqs)
    coupled = frequency_response(coupling_response(), 0, freqs) * aggressor
    crosstalk = least_squares(line, -pd.SOURCE_PRECURSOR, pd.SOURCE_TAPS, -coupled, freqs)
    return cursor, own, own_coef, crosstalk, q2_14(crosstalk)


def pulse_train():
    t = np.arange(PULSE_SLOT) - PULSE_SLOT / 2
    sigma = PULSE_SIGMA * SAMPLE_RATE / 1000
    envelope = np.exp(-t ** 2 / (2 * sigma ** 2))
    envelope = np.where(np.abs(t) <= 4 * sigma, envelope, 0.0)
    quadrature = PULSE_DRAG * SAMPLE_RATE / 1000 * t / sigma ** 2 * envelope
    slots = []
    for mhz in PULSE_CARRIERS:
        theta = 2 * np.pi * mhz / SAMPLE_RATE * np.arange(PULSE_SLOT)
        slots.append(envelope * np.cos(theta) - quadrature * np.sin(theta))
    train = np.concatenate(slots)
    return np.round(PULSE_AMPLITUDE * 32767 * train / np.max(np.abs(train))).astype(np.int64)


def multitone():
    n = np.arange(TONE_SAMPLES)
    count = len(TONES)
    total = sum(np.cos(2 * np.pi * mhz / SAMPLE_RATE * n + np.pi * k * k / count)
                for k, mhz in enumerate(TONES))
    ramp = 0.5 - 0.5 * np.cos(np.pi * np.arange(TONE_RAMP) / TONE_RAMP)
    total[:TONE_RAMP] *= ramp
    total[-TONE_RAMP:] *= ramp[::-1]
    return np.round(TONE_PEAK * 32767 * total / np.max(np.abs(total))).astype(np.int64)


def pd_streams(victim, aggressor, sets):
    """Runs the bit-exact model on lane 0 (victim) and lane 1 (aggressor)
    from reset, with the sets committed at cycle 2, and returns each lane's
    predistorted samples aligned with its input samples."""
    words = -(-max(len(victim), len(aggressor)) // pd.SAMPLES) + 2 * PD_LEAD
    samples = np.zeros((2, words * pd.SAMPLES), dtype=np.int64)
    start = PD_LEAD * pd.SAMPLES
    samples[0, start:start + len(victim)] = victim
    samples[1, start:start + len(aggressor)] = aggressor
    cycles = words + pd.LATENCY
    stream = np.zeros((2, cycles, pd.SAMPLES), dtype=np.int64)
    stream[:, :words] = samples.reshape(2, words, pd.SAMPLES)
    reset = np.zeros(cycles, dtype=bool)
    reset[0] = True
    commits = [{2: sets[0]}, {2: sets[1]}]
    out, clip, _, _ = pd.run(stream, np.zeros((2, cycles), dtype=bool), reset, commits)
    if clip.any():
        raise Unmeasured(f"{int(clip.sum())} predistorted words clipped, the stimulus "
                         "leaves too little headroom")
    return samples, out[:, pd.LATENCY:].reshape(2, -1)[:, :samples.shape[1]]


def far_end(own, aggressor):
    line = line_response()
    total = np.convolve(own, line)[:len(own)]
    if aggressor is not None:
        total = total + np.convolve(aggressor, coupling_response())[:len(own)]
    return total


def level(values):
    rms = float(np.sqrt(np.mean(np.square(values))))
    return rms, 20 * np.log10(max(rms, 1e-12) / FULL_SCALE_RMS)


def rounding(name, taps, design, double, exact, double_out, exact_out, span):
    coefficients, _ = level((double - design)[span])
    output, _ = level((exact - double)[span])
    at_pd, _ = level((exact_out - double_out)[span])
    print(f"{name:<7} {taps}: Q2.14 rounding moves the far end by {coefficients:.3f} LSB rms, "
          f"output rounding by {output:.3f} LSB rms ({at_pd:.3f} at the predistorter output)")


def pd_worth(out):
    os.makedirs(out, exist_ok=True)
    cursor, own, own_coef, crosstalk, xt_coef = pd_design()
    identity = pd.identity()
    own_set = pd.CoefSet(own_coef)
    xt_set = pd.CoefSet(own_coef, [pd.Source(True, 1, xt_coef), pd.Source()])
    line = line_response()
    print(f"line: pre-cursor {LINE_PRECURSOR}, pole {LINE_POLE}, echo {ECHO} after "
          f"{ECHO_DELAY} samples, gain one at DC, main cursor at sample {cursor}, "
          f"{20 * np.log10(abs(frequency_response(line, 0, [500.0])[0])):.2f} dB at 500 MHz, "
          f"{20 * np.log10(abs(frequency_response(line, 0, [DESIGN_BAND])[0])):.2f} dB at "
          f"{DESIGN_BAND:.0f} MHz")
    print("coupling path: " + " ".join(f"{c:.5f}" for c in coupling_response()))
    print("own taps h0 to h15: " + " ".join(str(c) for c in own_coef))
    print("crosstalk taps g1_0 to g1_3: " + " ".join(str(c) for c in xt_coef))

    signals = {"pulses": pulse_train(), "tones": multitone()}
    ok = True
    worst_exact = 0.0
    figures = {}
    print(f"{'signal':<7} {'residual':<20} {'condition':<42} {'LSB rms':>9} {'dBFS':>8}")
    for name, signal in signals.items():
        silent = np.zeros_like(signal)
        start = PD_LEAD * pd.SAMPLES
        span = slice(start, start + len(signal) + 4 * pd.SAMPLES)

        # line: the victim plays and the aggressor is silent
        rows = []
        samples, plain = pd_streams(signal, silent, [identity, identity])
        ideal_far = np.concatenate(([0.0] * cursor, samples[0, :-cursor]))
        rows.append(("without predistortion", far_end(plain[0], None)))
        design = ideal.predistort(samples[0], own * pd.UNITY)
        rows.append(("least-squares taps, double precision", far_end(design, None)))
        double = ideal.predistort(samples[0], own_coef)
        rows.append(("Q2.14 taps, double precision", far_end(double, None)))
        _, exact = pd_streams(signal, silent, [own_set, identity])
        rows.append(("Q2.14 taps, bit-exact model", far_end(exact[0], None)))
        worst_exact = max(worst_exact, float(np.max(np.abs(exact[0] - double))))
        line_levels = []
        for condition, values in rows:
            rms, dbfs = level((values - ideal_far)[span])
            line_levels.append(rms)
            print(f"{name:<7} {'far-end error':<20} {condition:<42} {rms:>9.2f} {dbfs:>8.1f}")
        rounding(name, "own taps", rows[1][1], rows[2][1], rows[3][1], double, exact[0], span)

        # crosstalk: the aggressor plays and the victim is silent
        rows = []
        samples, plain = pd_streams(silent, signal, [identity, identity])
        rows.append(("without predistortion", far_end(plain[0], plain[1])))
        _, own_only = pd_streams(silent, signal, [own_set, own_set])
        rows.append(("own taps, no crosstalk term", far_end(own_only[0], own_only[1])))
        design = ideal.predistort(samples[0], own_coef, [(samples[1], crosstalk * pd.UNITY)])
        rows.append(("least-squares term, double precision", far_end(design, own_only[1])))
        double = ideal.predistort(samples[0], own_coef, [(samples[1], xt_coef)])
        rows.append(("Q2.14 term, double precision", far_end(double, own_only[1])))
        _, exact = pd_streams(silent, signal, [xt_set, own_set])
        rows.append(("Q2.14 term, bit-exact model", far_end(exact[0], exact[1])))
        worst_exact = max(worst_exact, float(np.max(np.abs(exact[0] - double))))
        if not np.array_equal(exact[1], own_only[1]):
            raise Unmeasured("the aggressor's own output changed with the victim's set")
        xt_levels = []
        for condition, values in rows:
            rms, dbfs = level(values[span])
            xt_levels.append(rms)
            print(f"{name:<7} {'aggressor at victim':<20} {condition:<42} {rms:>9.2f} "
                  f"{dbfs:>8.1f}")
        rounding(name, "crosstalk term", rows[2][1], rows[3][1], rows[4][1], double, exact[0],
                 span)
        aggressor_rms, _ = level(far_end(own_only[1], None)[span])
        print(f"{name:<7} aggressor's own far end {aggressor_rms:.1f} LSB rms, residual at the "
              f"victim {20 * np.log10(aggressor_rms / xt_levels[-1]):.1f} dB below it")

        line_gain = 20 * np.log10(line_levels[0] / line_levels[-1])
        xt_gain = 20 * np.log10(xt_levels[1] / xt_levels[-1])
        passed = line_levels[-1] < line_levels[0] and xt_levels[-1] < xt_levels[1]
        ok &= passed
        figures[name] = (line_levels[0], line_levels[-1], line_gain,
                         xt_levels[1], xt_levels[-1], xt_gain)
        print(f"{name}: far-end error {line_levels[0]:.1f} to {line_levels[-1]:.2f} LSB rms "
              f"({line_gain:.1f} dB lower), aggressor at the victim {xt_levels[1]:.1f} to "
              f"{xt_levels[-1]:.2f} LSB rms ({xt_gain:.1f} dB lower): {verdict(passed)}")

    # the sample rule rounds to nearest, so with no clip every sample of the
    # bit-exact model lies within half an LSB of the double-precision filter
    rounding_ok = worst_exact <= 0.5
    ok &= rounding_ok
    print(f"bit-exact model against the double-precision filter with the same taps: at most "
          f"{worst_exact:.3f} LSB apart, within 0.5: {verdict(rounding_ok)}")
    print(f"pd-worth: both residuals lower with the predistorter: {verdict(ok)}")
    print("figure: " + "; ".join(
        f"{name} far-end error {a:.1f} to {b:.2f} LSB rms ({c:.1f} dB lower), aggressor at the "
        f"victim {d:.1f} to {e:.2f} LSB rms ({f:.1f} dB lower)"
        for name, (a, b, c, d, e, f) in figures.items()) + " (no figure in the requirements)")
    return ok


def main(argv):
    parser = argparse.ArgumentParser(description="measure a target of the requirements")
    parser.add_argument("target", choices=("feedback", "feedback-spent", "feedback-spent-full",
                                           "purity", "share", "share-loops",
                                           "share-loops-small", "pd-worth"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build"))
    args = parser.parse_args(argv)
    out = os.path.abspath(os.path.join(args.out, args.target))
    try:
        ok = {"feedback": feedback,
              "feedback-spent": lambda out: feedback_spent(out, "spent"),
              "feedback-spent-full": lambda out: feedback_spent(out, "spent-full"),
              "purity": purity, "share": share,
              "share-loops": lambda out: share_loops(out, "large"),
              "share-loops-small": lambda out: share_loops(out, "small"),
              "pd-worth": pd_worth}[args.target](out)
    except (Unmeasured, OSError, ValueError, KeyError) as error:
        print(f"{args.target}: cannot measure: {error}: FAIL")
        print("figure: not measured")
        print("FAIL")
        return 1
    print(verdict(ok))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
