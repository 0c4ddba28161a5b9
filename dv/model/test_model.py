import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "encoder"))

import adc  # noqa: E402
import datapath as dp  # noqa: E402
import ideal  # noqa: E402
import pd  # noqa: E402
import pd_cases  # noqa: E402
import pd_regs  # noqa: E402
import sched  # noqa: E402
import stream  # noqa: E402
import tmg_asm  # noqa: E402
import timeline  # noqa: E402
import tmg_model  # noqa: E402


# an output lane's time runs this far ahead of the timebase, so an entry
# moved by it keeps its lane cycles and its DAC words come 5 cycles later
AHEAD = tmg_model.LANE_AHEAD
DELAY = pd.LATENCY


def set_loads(model, loads):
    model.timeline = timeline.Timeline(loads)
    model.lane_timeline = timeline.Timeline(loads, AHEAD)


def empty_model():
    case = {"cycles": 64, "imem": [], "regs": [{"addr": 0x028, "value": 0xFF}]}
    return tmg_model.Model(case)


def entry(op, t, seq, **fields):
    base = {"op": op, "t": t, "lane": 0, "thread": 0, "seq": seq, "dispatch_lb": -1002,
            "insert": -1000, "margin": 100}
    base.update(fields)
    return base


def play(t, seq, frame=0, length=64, amp=32767, row=0, interp=1):
    return entry("play", t, seq, frame=frame, length=length, amp=amp, row=row, interp=interp)


def run_lane(entries):
    model = empty_model()
    lane = model.out_lanes[0]
    lane.entries = entries
    model.process_output(lane)
    return model, lane


# frames and phase

def test_closed_form_phase():
    state = (1 << 30, 1 << 38, 100)
    assert dp.frame_phase(state, [612])[0] == (1 << 38) + (1 << 39)
    assert dp.frame_phase(state, [100 - 1024])[0] == (1 << 38)


def test_closed_form_equals_accumulator():
    rng = np.random.default_rng(3)
    freq, phase, t_ref = int(rng.integers(1 << 40)), int(rng.integers(1 << 40)), 17
    running = phase
    for s in range(t_ref, t_ref + 300):
        assert dp.frame_phase((freq, phase, t_ref), [s])[0] == running
        running = (running + freq) & dp.PHASE_MASK


def test_freq_change_continuity():
    lane = tmg_model.Lane(0, 16)
    lane.apply_frame(entry("frame", 40, 0, frame=2, freq=12345678901, phase=77))
    before = tmg_model.phases(lane.frames[2], [1000])[0]
    lane.apply_frame(entry("freq", 1000, 1, frame=2, freq=999))
    after = tmg_model.phases(lane.frames[2], [999, 1000, 1001])
    assert after[1] == before
    assert after[2] == (before + 999) & dp.PHASE_MASK
    assert after[0] == (77 + 12345678901 * 959) & dp.PHASE_MASK


def test_vz_exact_add():
    lane = tmg_model.Lane(0, 16)
    lane.apply_frame(entry("frame", 0, 0, frame=1, freq=3 << 28, phase=5))
    old = tmg_model.phases(lane.frames[1], [200, 201])
    lane.apply_frame(entry("vz", 200, 1, frame=1, step=(1 << 40) - 7))
    new = tmg_model.phases(lane.frames[1], [199, 200, 201])
    assert new[0] == (5 + (3 << 28) * 199) & dp.PHASE_MASK
    assert list(new[1:]) == [(p - 7) & dp.PHASE_MASK for p in old]


# nco

def test_nco_quadrant_edges():
    cos, sin = dp.nco([0, 1 << 38, 2 << 38, 3 << 38, (1 << 38) - 1])
    assert list(cos) == [131071, 0, -131071, 0, 0]
    assert list(sin) == [0, 131071, 0, -131071, 131071]


def test_nco_hand_values():
    assert dp.SINE_TABLE[0] == 201 and dp.SINE_TABLE[1] == 603 and dp.SINE_TABLE[511] == 131071
    e = (-32768 * 51472) >> 16
    assert e == -25736
    sinq = 603 + ((131070 * e + (1 << 23)) >> 24)
    cosq = 131070 - ((603 * e + (1 << 23)) >> 24)
    assert (sinq, cosq) == (402, 131071)
    cos, sin = dp.nco([1 << 29, (1 << 39) + (1 << 29)])
    assert (cos[0], sin[0]) == (131071, 402)
    assert (cos[1], sin[1]) == (-131071, -402)


def test_nco_accuracy():
    theta = np.arange(0, 1 << 40, (1 << 40) // 100003, dtype=np.int64)
    cos, sin = dp.nco(theta)
    angle = 2 * np.pi * theta / (1 << 40)
    assert np.max(np.abs(cos - 131071 * np.cos(angle))) < 2.0
    assert np.max(np.abs(sin - 131071 * np.sin(angle))) < 2.0


# envelope, amplitude, mixing

def test_recip_table():
    assert dp.RECIP[1:] == [32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641, 3277,
                            2979, 2731, 2521, 2341, 2185, 2048]


def test_interpolation_l3():
    points = np.array([100, -200, 0], dtype=np.int64)
    assert list(dp.interpolate(points, [0, 1, 2, 3], 3)) == [100, 0, -100, -200]


def test_amplitude_saturation():
    assert dp.scale(np.int64(-32768), -32768) == 32767
    assert dp.scale(np.int64(32767), -32768) == -32767
    assert dp.scale(np.int64(-32767), 32767) == -32766


def test_mix_rounding():
    terms = np.array([1 << 16, (1 << 16) - 1, -(1 << 16), -(1 << 16) - 1, 1 << 33, -(1 << 33)])
    assert list(dp.mix_sum(terms)) == [1, 0, 0, -1, 32767, -32768]


# slots and collisions

def test_slot_end_and_start_in_one_word():
    model, lane = run_lane([play(0, 0, frame=1, length=800), play(8, 1, frame=4, length=52),
                            play(60, 2, frame=4, length=20)])
    assert [p["slot"] for p in lane.pulses] == [0, 1, 1]
    assert not lane.faults["COLLISION"]


def test_third_pulse_collision():
    model, lane = run_lane([play(AHEAD, 0, length=800), play(AHEAD + 8, 1, length=200),
                            play(AHEAD + 100, 2)])
    assert len(lane.pulses) == 2
    assert lane.faults["COLLISION"] and lane.fault_cycles == [12]
    assert model.muted(lane, 12) and not model.muted(lane, 11)


def test_spacing_rule():
    model, lane = run_lane([play(0, 0, length=8), play(16, 1)])
    assert lane.faults["COLLISION"] and len(lane.pulses) == 1
    model, lane = run_lane([play(0, 0, length=8), play(32, 1)])
    assert not lane.faults["COLLISION"] and len(lane.pulses) == 2


def test_third_change_in_word():
    vz = [entry("vz", 8 + k, 1 + k, frame=0, step=1 << 30) for k in range(2)]
    model, lane = run_lane([play(0, 0, length=100)] + vz)
    assert not lane.faults["COLLISION"]
    vz = [entry("vz", 8 + k, 1 + k, frame=0, step=1 << 30) for k in range(3)]
    model, lane = run_lane([play(8, 0, length=100)] + vz)
    assert lane.faults["COLLISION"]
    assert len(lane.frames[0]) == 3


def test_release_burst_rule():
    model = empty_model()
    entries = [entry("vz", 800, k, frame=0, step=1) for k in range(9)]
    model.release(entries)
    assert [bool(e.get("late")) for e in entries] == [False] * 8 + [True]


def test_single_pulse_output():
    model = empty_model()
    model.wave[(0, 0)] = np.full(4096, 16384, dtype=np.int64)
    model.run_cycle = 0
    model.start_threads()
    lane = model.out_lanes[0]
    lane.entries = [play(AHEAD + 11, 0, length=4, amp=32767)]
    model.process_output(lane)
    assert not model.dac(0, 3)[0].any()
    words = model.dac(DELAY, 3)[0]
    u = (16384 * 32767 + (1 << 14)) >> 15
    expected = [0] * 11 + [(u * 131071 + (1 << 16)) >> 17] * 4 + [0] * 9
    assert list(words.ravel()) == expected


# readout

def readout_model(x, weights, shift, disc=(1, 0, 0)):
    case = {"cycles": 64, "imem": [], "regs": [
        {"addr": 0x200, "value": shift}, {"addr": 0x210, "value": disc[0] & 0xFFFF},
        {"addr": 0x214, "value": disc[1] & 0xFFFF}, {"addr": 0x218, "value": disc[2]}]}
    record = np.zeros((64, 4), dtype=np.int64)
    record[10:10 + len(x)] = x
    model = tmg_model.Model(case, {0: record})
    model.weights[0] = np.zeros((1024, 8), dtype=np.int64)
    for k, (w_i, w_q) in enumerate(weights):
        model.weights[0][5 + k, 0] = ((w_q & 0xFFFF) << 16) | (w_i & 0xFFFF)
    model.start_threads()
    model.threads[0].outstanding[(0, 0)] = 1
    window = {"lane_index": 0, "w0": 80, "m": 80 + 8 * (len(x) - 1), "length": len(x),
              "mask": 1, "wrow": 5, "thread": 0, "nowake": 0}
    model.result(30, window)
    return model.records[0]


def test_readout_accumulation():
    record = readout_model([[100] * 4, [-50] * 4], [(2, 1), (-3, 4)], 1)
    d0 = (400 * 131071 + (1 << 15)) >> 16
    d1 = (-200 * 131071 + (1 << 15)) >> 16
    assert (d0, d1) == (800, -400)
    acc_i = d0 * 2 + d1 * -3
    acc_q = d0 * 1 + d1 * 4
    assert (record["i"], record["q"]) == (acc_i >> 1, acc_q >> 1)
    assert record["m"] == 88


def test_discriminator_equality():
    assert dp.discriminate(65536, 0, 1, 0, 1) == 1
    assert dp.discriminate(65535, 0, 1, 0, 1) == 0
    assert dp.discriminate(0, -3, 0, -1, 0) == 1
    record = readout_model([[100] * 4], [(16, 0)], 0, disc=(5, 0, 0))
    assert record["i"] == 800 * 16 and record["bit"] == 1
    record = readout_model([[100] * 4], [(16, 0)], 0, disc=(-5, 0, 0))
    assert record["bit"] == 0


# scheduling

def test_share_rule():
    scheduler = sched.Scheduler([16, 48])
    picks = [scheduler.pick({0, 1}) for _ in range(640)]
    for w in range(10):
        window = picks[64 * w:64 * w + 64]
        assert window.count(0) >= 16 and window.count(1) >= 48
    assert sched.owed_count(16, 40) == 11


def test_sleeping_thread_keeps_share():
    scheduler = sched.Scheduler([48, 16])
    picks = [scheduler.pick({0} if cycle < 40 else {0, 1}) for cycle in range(64)]
    assert picks[40] == 1
    assert picks[40:].count(1) >= 12


def test_fresh_wake_first():
    scheduler = sched.Scheduler([32, 32])
    assert scheduler.pick({0, 1}, woken={0, 1}, fresh={1}) == 1
    assert scheduler.pick({0, 1}, woken={0, 1}) == 0


def test_spent_wake_after_owed():
    scheduler = sched.Scheduler([1, 1, 8, 32])
    assert [scheduler.pick(eligible) for eligible in ({0, 1, 2, 3}, {1, 2, 3}, {2, 3}, {3})] \
        == [0, 1, 2, 3]
    assert scheduler.charged == [1, 1, 1, 1]

    # k = 4, thread 3 is owed 3 and beats both spent woken threads
    assert scheduler.pick({0, 1, 3}, woken={0, 1}) == 3

    # k = 5, thread 2 is below its share but not owed
    assert scheduler.pick({0, 2}, woken={0}) == 0

    # k = 6, pointer at 1, lowest spent woken thread first
    assert scheduler.pick({0, 1, 2}, woken={0, 1}) == 0
    assert scheduler.pick({1, 2}) == 2

    # k = 8, pointer at 3, thread 0 would win class 7
    assert scheduler.pick({0, 1}, woken={1}) == 1
    assert scheduler.charged == [1, 1, 2, 2]
    assert scheduler.pointer == 2


def test_fresh_spent_wake_in_spare_slots():
    scheduler = sched.Scheduler([1, 31, 30])
    assert scheduler.pick({0, 1, 2}) == 0

    # k = 1, two spare slots, a fresh spent wake beats owed and woken threads
    assert scheduler.pick({0, 1, 2}, woken={0, 2}, fresh={0}) == 0
    assert scheduler.pick({0, 1, 2}, woken={0, 1}, fresh={0, 1}) == 1
    assert scheduler.pick({0, 1, 2}, woken={0}, fresh={0}) == 0
    assert scheduler.spare == 0

    # k = 4, no spare slot left while threads 1 and 2 are below their shares
    assert scheduler.pick({0, 1, 2}, woken={0}, fresh={0}) == 1
    assert scheduler.pick({0}, woken={0}, fresh={0}) == 0
    assert scheduler.charged == [1, 2, 0]
    assert scheduler.spare == 0


# threads, events and result branches

WAIT_CASE = """
start 16
run 400
shift r0 4
disc r0.t0 ci 1 cq 0 th 0
weights w0 lane r0 row 0 len 8 tones 0 wi 1.0 wq 0
stim r0 seed 3 noise 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0.5 phase1 0
shot r0 at 0 state t0=0
shot r0 at 100 state t0=1
thread t0 share 64/64 wake on r0.t0
        tabs 96
        acquire r0 tones 0 weights w0 at T+0 len 4
        acquire r0 tones 0 weights w0 at T+4 len 4
        br r0.t0 == 1 -> one
        halt
one:    wait
        mov r1, 7
        wait
        mov r2, 9
        wait
        mov r3, 11
        halt
"""


def run_text(text):
    case = tmg_asm.assemble(text)
    return tmg_model.Model(case, adc.record(case)).run()


def test_brr_waits_for_last_of_two():
    model = run_text(WAIT_CASE)
    assert [r["bit"] for r in model.records] == [0, 1]
    brr = model.branches[0]
    assert brr["m"] == 8 * (96 + 7) and brr["taken"] and brr["bit"] == 1
    assert brr["cycle_lb"] == 96 + 7 + 14 + 1


def test_wait_consumes_one_event():
    model = run_text(WAIT_CASE)
    thread = model.threads[0]
    assert thread.regs[1:4] == [7, 9, 0]
    assert thread.state == tmg_model.WAITING and thread.pending == 0
    assert thread.time_m == 8 * (96 + 7)


def test_overlap_dropped_and_back_to_back():
    text = WAIT_CASE.replace("at T+4 len 4", "at T+3 len 4")
    model = run_text(text)
    assert model.faults()["ro_collision"] == [0] and len(model.records) == 1
    assert model.branches[0]["m"] == 8 * (96 + 3)


# readout tone frames inside a window, with 1000 in every ADC sample and a
# weight of one raw unit, so that I and Q are the sums of dI and dQ

TONE_CASE = """
start 64
run 500
shift r0 0
weights w0 lane r0 row 0 len 2 tones 3 wi 0.000030517578125 wq 0
stim r0 seed 1 noise 0 tau 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0 phase1 0
shot r0 at 0 state 0
"""

# NCO at 5/16 turn: q = 1, i = 128, r = 0, so d = -32768 and e = -25736, with
# S[128] = 50344 and S[383] = 121017
COS_5_16 = -(50344 + ((121017 * -25736 + (1 << 23)) >> 24))
SIN_5_16 = 121017 - ((50344 * -25736 + (1 << 23)) >> 24)


def tone_record(program):
    model = run_text(TONE_CASE + program)
    assert model.faults()["ro_collision"] == [] and len(model.records) == 1
    return model.records[0]["i"], model.records[0]["q"]


def test_nco_five_sixteenths():
    assert (COS_5_16, SIN_5_16) == (-50158, 121094)
    cos, sin = dp.nco([0x50_0000_0000])
    assert (int(cos[0]), int(sin[0])) == (COS_5_16, SIN_5_16)


def test_tone_step_ahead_of_acquire_in_first_word():
    # phases 0, 1/4, 1/4, 1/4
    record = tone_record("""
thread t0 share 64/64
        tabs 300
        phase r0.t3 0.25 at T+0.2
        acquire r0 tones 3 weights w0 at T+0.5 len 1
        halt
""")
    assert record == ((1000 * 131071 + (1 << 15)) >> 16, (-3000 * 131071 + (1 << 15)) >> 16)
    assert record == (2000, -6000)


def test_tone_step_at_acquire_time_either_thread_order():
    # phases 0, 0, 0, 1/4 whichever thread issues the acquire
    want = ((3000 * 131071 + (1 << 15)) >> 16, (-1000 * 131071 + (1 << 15)) >> 16)
    assert want == (6000, -2000)
    for step, acquire in ((0, 1), (1, 0)):
        record = tone_record(f"""
thread t{step} share 32/64
        tabs 300
        phase r0.t3 0.25 at T+0.6
        halt
thread t{acquire} share 32/64
        tabs 300
        acquire r0 tones 3 weights w0 at T+0.6 len 1
        halt
""")
        assert record == want


def test_three_changes_in_first_word():
    # word 0 at phases 0, 1/4, 5/16, 5/16 and word 1 at 5/16
    record = tone_record("""
thread t0 share 64/64
        tabs 300
        acquire r0 tones 3 weights w0 at T+0 len 2
        phase r0.t3 0.25 at T+0.2
        vz r0.t3 0.0625 at T+0.4
        halt
""")
    first = ((1000 * 131071 + 2000 * COS_5_16 + (1 << 15)) >> 16,
             (-1000 * 131071 - 2000 * SIN_5_16 + (1 << 15)) >> 16)
    second = ((4000 * COS_5_16 + (1 << 15)) >> 16, (-4000 * SIN_5_16 + (1 << 15)) >> 16)
    assert (first, second) == ((469, -5695), (-3061, -7391))
    assert record == (first[0] + second[0], first[1] + second[1]) == (-2592, -13086)


def test_five_changes_in_one_word():
    # four steps after the window's start, two at sample 4, give phases 0,
    # 1/4, 0, 1/4. Losing the last gives 0, 1/4, 0, 0, I = 6000, Q = -2000
    record = tone_record("""
thread t0 share 64/64
        tabs 300
        acquire r0 tones 3 weights w0 at T+0 len 1
        vz r0.t3 0.25 at T+0.2
        vz r0.t3 0.25 at T+0.4
        vz r0.t3 0.5 at T+0.4
        vz r0.t3 0.25 at T+0.6
        halt
""")
    assert record == ((2000 * 131071 + (1 << 15)) >> 16, (-2000 * 131071 + (1 << 15)) >> 16)
    assert record == (4000, -4000)


def test_tone_ops_at_one_sample_in_queue_order():
    # phase 1/2 then vz 1/4 leaves 3/4 from sample 2, vz then phase leaves 1/2
    program = """
thread t0 share 64/64
        tabs 300
        acquire r0 tones 3 weights w0 at T+0 len 1
        {first} at T+0.2
        {second} at T+0.2
        halt
"""
    phase, step = "phase r0.t3 0.5", "vz r0.t3 0.25"
    record = tone_record(program.format(first=phase, second=step))
    assert record == ((1000 * 131071 + (1 << 15)) >> 16, (3000 * 131071 + (1 << 15)) >> 16)
    assert record == (2000, 6000)
    record = tone_record(program.format(first=step, second=phase))
    assert record == ((-2000 * 131071 + (1 << 15)) >> 16, 0) == (-4000, 0)


# late tone frame operations, with the window words at phases that the NCO
# gives exactly: 0 is (131071, 0), 1/4 is (0, 131071), 3/4 is (0, -131071),
# so a word of 1000 in every sample adds (8000, 0), (0, -8000) or (0, 8000)

LATE_CASE = """
start 64
run 500
shift r0 0
weights w0 lane r0 row 0 len 32 tones 3 wi 0.000030517578125 wq 0
stim r0 seed 1 noise 0 tau 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0 phase1 0
shot r0 at 0 state 0
"""


def late_records(program):
    model = run_text(LATE_CASE + program)
    assert model.faults()["ro_late"] == [0] and model.faults()["ro_collision"] == []
    return [(r["i"], r["q"]) for r in model.records]


def test_late_tone_op_behind_later_one():
    # freq to half a turn a sample at 2560, then phase 1/4 at 2559, late and
    # taken after it, so the frame holds P = 1/4, F = 1/2, t_ref = 2559 and
    # every ADC sample of word 340 is at 1/4 + 161/2 = 3/4. Applied at its
    # own time under the freq it would give 1/4, and lost behind it 0
    records = late_records("""
thread t0 share 64/64 wake on timer
        tabs 320
        freq r0.t3 1280 MHz at T+0
        tabs 308
        timer at T+0
        wait
        phase r0.t3 0.25 at T+11.7
        acquire r0 tones 3 weights w0 at T+32 len 1
        halt
""")
    assert records == [(0, 8000)]


def test_late_tone_op_in_window_retunes_no_tone():
    # the window of words 300 to 315 keeps phase 0 through the late phase at
    # word 312, and the window at word 330, accepted after it, is at 1/4
    records = late_records("""
thread t0 share 64/64 wake on timer
        tabs 300
        acquire r0 tones 3 weights w0 at T+0 len 16
        timer at T+1
        wait
        phase r0.t3 0.25 at T+12
        acquire r0 tones 3 weights w0 at T+30 len 1
        halt
""")
    assert records == [(16 * 8000, 0), (0, -8000)]


def test_late_tone_op_reaches_window_by_later_retune():
    # the late phase 1/4 at word 312 leaves words 300 to 323 at 0, and the
    # on-time vz 1/2 at word 324 retunes the tone to the frame's 3/4
    records = late_records("""
thread t0 share 64/64 wake on timer
        tabs 300
        acquire r0 tones 3 weights w0 at T+0 len 32
        vz r0.t3 0.5 at T+24
        timer at T+1
        wait
        phase r0.t3 0.25 at T+12
        halt
""")
    assert records == [(24 * 8000, 8 * 8000)]


def test_illegal_bundle():
    case = tmg_asm.assemble("thread t0 share 1/64\n        halt\n")
    case["imem"] = ["e8" + "0" * 30]
    model = tmg_model.Model(case).run()
    assert model.threads[0].state == tmg_model.FAULTED
    assert model.faults()["thread"] == {0: ["ILLEGAL"]}


CUSTOMER = """
env drag_x90 lane L1 row 2 len 64 shape drag sigma 12 beta 2.0 amp 0.9
env x180 lane L1 row 8 interp 4 len 64 shape gauss sigma 12
weights w0 lane r0 row 16 len 200 tones 0-7 wi 1.0 wq 0
thread t2 share 16/64 wake on r0.t3
frame L1.f4 freq 212.5 MHz phase 0
play L1.f4 env drag_x90 amp 0.5 at T+0
vz L1.f4 +0.25 turn
acquire r0 tones 0-7 weights w0 at T+120 len 200
br r0.t3 == 1 -> flip
flip: play L1.f4 env x180 at M+48
add r1, r2, 5 || vz L1.f4 r3 at T+1
play L1.f4 env x180 amp r5 at T+120.3
acquire r1 tones 3 row 4 at M-2.1 len 10 nowake
blt r1, -3 -> flip || timer at T+r6
tnow r4
"""


def test_encoder_customer_lines():
    case = tmg_asm.assemble(CUSTOMER)
    b = [tmg_model.Bundle(int(h, 16)) for h in case["imem"]]
    regs = {w["addr"]: w["value"] for w in case["regs"]}
    assert (regs[0x120], regs[0x124], regs[0x128]) == (0, 16, 1 << 3)
    assert (b[0].cname, b[0].tname, b[0].lane, b[0].payload >> 48) == ("wide", "frame", 1, 4)
    assert b[0].payload & dp.PHASE_MASK == 85 << 30 and b[0].wide_phase == 0
    play = b[1].payload
    assert (play >> 32) & 0xFFFF == 16384 and (play >> 22) & 0xFF == 2 and play & 0xFFFF == 64
    assert (b[2].tname, b[2].payload & dp.PHASE_MASK) == ("vz", 1 << 38)
    assert (b[3].lane, b[3].offset, (b[3].payload >> 44) & 0xFF) == (8, 960, 0xFF)
    assert ((b[3].payload >> 34) & 0x3FF, b[3].payload & 0xFFFF) == (16, 200)
    assert (b[4].cname, b[4].rs1, b[4].imm & 1, b[4].imm >> 16) == ("brr", 3, 1, 5)
    assert (b[5].base_m, b[5].offset, (b[5].payload >> 18) & 15) == (1, 384, 3)
    assert (b[6].cname, b[6].rd, b[6].rs1, b[6].imm_sel, b[6].imm) == ("add", 1, 2, 1, 5)
    assert b[6].payload >> 47 & 1 and b[6].payload & 15 == 3 and b[6].offset == 8
    assert b[7].payload >> 31 & 1 and (b[7].payload >> 32) & 15 == 5 and b[7].offset == 963
    assert (b[8].lane, b[8].offset, (b[8].payload >> 33) & 1) == (9, (1 << 18) - 17, 1)
    assert (b[9].cname, b[9].imm & 0xFFFF, b[9].tname, b[9].off_sel, b[9].offset) == \
        ("blt", 0xFFFD, "timer", 1, 6)
    assert (b[10].cname, b[10].imm_sel, b[10].imm) == ("tnow", 0, 4)


def test_encoder_tone_lists():
    case = tmg_asm.assemble("thread t0 share 8/64\n"
                            "        acquire r0 tones 0,3 row 0 len 4 at T+200\n"
                            "        acquire r0 tones 1-2,5 row 0 len 4 at T+300\n"
                            "        add r1, r2, 5\n")
    b = [tmg_model.Bundle(int(h, 16)) for h in case["imem"]]
    assert [(x.payload >> 44) & 0xFF for x in b[:2]] == [0x09, 0x26]
    assert (b[2].cname, b[2].rd, b[2].rs1, b[2].imm) == ("add", 1, 2, 5)


def test_timer_wakes_wait():
    model = run_text("""
start 16
run 300
thread t1 share 8/64 wake on timer
        tabs 100
        timer at T+50.4
        wait
        tfromm 0.3
        halt
""")
    thread = model.threads[1]
    assert thread.time_m == 8 * 150 + 4 and thread.time_t == 8 * 150 + 7
    assert model.events[0]["cycle"] == 150 and thread.state == tmg_model.HALTED


TIMER_PAST = """
start 16
run 300
thread t1 share 8/64 wake on timer
        timer at T+0
        wait
        halt
"""


def test_timer_fires_three_cycles_after_arm():
    # dispatch 17 and arm 19; word 0 is long reached, so the timer fires in 22
    model = run_text(TIMER_PAST)
    assert [e["cycle"] for e in model.events] == [22]
    assert model.threads[1].time_m == 0 and model.threads[1].state == tmg_model.HALTED


def test_timer_replaced_before_it_fires():
    # the second arm in 20 comes before the first could fire in 22
    model = run_text(TIMER_PAST.replace("        wait\n", "        timer at T+100\n        wait\n"))
    assert [(e["cycle"], e["time"]) for e in model.events] == [(100, 800)]

    # arms in 19 and 23, so the first fires in 22 and the second in 100
    text = TIMER_PAST.replace("        wait\n", "        nop\n" * 3
                              + "        timer at T+100\n        wait\n")
    model = run_text(text)
    assert [(e["cycle"], e["time"]) for e in model.events] == [(22, 0), (100, 800)]
    assert model.threads[1].time_m == 0 and model.threads[1].pending == 1


WRAP_PROGRAM = """
build small
start 16
run 200
thread t0 share 64/64 start top
        mov r1, 5
        halt
org 1022
top:    mov r2, 7
        add r3, r2, 1
"""


def test_run_past_last_bundle():
    case = tmg_asm.assemble(WRAP_PROGRAM)
    assert len(case["imem"]) == 1024 and case["imem"][2:1022] == [None] * 1020
    assert [address for address, _ in case["mem_writes"]] == [0, 16, 16 * 1022, 16 * 1023]
    model = tmg_model.Model(case).run()
    thread = model.threads[0]
    assert thread.regs[1:4] == [5, 7, 8]
    assert thread.state == tmg_model.HALTED and thread.pc == 2
    assert model.faults()["thread"] == {}


def test_unloaded_bundle_stops_model():
    for text in (WRAP_PROGRAM.replace("        halt\n", ""),
                 WRAP_PROGRAM.replace("        add r3, r2, 1\n", "        jmp -> hole\norg 600\nhole:\n")):
        try:
            tmg_model.Model(tmg_asm.assemble(text)).run()
        except ValueError as error:
            assert "undefined" in str(error)
            continue
        raise AssertionError("the model ran a bundle that was never loaded")


def test_encoder_sync_load_after_arm():
    try:
        tmg_asm.assemble("load 0x800 on sync at 102 arm 100\n")
    except tmg_asm.AsmError:
        pass
    else:
        raise AssertionError("a sync_i in the cycle in which ARM_SYNC acts was taken as a load")
    case = tmg_asm.assemble("load 0x800 on sync at 103 arm 100\nsync at 140\n")
    assert case["syncs"] == [102, 140]
    line = timeline.Timeline.from_case(case["regs"], case["syncs"])
    assert line.timebase(103) == 0x800 and line.timebase(141) == 0x800 + 8 * 38


def test_purity_case():
    path = os.path.join(HERE, "..", "tests", "cases", "purity.tmg")
    with open(path) as handle:
        model = run_text(handle.read())
    y = model.dac(128, 8192)[0].ravel()
    assert ideal.error_rms(y, ideal.dac_output(model, 0, 128, 8192)) < 1.5
    assert ideal.sfdr_dbc(y) >= 90


def test_pd_cases_show_their_sets():
    checked, findings = pd_cases.check_all()
    assert checked and not findings, "; ".join(findings)


HIDDEN_SETS = """start 64
run 500
lanes L0 L1 L2 L3
env flat lane L0,L1,L2,L3 row 0 len 200 shape const i 0.5 q 0
# pd: no dac change L1 at 420 because the pulse has ended
# pd: no dac change L2 because this marker is wrong
# pd: no dac change L3 before the run because this one excuses nothing
pd L0 taps h4=0.5
pd L1 taps h4=0.5
pd L2 taps h4=0.5
pd commit L2
pd commit L1 at 420
thread t0 share 64/64
        tabs 300
        play L0.f0 env flat at T+1
        play L1.f0 env flat at T+1
        play L2.f0 env flat at T+1
        halt
"""


def test_pd_case_check_finds_hidden_sets():
    findings = pd_cases.check_text("hidden", HIDDEN_SETS)
    assert findings == [
        "hidden: L0 is given a set other than the identity, and no commit copies one",
        "hidden: L0 is given a set other than the identity, and no compared DAC word of it "
        "differs from its mixer word",
        "hidden: L1 is given a set other than the identity, and no compared DAC word of it "
        "differs from its mixer word",
        "hidden: L2 shows its set on DAC words, against the marker 'L2 because this marker "
        "is wrong'",
        "hidden: the marker 'L3 before the run because this one excuses nothing' excuses "
        "nothing"], findings
    marker = "# pd: no dac change L1\n"
    assert pd_cases.check_text("bare", marker + HIDDEN_SETS) == [
        "bare: unparsed marker: # pd: no dac change L1"]


def test_sfdr_skips_wanted_tones():
    n = np.arange(ideal.FFT_SIZE)

    def tone(index, amplitude):
        return amplitude * np.cos(2 * np.pi * index * n / ideal.FFT_SIZE)

    x = tone(100, 1.0) + tone(300, 1e-3) + tone(500, 1e-5)
    assert abs(ideal.sfdr_dbc(x) - 60.0) < 1e-6
    assert abs(ideal.sfdr_dbc(x, signals=[300]) - 100.0) < 1e-6


def test_bank_swap_judged_from_computed_word():
    def banks(write_cycle):
        model = empty_model()
        model.regs[0x02C] = 1
        model.timed_writes = [{"addr": 0x02C, "value": 0, "cycle": write_cycle}]
        lane = model.out_lanes[0]
        lane.entries = [play(8 * 300 + AHEAD, 0, length=64),
                        play(8 * 320 + AHEAD, 1, length=64, frame=1),
                        play(8 * 340 + AHEAD, 2, length=64, frame=2)]
        model.process_output(lane)
        swaps = [line[2] for line in model.log if line[0] == "bank"]
        return [p["bank"] for p in lane.pulses], swaps
    # acts in 311, judged from the mixer word of 319, where a pulse starts in
    # the next word
    assert banks(310) == ([1, 1, 0], [328])
    assert banks(300) == ([1, 0, 0], [309])
    assert banks(298) == ([1, 0, 0], [308])


def test_unmute_needs_every_bit_cleared():
    model = empty_model()
    lane = model.out_lanes[1]
    lane.fault_raised = {"LATE": [10], "COLLISION": [30]}
    model.timed_writes = [{"addr": 0x040, "value": 0x200, "cycle": 40}]
    assert model.muted(lane, 20) and model.muted(lane, 50)
    # the clear acts in 61 and the bits read zero from 62, its first unmuted word
    model.timed_writes.append({"addr": 0x040, "value": 0x002, "cycle": 60})
    assert model.muted(lane, 61) and not model.muted(lane, 62)
    model.timed_writes = [{"addr": 0x040, "value": 0x202, "cycle": 5}]
    assert model.muted(lane, 50)


def test_unmute_judged_from_word_after_clear():
    # clear handshake in 400, acts in 401, bits read zero from 402
    def muted_words(first_cycle):
        model = empty_model()
        lane = model.out_lanes[1]
        lane.fault_raised = {"LATE": [80], "COLLISION": []}
        lane.pulses = [{"first_cycle": first_cycle, "last_cycle": first_cycle + 99}]
        model.timed_writes = [{"addr": 0x040, "value": 0x002, "cycle": 400}]
        return [c for c in range(398, 520) if model.muted(lane, c)]
    assert muted_words(403) == [398, 399, 400, 401]
    assert muted_words(402) == list(range(398, 502))


# time order, timebase loads and the wrap

def test_time_order_modular():
    top = 1 << 48
    assert timeline.time_diff(5, top - 3) == 8
    assert timeline.before(top - 8, 0) and not timeline.before(0, top - 8)
    assert timeline.time_diff((1 << 47) - 1, 0) == (1 << 47) - 1
    assert timeline.before(1 << 47, 0)


def test_latest_event_time_across_wrap():
    top = 1 << 48
    assert tmg_model.latest_time([top - 8, 16, top - 400]) == 16
    assert tmg_model.latest_time([40, 8]) == 40


def test_timeline_loads():
    writes = [{"addr": 0x010, "value": 0xFFFF_F000, "cycle": 20},
              {"addr": 0x014, "value": 0xFFFF, "cycle": 26},
              {"addr": 0x018, "value": 1, "cycle": 32},
              {"addr": 0x010, "value": 0x1007, "cycle": 50},
              {"addr": 0x014, "value": 0, "cycle": 56},
              {"addr": 0x018, "value": 2, "cycle": 62}]
    line = timeline.Timeline.from_case(writes, syncs=[61, 99, 140])
    assert line.timebase(33) == 264 and line.timebase(34) == (1 << 48) - 4096
    assert line.timebase(100) == 0x1000 and line.timebase(99) == (1 << 48) - 4096 + 8 * 65
    assert line.timebase(141) == 0x1000 + 8 * 41
    assert line.reach((1 << 48) - 4096 + 8 * 60, 40) == 94
    assert line.reach(8, 40) == 100
    assert line.reach(0x1000 + 80, 90) == 110
    assert line.output_segment(108) == 1 and line.output_segment(109) == 2
    assert line.cut(1) == line.unwrapped(99) + 8 * 10


def tb_write(addr, value, cycle):
    return {"addr": addr, "value": value, "cycle": cycle}


def loads_of(writes, syncs):
    line = timeline.Timeline.from_case(writes, syncs)
    return list(zip(line.starts[1:], line.values[1:]))


def test_sync_in_arm_cycle():
    # ARM_SYNC handshake in 20 acts in 21 and arms from 22
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 2, 20)]
    assert loads_of(writes, [21]) == []
    assert loads_of(writes, [21, 40]) == [(41, 0x1000)]

    # already armed from 22, so a sync_i in 81 loads, and the arm acting
    # in 81 keeps the block armed for the sync_i in 100
    writes.append(tb_write(0x018, 2, 80))
    assert loads_of(writes, [81, 100]) == [(82, 0x1000), (101, 0x1000)]
    assert loads_of(writes, [81, 82]) == [(82, 0x1000), (83, 0x1000)]


def test_sync_arm_and_disarm_in_one_write():
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 6, 20)]
    assert loads_of(writes, [21, 22]) == [(23, 0x1000)]
    assert loads_of(writes + [tb_write(0x018, 4, 30)], [40]) == []


def test_sync_in_disarm_cycle():
    # DISARM handshake in 40 acts in 41 and disarms from 42
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 2, 20), tb_write(0x018, 4, 40)]
    assert loads_of(writes, [41, 60]) == [(42, 0x1000)]
    assert loads_of(writes, [40, 41]) == [(41, 0x1000)]
    assert loads_of(writes, [42]) == []


def test_sync_takes_tb_load_of_its_cycle():
    # a TB_LOAD write after the arm changes the value that loads
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 2, 20), tb_write(0x010, 0x3000, 30)]
    assert loads_of(writes, [50]) == [(51, 0x3000)]
    assert loads_of(writes, [30]) == [(31, 0x1000)]
    assert loads_of(writes, [31]) == [(32, 0x3000)]

    # a high half written while armed
    writes.append(tb_write(0x014, 0x12, 40))
    assert loads_of(writes, [50]) == [(51, (0x12 << 32) | 0x3000)]


def test_load_now_with_arm_and_sync():
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 2, 20), tb_write(0x018, 1, 40)]
    # LOAD_NOW acting in an armed sync_i cycle loads once and disarms
    assert loads_of(writes, [41, 60]) == [(42, 0x1000)]
    # LOAD_NOW while armed keeps the arm
    assert loads_of(writes, [60]) == [(42, 0x1000), (61, 0x1000)]
    # LOAD_NOW and ARM_SYNC in one write
    writes = [tb_write(0x010, 0x1000, 10), tb_write(0x018, 3, 20)]
    assert loads_of(writes, [21, 40]) == [(22, 0x1000), (41, 0x1000)]


def load_model(loads, entries):
    model = empty_model()
    set_loads(model, loads)
    lane = model.out_lanes[0]
    lane.entries = [dict(e, t=e["t"] + AHEAD) for e in entries]
    model.process_output(lane)
    return model, lane


def test_queue_backward_load_waits():
    # release cycle 84; a load in cycle 83 takes the timebase back 50 words
    model, lane = load_model([(83, 8 * 33)], [play(800, 0, length=16)])
    assert not lane.entries[0]["late"] and lane.entries[0]["cycle"] == 134
    assert lane.pulses[0]["first_cycle"] == 150


def test_queue_forward_load_slack():
    entries = [play(800, 0, length=16, frame=0), play(800, 1, length=16, frame=1)]
    for lag, late in ((0, False), (24, False), (32, True)):
        model, lane = load_model([(40, 672 + lag)], [dict(e) for e in entries[:1]])
        assert lane.entries[0]["late"] == late and lane.entries[0]["cycle"] == 40
        assert lane.faults["LATE"] == late


def test_queue_release_across_wrap():
    top = 1 << 48
    entries = [play(40, 0, length=16), play(top - 120, 1, length=16, frame=1)]
    model, lane = load_model([(-1000, top - 8 * 1100)], entries)
    # the lane's time wraps in cycle 95
    assert [e["cycle"] for e in lane.entries] == [89, 69]
    assert not any(e["late"] for e in lane.entries)
    assert [p["first_cycle"] for p in lane.pulses] == [85, 105]


def test_pulse_cut_at_load():
    model = empty_model()
    model.wave[(0, 0)] = np.full(4096, 16384, dtype=np.int64)
    set_loads(model, [(60, 8 * 400)])
    lane = model.out_lanes[0]
    # playing at the load, starting in the lag words, and starting after them
    lane.entries = [play(8 * 50 + AHEAD, 0, length=400),
                    play(8 * 65 + AHEAD, 1, length=100, frame=1),
                    play(8 * 69 + AHEAD, 2, length=40, frame=2)]
    model.process_output(lane)
    assert [p["seq"] for p in lane.pulses] == [0, 1]
    words = model.dac(40 + DELAY, 40)[0]
    assert all(words[60 - 40 + k].any() for k in range(9))
    assert not words[69 - 40:].any()
    assert not lane.faults["COLLISION"]
    assert lane.fault_raised["LATE"] == [69] and model.muted(lane, 69) and not model.muted(lane, 68)


def sounding_load_model(late):
    model = empty_model()
    model.wave[(0, 0)] = np.full(4096, 16384, dtype=np.int64)
    set_loads(model, [(60, 8 * 400)])
    lane = model.out_lanes[0]
    lane.entries = [play(8 * 50 + AHEAD, 0, length=400),
                    entry("vz", late + AHEAD, 1, frame=1, step=1 << 30)]
    model.process_output(lane)
    return model, lane


def test_forward_load_late_mutes_computed_words():
    # the vz at word 90 was due in cycle 74 and leaves late in the load cycle
    model, lane = sounding_load_model(8 * 90)
    assert lane.entries[1]["late"] and lane.entries[1]["cycle"] == 60
    words = model.dac(58 + DELAY, 14)[0]
    assert words[:4].any(axis=1).all() and not words[4:].any()
    assert sorted(lane.fault_raised["LATE"]) == [62, 69]
    assert model.load_mutes() == [{"lane": 0, "load": 60, "muted": 67, "silenced": 67}]


def test_forward_load_late_ignores_new_word():
    # the word of the late vz falls in cycle 66 of the new count, which outputs
    # a word computed before the load, so the mute starts in cycle 62 all the same
    model, lane = sounding_load_model(8 * 406)
    assert lane.entries[1]["late"] and lane.entries[1]["cycle"] == 60
    assert model.muted(lane, 62) and not model.muted(lane, 61)


def test_backlog_late_mutes_before_its_word():
    model = empty_model()
    model.wave[(0, 0)] = np.full(4096, 16384, dtype=np.int64)
    lane = model.out_lanes[0]
    lane.entries = [play(8 * 80 + AHEAD, 0, length=400)]
    lane.entries += [entry("vz", 8 * 100 + AHEAD, 1 + k, frame=1, step=1) for k in range(10)]
    model.process_output(lane)
    late = [e["cycle"] for e in lane.entries if e["late"]]
    assert late == [88, 88]
    assert lane.fault_raised["LATE"] == [90, 90]
    words = model.dac(88 + DELAY, 4)[0]
    assert words[:2].any(axis=1).all() and not words[2:].any()
    assert model.load_mutes() == []


def test_late_frame_op_on_top_of_later_one():
    # freq 2^30 at 800 leaves on time, the phase 2^38 at 797 leaves late in
    # cycle 90 after it. The pulse at 760, taken first, is retuned by the
    # freq only. The pulse at 960 starts from P = 2^38, t_ref = 797
    freq = entry("freq", 800, 1, frame=0, freq=1 << 30)
    late = entry("phase", 797, 2, frame=0, phase=1 << 38, insert=90)
    first, second = play(760, 0, length=64), play(960, 3, length=64)
    model, lane = run_lane([first, freq, late, second])
    assert late["late"] and not freq["late"] and lane.faults["LATE"]
    assert [e["position"] for e in (first, freq, late, second)] == [0, 1, 2, 3]
    before = tmg_model.phases(lane.frames[0], [799, 800, 810], 0, first["position"])
    assert list(before) == [0, 0, 10 << 30]
    after = tmg_model.phases(lane.frames[0], [960, 961], 0, second["position"])
    assert list(after) == [(1 << 38) + (163 << 30), (1 << 38) + (164 << 30)]


def test_slots_free_after_load():
    model, lane = load_model([(60, 8 * 400)], [
        play(8 * 50, 0, length=400), play(8 * 52, 1, length=400, frame=1),
        dict(play(8 * 400 + 8 * 20, 2, length=40, frame=2), insert=62)])
    assert [p["slot"] for p in lane.pulses] == [0, 1, 0]
    assert not lane.faults["COLLISION"]


def test_timer_across_load():
    forward = timeline.Timeline([(30, 8000)])
    assert forward.reach(4000, 11) == 30
    backward = timeline.Timeline([(30, 0)])
    assert backward.reach(400, 11) == 80


WINDOW_LOAD = """
start 16
run 400
shift r0 4
disc r0.t0 ci 1 cq 0 th 0
weights w0 lane r0 row 0 len 20 tones 0 wi 1.0 wq 0
stim r0 seed 3 noise 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0.5 phase1 0
shot r0 at 0 state t0=1
load 0x8000 at 130
thread t0 share 64/64
        tabs 100
        acquire r0 tones 0 weights w0 at T+0 len 4
        acquire r0 tones 0 weights w0 at T+20 len 20
        br r0.t0 == 1 -> one
        halt
one:    halt
"""


def test_window_dropped_at_load():
    model = run_text(WINDOW_LOAD)
    assert len(model.records) == 1 and model.records[0]["m"] == 800 + 24
    brr = model.branches[0]
    assert brr["m"] == 824 and brr["taken"] and brr["cycle_lb"] >= 130
    assert model.faults()["ro_collision"] == [] and model.faults()["ro_late"] == [0]
    assert model.threads[0].outstanding[(0, 0)] == 0
    assert model.drift(model.threads[0], brr["cycle_lb"]) == tmg_model.LOAD_DROP_SPAN


def test_collision_at_load_only_before_cut():
    # windows released before the load in 130 (cut at word 139): the ones
    # at words 138 and 141 overlap the window of words 130 to 149, and only
    # the first of them starts before the cut
    text = WINDOW_LOAD.replace("at T+20 len 20", "at T+30 len 20") \
        .replace("        br r0.t0 == 1 -> one\n",
                 "        acquire r0 tones 0 weights w0 at T+38 len 4\n"
                 "        acquire r0 tones 0 weights w0 at T+41 len 4\n"
                 "        br r0.t0 == 1 -> one\n")
    model = run_text(text)
    assert model.faults()["ro_collision"] == [0]
    collisions = [line for line in model.log if line[0] == "ro_collision"]
    assert [line[2] for line in collisions] == [8 * 138]


def test_wrap_shift_invariance():
    path = os.path.join(HERE, "..", "tests", "cases", "wrap.tmg")
    with open(path) as handle:
        text = handle.read()
    shifted = text.replace("load -4096 at 40", "load 0xfffff000 at 40") \
        .replace("        tabs 0\n", "        tabs 536870537\n").replace("tadd -375", "tadd 0")
    assert shifted != text
    wrapped = run_text(text)
    plain = run_text(shifted)
    assert wrapped.records[0]["m"] == 592
    assert plain.records[0]["m"] == (1 << 32) + 592
    for lane in range(8):
        assert np.array_equal(wrapped.dac()[lane], plain.dac()[lane])
    assert wrapped.records[0]["i"] == plain.records[0]["i"]


ABORT_CASE = """
start 16
run 400
env e0 lane L0,L1 row 0 interp 16 len 2000 shape const i 0.5 q 0
weights w0 lane r0 row 0 len 20 tones 0 wi 1.0 wq 0
stim r0 seed 3 noise 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0.5 phase1 0
lanes L0 L1
write 0x008 0x2 at 200
thread t0 share 64/64
        tabs 100
        play L0.f0 env e0 amp 0.5 at T+0
        acquire r0 tones 0 weights w0 at T+10 len 4
        acquire r0 tones 0 weights w0 at T+150 len 4
        play L1.f0 env e0 amp 0.5 at T+0
        play L1.f0 env e0 amp 0.5 len 8 at T+10
        play L1.f1 env e0 amp 0.5 len 8 at T+10.1
        halt
"""


def test_abort_silences_and_keeps_faults():
    model = run_text(ABORT_CASE)
    words = model.dac()[0]
    assert model.abort == 201 and model.free_words() == [201, 215]
    assert words[150:201].any() and not words[216:].any()
    assert len(model.records) == 1 and model.records[0]["cycle"] < 201
    assert model.faults()["lane_collision"] == [1]
    assert model.thread_states() == [tmg_model.IDLE] * 8
    assert any(what == "lane 1 COLLISION" for _, _, what in model.effects)


def test_run_after_abort_refused():
    text = ABORT_CASE.replace("write 0x008 0x2 at 200", "write 0x008 0x2 at 200\nwrite 0x008 0x1 at 300")
    try:
        run_text(text)
    except ValueError:
        return
    raise AssertionError("a RUN after an abort was taken")


HOST_CASE = """
start 16
run 400
env e0 lane L0 bank 1 row 0 len 64 shape const i 0.5 q 0
weights w0 lane r0 row 0 len 20 tones 0 wi 1.0 wq 0
stim r0 seed 3 noise 0
stim r0.t0 freq 0 MHz amp 1000 phase0 0.5 phase1 0
host write 0x00206400 11,22 at 40
host write 0x00206400 33,44 at 120
host read 0x00206400 2 at 126
host read 0x00206400 2 at 200
host write 0x00100040 55 at 60
host read 0x00100040 1 at 80
host write 0x00104040 66 at 90
host read 0x00104040 1 at 110
host read 0x00900000 1 at 300
thread t0 share 64/64
        tabs 100
        acquire r0 tones 0 weights w0 at T+20 len 40
        halt
"""


def test_host_bursts_against_locks_and_banks():
    case = tmg_asm.assemble(HOST_CASE)
    model = tmg_model.Model(case, adc.record(case)).run()
    assert model.locks[0] == [(104, 170)]
    port = tmg_model.HostPort(model)
    results = port.run()
    assert not port.undecided
    slverr, okay = tmg_model.SLVERR, tmg_model.OKAY
    assert [r.get("bresp") for r in results if r["kind"] == "write"] == [okay, okay, slverr, slverr]
    reads = [(r["cycle"], r["resp"], [int(d, 16) for d in r["data"]])
             for r in results if r["kind"] == "read"]
    assert reads == [(80, [okay], [0x55]), (110, [slverr], [0]), (126, [slverr, slverr], [0, 0]),
                     (200, [okay, okay], [0x11, 0x22]), (300, [tmg_model.DECERR], [0])]


IMEM_CASE = """
start 64
run 400
thread t0 share 64/64 wake on trig0
        wait
        halt
host write 0xfe00 1,2,3,4,5,6,7,8 at 60
host read 0xfe00 4 at 200
"""


def imem_port(text):
    case = tmg_asm.assemble(text)
    model = tmg_model.Model(case, adc.record(case)).run()
    return model, tmg_model.HostPort(model)


def test_imem_beats_across_run():
    # RUN handshake in cycle 63: beats with their W handshake there or before are written
    model, port = imem_port(IMEM_CASE)
    assert model.stop == float("inf") and model.running_at_end
    timing = {(60, "write"): {"address": 60, "beats": list(range(61, 69))},
              (200, "read"): {"address": 200, "beats": [205, 206, 207, 208]}}
    results = port.run(timing)
    okay, slverr = tmg_model.OKAY, tmg_model.SLVERR
    assert results[0]["resp"] == [okay] * 3 + [slverr] * 5 and results[0]["bresp"] == slverr
    assert results[1]["resp"] == [slverr] * 4 and results[1]["data"] == ["0" * 32] * 4
    assert not port.undecided and not port.violations
    assert port.readback([(0xFE00, 4)], True) == [(slverr, 0)] * 4
    assert port.readback([(0xFE00, 4)], False)[:3] == [(okay, 1), (okay, 2), (okay, 3)]
    assert port.readback([(0xFE00, 4)], False)[3] is None


def test_imem_beats_across_abort():
    # ABORT handshake in cycle 200: beats whose W handshake follows it are written
    text = IMEM_CASE.replace("host read 0xfe00 4 at 200", "write 0x008 0x2 at 200") \
        .replace("at 60", "at 197")
    model, port = imem_port(text)
    assert model.abort == 201 and model.stop == 202
    results = port.run({(197, "write"): {"address": 197, "beats": list(range(198, 206))}})
    okay, slverr = tmg_model.OKAY, tmg_model.SLVERR
    assert results[0]["resp"] == [slverr] * 3 + [okay] * 5
    assert port.readback([(0xFE00 + 48, 1)], False) == [(okay, 4)]


def test_imem_end_of_run_open():
    # every thread halts, so the end of the run is known only from below
    model, port = imem_port(IMEM_CASE.replace("wake on trig0", "").replace("wait", "nop"))
    assert model.stop is None and model.running_at_end is False
    assert not model.imem_refused(64) and model.imem_refused(65)
    assert model.imem_refused(66) is None and model.imem_refused(300) is None
    port.run({(60, "write"): {"address": 60, "beats": list(range(61, 69))},
              (200, "read"): {"address": 200, "beats": [205, 206, 207, 208]}})
    assert [why for _, _, why in port.undecided] == ["the end of the run is open"] * 8


def test_read_beats_wait_for_their_r_handshake():
    # RREADY low until cycle 110: beats 4 and 5 access in the cycle after the
    # R handshakes of beats 0 and 1
    model, port = imem_port(IMEM_CASE)
    access = {"kind": "read", "cycle": 100, "beats": 6}
    seen = {"address": 100, "beats": [110, 111, 112, 113, 114, 115]}
    cycles = port.beat_cycles(access, seen)
    assert cycles == [[102], [103], [104], [105], [111], [112]]
    assert port.offer_cycles(access, seen, cycles) == [105, 111, 112, 113, 114, 115]


def test_read_beats_offered_third_cycle_after_access():
    # RREADY held high: one beat a cycle from the fifth cycle after the AR
    # handshake, and a write beat's access cycle delays the next read access
    model, port = imem_port(IMEM_CASE)
    access = {"kind": "read", "cycle": 100, "beats": 6}
    seen = {"address": 100, "beats": [105, 106, 107, 108, 109, 110]}
    cycles = port.beat_cycles(access, seen)
    assert cycles == [[102], [103], [104], [105], [106], [107]]
    assert port.offer_cycles(access, seen, cycles) == seen["beats"]
    cycles = port.beat_cycles(access, seen, busy={103, 104})
    assert cycles == [[102], [105], [106], [107], [108], [109]]
    assert port.offer_cycles(access, seen, cycles) == [105, 108, 109, 110, 111, 112]


def test_read_handshake_before_offer_is_a_violation():
    model, port = imem_port(IMEM_CASE)
    timing = {(60, "write"): {"address": 60, "beats": list(range(61, 69))},
              (200, "read"): {"address": 200, "beats": [204, 205, 206, 207]}}
    port.run(timing)
    assert len(port.violations) == 4 and "offered from cycle 205" in port.violations[0]
    port.violations.clear()
    timing[(200, "read")]["beats"] = [205, 207, 208, 209]
    port.run(timing)
    assert len(port.violations) == 1 and "beat 1" in port.violations[0]
    port.violations.clear()
    port.run(timing, ready_held=False)
    assert not port.violations


def test_wave_beats_meet_the_pending_bank():
    # BANK_SEL handshake in cycle 150: bank 0 of lane 0 is pending from cycle 151
    text = HOST_CASE.replace("host write 0x00206400 11,22 at 40\n", "") \
        .replace("host write 0x00206400 33,44 at 120\n", "") \
        .replace("host read 0x00206400 2 at 126\n", "") \
        .replace("host read 0x00206400 2 at 200\n", "") \
        .replace("host write 0x00104040 66 at 90\n", "host write 0x00100400 1,2,3,4 at 146\n"
                 "write 0x02c 0x0 at 150\n")
    case = tmg_asm.assemble(text)
    model = tmg_model.Model(case, adc.record(case)).run()
    port = tmg_model.HostPort(model)
    timing = {(60, "write"): {"address": 60, "beats": [61]},
              (80, "read"): {"address": 80, "beats": [85]},
              (110, "read"): {"address": 110, "beats": [115]},
              (146, "write"): {"address": 146, "beats": [147, 148, 149, 150]},
              (300, "read"): {"address": 300, "beats": [305]}}
    results = {r["cycle"]: r for r in port.run(timing)}
    assert results[146]["resp"] == [tmg_model.OKAY] * 3 + [tmg_model.SLVERR]
    assert not port.undecided and not port.violations


# result FIFO and stream

def stream_records(cycles):
    return [{"cycle": c} for c in cycles]


def test_fifo_holds_sixty_five_while_stalled():
    ready = [False] * 400 + [True] * 200
    for variant in stream.VARIANTS:
        records = stream_records([10 + 20 * (k // 8) for k in range(80)])
        result = stream.simulate(records, ready, [], variant, probes={300})
        assert result["probes"][300] == (64, 15, True)
        assert [i for i, _ in result["accepted"]] == list(range(65))
        assert [i for i, _ in result["dropped"]] == list(range(65, 80))
        assert result["drops"] == 15 and result["overflow"]
        assert result["accepted"][0][1] == 400


def test_fifo_clear_restarts_drop_count():
    ready = [False] * 300 + [True] * 700
    records = stream_records([10 + 20 * (k // 7) for k in range(70)] + [600] * 3)
    result = stream.simulate(records, ready, [500], stream.VARIANTS[0])
    assert result["drops"] == 0 and not result["overflow"]
    assert len(result["accepted"]) == 68


def test_abort_discards_fifo_and_keeps_offered():
    ready = [False] * 400 + [True] * 200
    records = stream_records([10 + 20 * (k // 8) for k in range(40)] + [250])
    for variant in stream.VARIANTS:
        result = stream.simulate(records, ready, [], variant, probes={150, 300}, abort=200)
        assert [a for a in result["accepted"]] == [(0, 400)]
        assert [i for i, _ in result["flushed"]] == list(range(1, 41))
        assert result["probes"][300] == (0, 0, False) and result["drops"] == 0


def test_abort_with_stalled_stream():
    text = ABORT_CASE.replace("lanes L0 L1", "lanes L0 L1\nstream ready 1.0 seed 1\nstall at 100 len 300")
    case = tmg_asm.assemble(text)
    model = tmg_model.Model(case, adc.record(case)).run()
    delivery = model.result_stream(case["stream"])
    assert delivery["decided"] and not delivery["flushed"]
    assert [(i, c) for i, c in delivery["accepted"]] == [(0, 400)]


def test_ready_pattern_stalls():
    ready = stream.ready_pattern({"ready": 0.75, "seed": 5, "stalls": [[100, 50]]}, 400)
    assert not any(ready[100:150]) and 0.6 < sum(ready[:100]) / 100 < 0.9
    assert ready == stream.ready_pattern({"ready": 0.75, "seed": 5, "stalls": [[100, 50]]}, 400)


def test_encoder_raw_bundle_and_stream():
    case = tmg_asm.assemble("stream ready 0.5 seed 3\nstall at 100 len 20\n"
                            "thread t0 share 1/64\n        bundle 0xe8" + "0" * 30 + "\n")
    assert case["imem"] == ["e8" + "0" * 30]
    assert case["stream"] == {"ready": 0.5, "seed": 3, "stalls": [[100, 20]]}
    case = tmg_asm.assemble(f"thread t0 share 1/64\n        halt || bits {3 << 112:#x}\n")
    assert case["imem"] == [f"{(30 << 123) | (3 << 112):032x}"]


# predistorter

def pd_streams(cycles, lanes=3):
    return (np.zeros((lanes, cycles, 8), dtype=np.int64), np.zeros((lanes, cycles), dtype=bool),
            np.zeros(cycles, dtype=bool), [dict() for _ in range(lanes)])


def pd_taps(**taps):
    h = [0] * 16
    for name, value in taps.items():
        h[int(name[1:])] = value
    return h


def test_pd_identity():
    words, zero, reset, commits = pd_streams(60)
    rng = np.random.default_rng(7)
    words[:, 2:50] = rng.integers(-32768, 32768, size=(3, 48, 8))
    reset[0] = True
    out, clip, _, _ = pd.run(words, zero, reset, commits)
    assert (out[:, 7:55] == words[:, 2:50]).all() and not clip.any()
    assert not out[:, :7].any() and not out[:, 55:].any()


def test_pd_impulse_taps_across_words():
    h = [37 * (k + 1) * (-1) ** k for k in range(16)]
    g = [1001, -1002, 1003, -1004]
    for j in range(8):
        words, zero, reset, commits = pd_streams(40)
        commits[0][3] = pd.CoefSet(h, [pd.Source(True, 1, g), pd.Source()])
        words[0, 20, j] = 1 << 14
        words[1, 20, j] = 1 << 14
        out, _, _, _ = pd.run(words, zero, reset, commits)
        y = out[0, 5:].reshape(-1)
        n0 = 160 + j
        expected = np.zeros(len(y), dtype=np.int64)
        for k in range(16):
            expected[n0 - 4 + k] += h[k]
        for k in range(4):
            expected[n0 - 1 + k] += g[k]
        assert (y == expected).all(), j
        # the pre-cursor taps come before the impulse
        assert y[n0 - 4] == h[0] + 0 and y[n0 - 1] == h[3] + g[0]


def test_pd_rounding_and_saturation():
    words, zero, reset, commits = pd_streams(20)
    commits[0][2] = pd.CoefSet(pd_taps(h4=0x7FFF, h5=-0x8000))
    words[0, 8] = [32767, 0, -32768, 0, 1, 0, 16383, 0]
    words[0, 9] = [32767, 0, 0, 0, 0, 0, 0, 0]
    out, clip, _, _ = pd.run(words, zero, reset, commits)
    # y(s) = 2 x(s) - 2 x(s - 1) nearly, clamped to 16 bits
    y = out[0, 13]
    assert list(y) == [32767, -32768, -32768, 32767, 2, -2, 32765, -32766]
    assert clip[0, 13] and clip[0, 14] and not clip[0, 12] and not clip[0, 15]
    assert list(out[0, 14]) == [32767, -32768] + [0] * 6
    assert not pd.round_sat(32767 * (1 << 14) + (1 << 13) - 1)[1]
    assert pd.round_sat(32767 * (1 << 14) + (1 << 13))[1]
    assert not pd.round_sat(-32768 * (1 << 14) - (1 << 13))[1]
    assert pd.round_sat(-32768 * (1 << 14) - (1 << 13) - 1)[1]
    assert pd.round_sat([(1 << 13) - 1, 1 << 13, -(1 << 13), -(1 << 13) - 1])[0].tolist() == [0, 1, 0, -1]


def test_pd_clip_never_for_zeroed_word():
    words, zero, reset, commits = pd_streams(20)
    commits[0][2] = pd.CoefSet(pd_taps(h0=0x7FFF, h4=0x7FFF))
    words[0, 8] = 32767
    zero[0, 7] = True
    out, clip, _, _ = pd.run(words, zero, reset, commits)
    # the word before the pulse would saturate through its pre-cursor taps
    assert not out[0, 12].any() and not clip[0, 12] and clip[0, 13]


def test_pd_commit_boundary():
    words, zero, reset, commits = pd_streams(30)
    words[0, :] = 1000
    commits[0][10] = pd.CoefSet(pd_taps(h4=0x2000))
    out, _, _, _ = pd.run(words, zero, reset, commits)
    assert (out[0, 5:14] == 1000).all() and (out[0, 14:] == 500).all()


def test_pd_history_clear_on_moved_source():
    words, zero, reset, commits = pd_streams(40)
    words[1, :] = 100
    words[2, :] = 7
    g = [1 << 14, 1 << 14, 1 << 14, 1 << 14]
    commits[0][2] = pd.CoefSet(pd_taps(), [pd.Source(True, 1, g), pd.Source()])
    commits[0][20] = pd.CoefSet(pd_taps(), [pd.Source(True, 2, g), pd.Source()])
    out, _, _, _ = pd.run(words, zero, reset, commits)
    # word 18 is the last with the old set and takes its pre-cursor from lane 1,
    # word 19 is the first with the new set and sees no sample before it
    assert list(out[0, 23]) == [400] * 8
    assert list(out[0, 24]) == [14, 21] + [28] * 6
    assert list(out[0, 25]) == [28] * 8
    # a commit that changes only taps keeps the history
    commits[0][30] = pd.CoefSet(pd_taps(), [pd.Source(True, 2, [1 << 13] * 4), pd.Source()])
    out, _, _, _ = pd.run(words, zero, reset, commits)
    assert list(out[0, 34]) == [14] * 8


def test_pd_two_lanes_naming_each_other():
    words, zero, reset, commits = pd_streams(30)
    words[0, 10] = 100
    words[1, 10] = 200
    g = [0, 1 << 13, 0, 0]
    commits[0][2] = pd.CoefSet(pd_taps(h4=1 << 14), [pd.Source(True, 1, g), pd.Source()])
    commits[1][2] = pd.CoefSet(pd_taps(h4=1 << 14), [pd.Source(), pd.Source(True, 0, g)])
    out, _, _, _ = pd.run(words, zero, reset, commits)
    assert list(out[0, 15]) == [200] * 8 and list(out[1, 15]) == [250] * 8


def test_pd_victim_mute_zeroes_aggressor_samples():
    words, zero, reset, commits = pd_streams(30)
    words[1, :] = 1 << 8
    commits[0][2] = pd.CoefSet(pd_taps(), [pd.Source(True, 1, [1 << 14] * 4), pd.Source()])
    zero[0, 12] = True
    out, _, _, _ = pd.run(words, zero, reset, commits)
    assert list(out[0, 16]) == [4 << 8] * 7 + [3 << 8]
    assert not out[0, 17].any()
    assert list(out[0, 18]) == [2 << 8, 3 << 8] + [4 << 8] * 6
    # a muted aggressor feeds zeros
    words[1, 20] = 0
    zero[1, 20] = True
    out, _, _, _ = pd.run(words, zero, reset, commits)
    assert list(out[0, 24]) == [4 << 8] * 7 + [3 << 8]


def test_pd_reset_clears_history_abort_keeps_it():
    words, zero, reset, commits = pd_streams(40)
    words[0, 5:30] = 1 << 10
    commits[0][2] = pd.CoefSet(pd_taps(h4=1 << 14, h15=1 << 14))
    commits[0][23] = commits[0][2]
    reset[[0, 20, 21]] = True
    abort = np.zeros(40, dtype=bool)
    abort[12] = True
    out, _, closed, _ = pd.run(words, zero, reset, commits, abort)
    assert not out[0, 20:27].any() and (out[0, 27] == 1 << 10).all()
    assert list(out[0, 28]) == [1 << 10] * 3 + [2 << 10] * 5
    assert (out[0, 17:20] == 2 << 10).all()
    assert out[0, 36].any() and not out[0, 37:].any() and not closed[0, 36] and closed[0, 37]


def test_pd_gate_after_one_word():
    words, zero, reset, commits = pd_streams(40)
    reset[:2] = True
    words[0, 10, 3] = 5
    words[0, 20] = 9
    zero[0, 20] = True
    commits[1][4] = pd.CoefSet(pd_taps(h4=1 << 14), [pd.Source(True, 0, [1, 0, 0, 0]), pd.Source()])
    out, _, closed, _ = pd.run(words, zero, reset, commits)
    assert (out[0, 15] == [0, 0, 0, 5, 0, 0, 0, 0]).all() and not out[0, 16:].any()
    assert list(closed[0, 8:20]) == [False] + [True] + [False] * 8 + [True] * 2
    # the victim's counter is reloaded by the aggressor word a cycle later
    assert not closed[1, 18] and closed[1, 19]
    assert closed[0, 20:].all()


def test_pd_matches_double_precision():
    rng = np.random.default_rng(11)
    words, zero, reset, commits = pd_streams(300)
    words[:, 10:290] = rng.integers(-4000, 4000, size=(3, 280, 8))
    h = [int(v) for v in rng.integers(-3000, 3000, size=16)]
    h[4] = 1 << 14
    g = [int(v) for v in rng.integers(-3000, 3000, size=4)]
    commits[0][2] = pd.CoefSet(h, [pd.Source(True, 2, g), pd.Source()])
    out, clip, _, _ = pd.run(words, zero, reset, commits)
    exact = ideal.predistort(words[0].reshape(-1), h, [(words[2].reshape(-1), g)])
    y = out[0, 5:].reshape(-1)
    error = y[80:2000] - exact[80:2000]
    assert not clip.any() and np.max(np.abs(error)) <= 0.5


# output lanes through the predistorter

def test_output_lead_and_readout_lead():
    # dispatched at X = 0, inserted in cycle 2: on time at W - X = 192 on an
    # output lane and 152 on a readout lane, late one word earlier
    model = empty_model()
    for lane, lead, base in ((0, 21, 0), (8, 16, 0)):
        queue = model.queue_timeline(lane)
        for words, late in ((lead + 3, False), (lead + 2, True)):
            t = 8 * words
            margin = tmg_model.time_diff(tmg_model.due_time(t), queue.timebase(2)) // 8 - 1
            assert (margin < 0) == late


def test_release_cycle_of_output_entry():
    model = empty_model()
    lane = model.out_lanes[0]
    lane.entries = [dict(play(8 * 300, 0), insert=10)]
    model.process_output(lane)
    assert lane.entries[0]["cycle"] == 300 - 21 and not lane.entries[0]["late"]
    assert lane.pulses[0]["first_cycle"] == 300 - DELAY


def pd_case(regs, entries_at=8 * 300, level=16384):
    case = {"cycles": 400, "imem": [], "build": {"n_out": 2, "n_ro": 1, "n_thr": 4},
            "regs": [{"addr": 0x028, "value": 0x3}] + regs}
    model = tmg_model.Model(case)
    model.wave[(0, 0)] = np.full(4096, level, dtype=np.int64)
    model.wave[(1, 0)] = np.full(4096, 12000, dtype=np.int64)
    for k, lane in enumerate(model.out_lanes):
        lane.entries = [dict(play(entries_at, 0, length=64), lane=k, insert=10)]
        model.process_output(lane)
    return model


def test_identity_passes_mixer_words_five_cycles_later():
    model = pd_case([])
    mixer = model.lane_samples(model.out_lanes[0], 0, 400)
    words = model.dac()[0]
    assert mixer[295:303].any(axis=1).all() and not mixer[303:].any()
    assert np.array_equal(words[DELAY:], mixer[:-DELAY]) and not words[:DELAY].any()


def test_setup_commit_filters_every_word():
    taps = [0] * 16
    taps[4], taps[5] = 0x2000, 0x1000
    regs = [{"addr": 0x408, "value": 0x1000_2000}, {"addr": 0x064, "value": 1}]
    model = pd_case(regs)
    mixer = [model.lane_samples(lane, 0, 400) for lane in model.out_lanes]
    zero = [model.lane_zero(lane, 400) for lane in model.out_lanes]
    commits = {0: {0: pd.CoefSet(taps)}, 1: {}}
    want, _, _, _ = pd.run(mixer, zero, np.zeros(400, dtype=bool), commits, n_out=2)
    got = model.dac()
    assert np.array_equal(got[0], want[0]) and got[0].any()
    assert np.array_equal(got[1][DELAY:], mixer[1][:-DELAY])


def test_timed_commit_boundary():
    # handshake in h = 299 acts in k = 300, and the word of cycle k + 4 is the first filtered
    regs = [{"addr": 0x408, "value": 0x0000_2000},
            {"addr": 0x064, "value": 1, "cycle": 299}]
    model = pd_case(regs, entries_at=8 * 290)
    mixer = model.lane_samples(model.out_lanes[0], 0, 400)
    words = model.dac()[0]
    assert np.array_equal(words[303], mixer[298])
    half = (mixer[299] + (1 << 0)) >> 1
    assert np.array_equal(words[304], half)


def test_clip_sets_pd_clip_and_irq_group():
    regs = [{"addr": 0x408, "value": 0x0000_7FFF}, {"addr": 0x064, "value": 1}]
    model = pd_case(regs, level=32000)
    assert model.faults()["pd_clip"] == [0]
    regs.append({"addr": 0x068, "value": 1, "cycle": 390})
    model = pd_case(regs, level=32000)
    assert model.faults()["pd_clip"] == [] and model.pd_clip()[1] == []


# one word at 1.0 through a main tap near 2 clips on dac_data_o in cycle 300 alone
CLIP_CYCLE = 300


def clip_case(regs=(), reads=(), level=32000):
    setup = [{"addr": 0x408, "value": 0x0000_7FFF}, {"addr": 0x064, "value": 1}]
    model = pd_case(setup + list(regs), entries_at=8 * CLIP_CYCLE, level=level)
    model.out_lanes[0].entries = [dict(play(8 * CLIP_CYCLE, 0, length=8), insert=10)]
    model.process_output(model.out_lanes[0])
    model.reads = [{"addr": 0x068, "cycle": c} for c in reads]
    model.clips = model.clip_states = None
    return model


def clip_reads(model):
    return {r["cycle"]: r["value"] & 1 for r in model.pd_reads()}


def test_clip_word_sets_one_cycle_later():
    c = CLIP_CYCLE
    model = clip_case(reads=(c - 1, c, c + 1, c + 2))
    model.clip_bits()
    assert model.clips[0] == [c]
    assert clip_reads(model) == {c - 1: 0, c: 0, c + 1: 1, c + 2: 1}
    assert model.pd_clip() == (1, [])


def test_negative_clip_word():
    c = CLIP_CYCLE
    model = clip_case(reads=(c, c + 1), level=-32000)
    assert model.dac()[0][c].min() == -32768 and model.clips[0] == [c]
    assert clip_reads(model) == {c: 0, c + 1: 1}


def test_clear_acting_before_the_clip():
    # handshake in c - 2, acts in c - 1, and the clip in c sets the bit again
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x068, "value": 1, "cycle": c - 2}], reads=(c, c + 1, c + 2))
    assert clip_reads(model) == {c: 0, c + 1: 1, c + 2: 1}
    assert model.pd_clip() == (1, [])


def test_clear_acting_with_the_clip_keeps_it():
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x068, "value": 1, "cycle": c - 1}], reads=(c + 1, c + 2, c + 3))
    assert clip_reads(model) == {c + 1: 1, c + 2: 1, c + 3: 1}
    assert model.pd_clip() == (1, [])


def test_clear_acting_after_the_clip():
    # the bit reads one in c + 1 only: the clear acts there and reads zero from c + 2
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x068, "value": 1, "cycle": c}], reads=(c, c + 1, c + 2))
    assert clip_reads(model) == {c: 0, c + 1: 1, c + 2: 0}
    assert model.pd_clip() == (0, [])


def test_clear_of_another_lane_keeps_the_bit():
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x068, "value": 2, "cycle": c}], reads=(c + 2,))
    assert clip_reads(model) == {c + 2: 1}


def irq_high(model):
    """Cycles in which the clip group holds irq_o high, and any undecided."""
    high, open_cycles = [], []
    for first, last, value in model.clip_irq():
        if value == 1:
            high += list(range(first, last + 1))
        elif value is None:
            open_cycles += list(range(first, last + 1))
    return high, open_cycles


def test_clip_irq_rises_two_cycles_after_the_word():
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x050, "value": 0x10}])
    assert irq_high(model) == (list(range(c + 2, 400)), [])


def test_clip_irq_pulse_for_a_clear_after_the_clip():
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x050, "value": 0x10}, {"addr": 0x068, "value": 1, "cycle": c}])
    assert irq_high(model) == ([c + 2], [])
    model = clip_case([{"addr": 0x050, "value": 0x10},
                       {"addr": 0x068, "value": 1, "cycle": c - 1}])
    assert irq_high(model) == (list(range(c + 2, 400)), [])


def test_clip_irq_follows_irq_en():
    # IRQ_EN stands from h + 1, and irq_o follows it one cycle late
    c = CLIP_CYCLE
    model = clip_case([{"addr": 0x050, "value": 0x10, "cycle": c + 10},
                       {"addr": 0x050, "value": 0x0F, "cycle": c + 20}])
    assert irq_high(model) == (list(range(c + 12, c + 22)), [])
    model = clip_case([{"addr": 0x050, "value": 0x0F}])
    assert irq_high(model) == ([], [])


def test_clip_in_free_words_after_abort():
    # an abort acting in c - 2 leaves the word of c free, so the bit is not
    # decided from c + 1 until a clear acts after the free words
    c = CLIP_CYCLE
    abort = {"addr": 0x008, "value": 0x2, "cycle": c - 3}
    model = clip_case([abort], reads=(c - 1, c + 1))
    model.abort = model.abort_cycle()
    model.process_output(model.out_lanes[0])
    model.clips = model.clip_states = None
    reads = {r["cycle"]: r["mask"] & 1 for r in model.pd_reads()}
    assert reads == {c - 1: 1, c + 1: 0} and model.pd_clip() == (0, [0])
    clear = {"addr": 0x068, "value": 1, "cycle": c + 20}
    model = clip_case([abort, clear])
    model.abort = model.abort_cycle()
    model.clips = model.clip_states = None
    assert model.pd_clip() == (0, [])
    quiet = clip_case([abort], reads=(c + 1,), level=8000)
    quiet.abort = quiet.abort_cycle()
    quiet.clips = quiet.clip_states = None
    assert quiet.pd_clip() == (0, []) and clip_reads(quiet) == {c + 1: 0}


def test_clip_after_the_last_cycle_fails():
    model = clip_case()
    model.cycles = CLIP_CYCLE + 2
    try:
        model.pd_clip()
    except ValueError:
        return
    raise AssertionError("a clip past the end of the case was not refused")


def test_lane_en_write_gates_mixer_words():
    # handshake in 298: mixer words from 300 are zero, dac_data_o from 305
    regs = [{"addr": 0x028, "value": 0x2, "cycle": 298}]
    model = pd_case(regs)
    mixer = model.lane_samples(model.out_lanes[0], 0, 400)
    words = model.dac()[0]
    assert mixer[299].any() and not mixer[300:].any()
    assert words[304].any() and not words[305:].any()
    assert model.lane_zero(model.out_lanes[0], 400)[300]


def test_pd_register_map():
    writes = [{"addr": 0x420, "value": 0x100},
              {"addr": 0x420, "value": 0x101},
              {"addr": 0x460, "value": 0x100, "cycle": 20},
              {"addr": 0x430, "value": 0x002, "cycle": 22},
              {"addr": 0x42C, "value": 1, "cycle": 24},
              {"addr": 0x480, "value": 1, "cycle": 26},
              {"addr": 0x400, "value": 0x1234_5678, "cycle": 28}]
    regs = pd_regs.PdRegisters(writes, 2)
    assert [w["resp"] for w in regs.write_responses()] == [
        pd_regs.SLVERR, pd_regs.OKAY, pd_regs.OKAY, pd_regs.OKAY,
        pd_regs.DECERR, pd_regs.DECERR, pd_regs.OKAY]
    assert regs.readback(0x420, 0) == (0x101, pd_regs.OKAY)
    assert regs.readback(0x460, 20) == (0, pd_regs.OKAY)
    assert regs.readback(0x460, 21) == (0x100, pd_regs.OKAY)
    assert regs.readback(0x430, 40) == (0x002, pd_regs.OKAY)
    assert regs.readback(0x408, 0) == (0x4000, pd_regs.OKAY)
    assert regs.readback(0x448, 0) == (0x4000, pd_regs.OKAY)
    assert regs.readback(0x400, 28) == (0, pd_regs.OKAY)
    assert regs.readback(0x400, 29) == (0x1234_5678, pd_regs.OKAY)
    assert regs.readback(0x43C, 0) == (0, pd_regs.DECERR)
    assert regs.readback(0x064, 0) == (0, pd_regs.OKAY)
    assert all(pd_regs.coef_set(pd_regs.reset_shadow(2), k).taps == pd.identity().taps
               for k in range(2))


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items())
             if name.startswith("test_") and callable(fn)]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print("pass", name)
        except Exception as error:
            failed += 1
            print("FAIL", name, type(error).__name__, error)
    print(f"{len(tests) - failed} passed, {failed} failed")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
