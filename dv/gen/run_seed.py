#!/usr/bin/env python3
"""Run one random seed on tmg_top and compare it with the model."""
import argparse
import json
import os
import random
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))
sys.path.insert(0, HERE)

import adc  # noqa: E402
import run_case  # noqa: E402
import tmg_model  # noqa: E402
from run_case import (ABORT_GUARD, BUILDS, CUTS, REG_PD_COMMIT, STREAM_DRAIN,  # noqa: E402
                      CaseError, read_hex, report, tail)
from tmg_gen import PROFILES, Generator, parse_knobs  # noqa: E402


# the order of the testbench's mark_kind_t
MARKS = ["pair", "retune", "equal_time", "offset7", "interp16", "late", "collision",
         "adjacent_windows", "overlap_window", "brr_taken", "brr_not_taken", "wait_wake",
         "timer", "trigger", "reaction", "event_overflow",
         "load_forward", "load_backward", "load_sync", "load_cut",
         "host_wave_done", "host_wave_refused", "host_weight_done", "host_weight_refused",
         "result_overflow", "illegal",
         "host_imem_refused", "host_run_edge", "host_abort_edge", "host_bank_sel_edge",
         "load_mute", "pd_commit_mid", "pd_source_move", "pd_clip",
         "pd_shadow_next", "pd_commit_collision", "pd_commit_lane_en", "pd_commit_clear",
         "pd_commit_abort"]
LANE_MARKS = ("pair", "retune", "equal_time", "offset7", "interp16", "reaction",
              "pd_commit_mid", "pd_shadow_next")
# marks of the first word that a mute silences on a lane that sounds in the word before
MUTE_MARKS = ("pd_commit_collision", "pd_commit_lane_en")

# cycles from the last ADC word of a window to its result at the threads
RESULT_DELAY = 14
# an entry meant to be on time keeps this many cycles to its release at the
# model's dispatch bound, and a deliberately late one is further than
# DELIBERATE_LATE behind it, so the model decides both exactly
MARGIN = 6
DELIBERATE_LATE = -40
# an abort handshake keeps this many cycles from the start of a host burst
# that the testbench still drives
HOST_REACH = 64


TAGS = "|".join(PROFILES)


def parse_name(name):
    match = re.fullmatch(rf"(large|small)-(\d+)((?:-(?:{TAGS}))*)(?:-(reset|abort))?", name)
    if not match:
        raise CaseError(f"bad seed name {name}, want <large|small>-<number>[-<tag>...]"
                        f"[-reset|-abort] with tags {TAGS.replace('|', ', ')}")
    return match.group(1), int(match.group(2)), match.group(4) or "none"


def profile_knobs(name):
    """Knobs set by the tags of a seed's name."""
    knobs = {}
    for tag in re.findall(rf"-({TAGS})(?=-|$)", name):
        knobs.update(PROFILES[tag])
    return knobs


def stream_marks(summary):
    """The first record dropped by the full FIFO, and every illegal bundle."""
    kept = []
    dropped = summary.get("stream", {}).get("dropped", [])
    if dropped:
        kept.append((dropped[0]["dropped_at"] + 1, MARKS.index("result_overflow"), -1))
    for item in summary.get("illegal", []):
        kept.append((item["cycle"], MARKS.index("illegal"), -1))
    return kept


def stream_decided(summary, source):
    """The model decides the FIFO outcome only when the cycles in which
    records enter the FIFO and reach the stream do not change it."""
    stream = summary.get("stream")
    if stream and not stream["decided"]:
        raise CaseError(f"generator fault in {source}, the result FIFO outcome depends on "
                        f"its write and offer cycles (variants {', '.join(stream['disagree'])})")


def marks_of(plan, summary, expected, n_out):
    """Feature marks of one program, kept only where the model shows them."""
    dac = {lane: read_hex(os.path.join(expected, f"dac{lane}.hex")) for lane in range(n_out)}
    faults = summary["faults"]
    kept = []
    for name, cycle, lane in plan["marks"]:
        if name in LANE_MARKS:
            words = dac.get(lane, [])
            if not 0 <= cycle < len(words) or words[cycle] == 0:
                continue
        if name in MUTE_MARKS:
            words = dac.get(lane, [])
            if not 1 <= cycle < len(words) or words[cycle] != 0 or words[cycle - 1] == 0:
                continue
            kept.append((cycle, MARKS.index(name), lane))
            continue
        if name == "pd_commit_clear" and not (faults["lane_late"] or faults["lane_collision"]):
            continue
        if name in ("late", "late_acquire"):
            if not (faults["lane_late"] or faults["ro_late"]):
                continue
            name, cycle = "late", plan["c0"]
        if name == "collision" and not faults["lane_collision"]:
            continue
        if name == "pd_clip" and not summary.get("pd_clip"):
            continue
        if name == "overlap_window" and not faults["ro_collision"]:
            continue
        if name.startswith("host_") and not host_mark_kept(name, cycle, summary):
            continue
        if name == "load_cut":
            # a pulse still sounding in the last word before the cut
            lanes = [k for k, words in sorted(dac.items()) if 0 <= cycle < len(words) and words[cycle]]
            if not lanes:
                continue
            kept.append((cycle, MARKS.index(name), lanes[0]))
            continue
        kept.append((cycle, MARKS.index(name), lane if name in LANE_MARKS else -1))
    for branch in summary.get("branches", []):
        if branch.get("op") == "brr":
            name = "brr_taken" if branch["taken"] else "brr_not_taken"
            kept.append((branch["m"] // 8 + RESULT_DELAY, MARKS.index(name), -1))
    if any("EVENT_OVERFLOW" in names for names in faults["thread"].values()):
        kept.append((plan["cycles"] - 1, MARKS.index("event_overflow"), -1))
    kept += stream_marks(summary)
    # the first word that a load's late entry silences on a sounding lane
    for mute in summary.get("load_mutes", []):
        kept.append((mute["silenced"], MARKS.index("load_mute"), mute["lane"]))
    return sorted(kept)


# host bursts
def host_mark_kept(name, cycle, summary):
    """A host mark stands where the model gives its burst that outcome. An
    edge burst is one whose beats the model splits only once their
    handshake cycles are known."""
    for access in summary.get("host", []):
        if access["cycle"] == cycle:
            if name.endswith("_edge"):
                return access.get("edge", False)
            if name == "host_imem_refused":
                return all(r == tmg_model.SLVERR for r in access["resp"])
            return (tmg_model.SLVERR in access["resp"]) == name.endswith("_refused")
    return False


def write_host(case, stim):
    with open(os.path.join(stim, "host.txt"), "w") as handle:
        for access in case.get("host", []):
            data = " ".join(access.get("data", []))
            handle.write(f"{access['cycle']} {int(access['kind'] == 'write')} "
                         f"{access['addr']:08x} {access['beats']} {data}\n")
    with open(os.path.join(stim, "readback.txt"), "w") as handle:
        for address, beats in case.get("readback", []):
            handle.write(f"{address:08x} {beats}\n")


def check_host(summary, source):
    undecided = summary.get("host_undecided", [])
    if undecided:
        raise CaseError(f"generator fault in {source}, host bursts the model cannot decide: "
                        + "; ".join(f"cycle {c} address {a:08x} ({why})"
                                    for c, a, why in undecided[:4]))


def read_host_seen(folder):
    """Responses, read data and handshake cycles of the bursts the testbench
    drove. A T line gives the case cycle of the address handshake (index -1)
    or of a beat's W or R handshake."""
    seen, timing = {}, {}
    path = os.path.join(folder, "host_seen.txt")
    if not os.path.exists(path):
        return seen, timing
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "W" and len(fields) == 4:
                seen[(int(fields[1]), "write", 0)] = (int(fields[3]), None)
            elif fields and fields[0] == "R" and len(fields) == 6:
                seen[(int(fields[1]), "read", int(fields[3]))] = (int(fields[4]), fields[5])
            elif fields and fields[0] == "T" and len(fields) == 5:
                kind = "write" if fields[2] == "1" else "read"
                entry = timing.setdefault((int(fields[1]), kind), {"address": None, "beats": []})
                if int(fields[3]) < 0:
                    entry["address"] = int(fields[4])
                else:
                    entry["beats"].append(int(fields[4]))
            else:
                raise CaseError(f"unparsed host capture line: {line.strip()}")
    return seen, timing


def compare_host(part, folder, limit=None):
    """Every burst of the program before limit, judged beat by beat at the
    access cycles that its handshakes give, and the read-back after the
    program. Returns the differences and notes on the edge bursts."""
    if not part["case"].get("host"):
        return [], []
    seen, timing = read_host_seen(folder)
    port = tmg_model.HostPort(part["model"])
    try:
        results = port.run(timing)
    except ValueError as error:
        return [f"host bursts: {error}"], []
    differences = list(port.violations)
    differences += [f"burst at cycle {c}, address {a:08x}: outcome left open ({why})"
                    for c, a, why in port.undecided]
    edges = {cycle for name, cycle, _ in part["plan"]["marks"] if name.endswith("_edge")}
    edges |= set(part.get("edges", ()))
    notes = []
    for access in results:
        if limit is not None and access["cycle"] >= limit:
            continue
        head = f"{access['kind']} {access['addr']:08x} at cycle {access['cycle']}"
        if access.get("missing"):
            differences.append(f"{head}: handshakes not seen")
            continue
        if access["cycle"] in edges:
            taken = sum(1 for r in access["resp"] if r == tmg_model.OKAY)
            notes.append(f"{head}: {taken} of {len(access['resp'])} beats taken")
        if access["kind"] == "write":
            got = seen.get((access["cycle"], "write", 0))
            if got is None:
                differences.append(f"{head}: no response")
            elif got[0] != access["bresp"]:
                differences.append(f"{head}: response {got[0]}, expected {access['bresp']}")
            continue
        for beat, (resp, data) in enumerate(zip(access["resp"], access["data"])):
            got = seen.get((access["cycle"], "read", beat))
            if got is None:
                differences.append(f"{head} beat {beat}: nothing seen")
            elif got != (resp, data):
                differences.append(f"{head} beat {beat}: seen response {got[0]} data {got[1]}, "
                                   f"expected {resp} {data}")
    if limit is None:
        differences += compare_readback(part, port, folder, notes)
    return differences, notes


def compare_readback(part, port, folder, notes):
    """The read-back after the program, once as the program left the block
    and once after an abort. Instruction beats of the first are refused while
    a thread sleeps for good."""
    regions = part["case"].get("readback", [])
    if not regions:
        return []
    seen = {}
    path = os.path.join(folder, "back_seen.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 6 or fields[0] != "B":
                    raise CaseError(f"unparsed read-back line: {line.strip()}")
                seen[(int(fields[1]), int(fields[2], 16), int(fields[3]))] = (
                    int(fields[4]), fields[5])
    running = False if part["summary"].get("abort") is not None else part["model"].running_at_end
    if running is None:
        notes.append("read-back before the abort: instruction beats not judged, a thread "
                     "still runs at the end of the program")
    differences = []
    for number, state in ((1, running), (2, False)):
        expected = iter(port.readback(regions, state))
        for address, count in regions:
            for beat in range(count):
                want = next(expected)
                if want is None:
                    continue
                want = (want[0], f"{want[1]:032x}")
                got = seen.get((number, address, beat))
                if got != want:
                    differences.append(
                        f"read-back {number} of {address:08x} beat {beat}: seen "
                        + ("nothing" if got is None else f"response {got[0]} data {got[1]}")
                        + f", expected {want[0]} {want[1]}")
    differences += [f"read-back of {a:08x}: content unknown to the model"
                    for c, a, why in port.undecided if c is None]
    return differences


def prepare(work, name, text, plan, build):
    folder = os.path.join(work, name)
    expected = os.path.join(folder, "expected")
    stim = os.path.join(folder, "stim")
    os.makedirs(folder, exist_ok=True)
    source = os.path.join(folder, f"{name}.tmg")
    with open(source, "w") as handle:
        handle.write(text)
    case_json = os.path.join(folder, "case.json")
    case = run_case.encode(source, case_json, os.path.join(folder, "encoder.log"))
    summary = run_case.run_model(case_json, expected, os.path.join(folder, "model.log"))
    stream_decided(summary, source)
    model = tmg_model.Model(case, adc.record(case)).run()
    close = [e for e in model.entries if DELIBERATE_LATE <= e["margin"] < MARGIN]
    if close:
        raise CaseError(f"generator fault in {source}, entries too close to their release: "
                        + "; ".join(f"thread {e['thread']} {e['op']} at {e['t']} margin "
                                    f"{e['margin']}" for e in close[:4]))
    run_case.write_stimulus(case, expected, stim)
    write_host(case, stim)
    check_host(summary, source)
    with open(os.path.join(stim, "marks.txt"), "w") as handle:
        for cycle, kind, lane in marks_of(plan, summary, expected, build["n_out"]):
            handle.write(f"{cycle} {kind} {lane}\n")
    return {"folder": folder, "expected": expected, "stim": stim, "case": case,
            "summary": summary, "plan": plan, "source": source, "model": model}


def compare_cut(part, cut, kind):
    """A cut program: DAC words before the cut, records as a prefix."""
    case, expected, folder = part["case"], part["expected"], part["folder"]
    differences = run_case.compare_dac(case, expected, folder, cut=cut)
    records, _, _ = run_case.compare_cut_records(expected, folder, part["summary"], cut)
    return differences, records, run_case.state_after_cut(folder, kind)


def compare_full(part):
    case, expected, folder = part["case"], part["expected"], part["folder"]
    dac = run_case.compare_dac(case, expected, folder, part["summary"].get("free_words") or ())
    records, want, got = run_case.compare_records(expected, folder)
    branches, _ = run_case.compare_branches(part["summary"], got)
    faults = run_case.compare_faults(case, part["summary"], folder)
    return dac, records, branches, faults, len(want), len(got)


# abort
def abort_clear(cycle, summary):
    """No fault, lost event or record of the model within reach of an abort
    whose handshake is in cycle."""
    for first, last, what in summary["effects"]:
        after = STREAM_DRAIN if what == "record" else ABORT_GUARD
        if first - ABORT_GUARD <= cycle <= last + after:
            return False
    return all(not access["cycle"] <= cycle <= access["cycle"] + HOST_REACH
               for access in summary.get("host", []))


def place_abort(cut, candidates, span, summary):
    """The drawn cycle if it is clear, else the nearest clear one that plays,
    else the nearest clear one in the span."""
    if abort_clear(cut, summary):
        return cut
    for pool in (candidates, span):
        clear = [c for c in pool if abort_clear(c, summary)]
        if clear:
            return min(clear, key=lambda c: (abs(c - cut), c))
    raise CaseError("generator fault: no cycle of the first program is clear for the abort")


def abort_edge(case, summary, cut, name):
    """Where the program loads the top instruction bundles, a burst whose
    beats straddle the abort handshake (a write of the top 16 bundles or a
    read of the program) and a read of the top bundles after it. Only while
    a thread surely runs at the abort, or the end of the run is open."""
    if not case.get("readback") or summary.get("sequencer", {}).get("sure_end", 0) < cut + 24:
        return []
    rng = random.Random(f"{name}-abort-edge")
    depth = case["build"]["imem_depth"]
    if rng.random() < 0.5:
        edge = {"kind": "write", "addr": 16 * (depth - 16), "cycle": cut - rng.randint(0, 9),
                "beats": 16, "data": [f"{rng.getrandbits(128):032x}" for _ in range(16)]}
    else:
        edge = {"kind": "read", "addr": 0, "cycle": cut - rng.randint(1, 9), "beats": 16}
    return [edge, {"kind": "read", "addr": 16 * (depth - 32), "cycle": cut + 30, "beats": 16}]


def abort_writes(case, cut, name):
    """In a seed of the rate profile, register writes at the port's rate
    around the abort: shadow writes of two lanes, a commit of the first lane
    two cycles before the abort's handshake and one of the second lane two
    cycles after it, then a shadow write and a commit of the first lane."""
    if not profile_knobs(name).get("rate"):
        return []
    rng = random.Random(f"{name}-rate-abort")
    first, second = rng.sample(range(case["build"]["n_out"]), 2)

    def shadow(lane, cycle):
        offset = rng.choice(range(0, 32, 4))
        pair = [rng.uniform(0.6, 1.1) if offset == 8 and j == 0 else rng.uniform(-0.15, 0.15)
                for j in range(2)]
        value = sum((round(v * 0x4000) & 0xFFFF) << (16 * j) for j, v in enumerate(pair))
        return {"addr": 0x400 + 64 * lane + offset, "value": value, "cycle": cycle}

    writes = [shadow(first, cut - 12), shadow(first, cut - 10), shadow(second, cut - 8),
              shadow(second, cut - 6), shadow(second, cut - 4),
              {"addr": REG_PD_COMMIT, "value": 1 << first, "cycle": cut - 2},
              {"addr": REG_PD_COMMIT, "value": 1 << second, "cycle": cut + 2},
              shadow(first, cut + 4),
              {"addr": REG_PD_COMMIT, "value": 1 << first, "cycle": cut + 6}]
    return writes


def abort_case(case, cut, edge=(), around=()):
    """The case as the testbench runs it: stimulus from 16 cycles before the
    abort on is not driven, except the bursts across the abort and the
    writes around it, and the abort handshake falls in cycle cut."""
    limit = cut - 16
    cut_case = dict(case)
    cut_case["regs"] = [w for w in case["regs"] if w.get("cycle", -1) < limit]
    cut_case["regs"] += sorted(list(around) + [{"addr": tmg_model.REG_CTRL,
                                                "value": tmg_model.CTRL_ABORT, "cycle": cut}],
                               key=lambda w: w["cycle"])
    cut_case["triggers"] = [t for t in case.get("triggers", []) if t["cycle"] < limit]
    cut_case["syncs"] = [c for c in case.get("syncs", []) if c < limit]
    cut_case["host"] = [a for a in case.get("host", []) if a["cycle"] < limit] + list(edge)
    cut_case["reads"] = [r for r in case.get("reads", []) if r["cycle"] < limit]
    return cut_case


def prepare_abort(part, cut, build, name):
    folder = part["folder"]
    expected = os.path.join(folder, "expected_abort")
    case_json = os.path.join(folder, "case_abort.json")
    edge = abort_edge(part["case"], part["summary"], cut, name)
    around = abort_writes(part["case"], cut, name)
    case = abort_case(part["case"], cut, edge, around)
    with open(case_json, "w") as handle:
        json.dump(case, handle, indent=1)
    summary = run_case.run_model(case_json, expected, os.path.join(folder, "model_abort.log"))
    stream_decided(summary, case_json)
    check_host(summary, case_json)
    # the testbench drives the writes of the cut case as they stand, the abort among them
    run_case.write_stimulus(case, expected, part["stim"])
    write_host(case, part["stim"])
    # marks past the abort are never reached
    kept = [(cycle, kind, lane) for cycle, kind, lane
            in marks_of(part["plan"], summary, expected, build["n_out"]) if cycle <= cut]
    if edge and host_mark_kept("host_abort_edge", edge[0]["cycle"], summary):
        kept.append((edge[0]["cycle"], MARKS.index("host_abort_edge"), -1))
    if around:
        kept.append((cut, MARKS.index("pd_commit_abort"), -1))
    with open(os.path.join(part["stim"], "marks.txt"), "w") as handle:
        for cycle, kind, lane in sorted(kept):
            handle.write(f"{cycle} {kind} {lane}\n")
    # the comparison takes the writes and reads that the testbench drives
    model = tmg_model.Model(case, adc.record(case)).run()
    return dict(part, case=case, expected=expected, summary=summary, model=model,
                edges=[edge[0]["cycle"]] if edge else [])


def main(argv):
    parser = argparse.ArgumentParser(description="run one random seed on tmg_top")
    parser.add_argument("name", help="<large|small>-<number>[-<tag>...][-reset|-abort], "
                                     "or a .tmg program")
    parser.add_argument("--out", help="work folder")
    parser.add_argument("--verilator", action="store_true", help="simulate in Verilator")
    parser.add_argument("--files", default=run_case.TB_LIST)
    parser.add_argument("--knob", action="append", default=[], metavar="NAME=VALUE",
                        help="override a generator knob, for example collision=0.5")
    parser.add_argument("--cut", type=int, metavar="CYCLE",
                        help="cut the first program in this cycle instead of the drawn one")
    args = parser.parse_args(argv)
    knobs = parse_knobs(parser, args.knob)
    try:
        if args.name.endswith(".tmg"):
            # a written program through the same plan and comparison
            with open(args.name) as handle:
                first_text = handle.read()
            match = re.search(r"^build (\w+)", first_text, re.M)
            build_name, number, cut_kind = match.group(1) if match else "large", 1, "none"
            first_plan = {"marks": [], "c0": 0, "cycles": 0}
            # cut reset|abort at CYCLE, and the program after the line next
            # runs on the block as the cut leaves it
            written_cut = re.search(r"^cut (reset|abort) at (\d+)\s*$", first_text, re.M)
            second_text = None
            if written_cut:
                cut_kind, args.cut = written_cut.group(1), int(written_cut.group(2))
                first_text, _, second_text = re.sub(r"^cut .*$", "", first_text,
                                                    flags=re.M).partition("\nnext\n")
                if not second_text.strip():
                    raise CaseError(f"{args.name}: a cut program needs a next program")
                if match and f"build {build_name}" not in second_text:
                    second_text = f"build {build_name}\n" + second_text
            label = os.path.splitext(os.path.basename(args.name))[0]
        else:
            build_name, number, cut_kind = parse_name(args.name)
            knobs = dict(profile_knobs(args.name), **knobs)
            # an abort keeps the active banks, so the first program of an
            # abort seed leaves them as they were loaded
            first_knobs = dict(knobs, bank_swap=0, host_bank_sel=0) if cut_kind == "abort" \
                else knobs
            # a reset drops the records held in a stall, which the prefix
            # check of a cut program would count as lost
            if cut_kind == "reset":
                first_knobs = dict(first_knobs, stream_stall=0)
            first_text, first_plan = Generator(f"{build_name}-{number}-0", build_name,
                                               first_knobs).generate()
            label = args.name
        args.seed = number
        work = run_case.work_folder(args, "build", "random", label)
        build = BUILDS[build_name]
        parts = [prepare(work, "program0", first_text, first_plan, build)]
        cut = 0
        if cut_kind != "none":
            # the cut falls in a cycle in which some lane plays, if there is one
            rng = random.Random(f"{build_name}-{number}-cut")
            span = range(first_plan["c0"] + 40, first_plan["cycles"] - 80)
            dac = [read_hex(os.path.join(parts[0]["expected"], f"dac{lane}.hex"))
                   for lane in range(build["n_out"])]
            playing = [c for c in span if any(c < len(words) and words[c] for words in dac)]
            cut = rng.choice(playing or list(span)) if playing or span else None
            if args.cut is not None:
                cut = args.cut
                if cut_kind == "abort" and not abort_clear(cut, parts[0]["summary"]):
                    print(f"note: cycle {cut} is not clear of the model's faults and records")
            elif cut_kind == "abort":
                cut = place_abort(cut, playing, span, parts[0]["summary"])
            if cut_kind == "abort":
                parts[0] = prepare_abort(parts[0], cut, build, args.name)
            # an abort keeps the active banks, so the next program loads the other one
            bank = 0 if cut_kind == "abort" else 1
            if args.name.endswith(".tmg"):
                text, plan = second_text, {"marks": [], "c0": 0, "cycles": 0}
            else:
                text, plan = Generator(f"{build_name}-{number}-1", build_name, knobs,
                                       bank=bank).generate()
            parts.append(prepare(work, "program1", text, plan, build))

        plan_file = os.path.join(work, "plan.txt")
        with open(plan_file, "w") as handle:
            for k, part in enumerate(parts):
                kind = CUTS[cut_kind] if k == 0 else 0
                handle.write(f"{part['stim']} {part['folder']} {part['case']['cycles']} {kind} "
                             f"{cut if k == 0 else 0}\n")
        # where a program uses the predistorter, the first access after a
        # reset reads its reset set, and an abort is followed by the identity
        first_access = ["+pd"] if any(run_case.uses_predistorter(part["case"])
                                      for part in parts) else []
        status, errors, warnings, log = run_case.simulate(
            args, build, [f"+plan={plan_file}", f"+stream_seed={number}"] + first_access, work)
        for line in warnings:
            print(line)
        failed = status != 0 or bool(errors)
        for k, part in enumerate(parts):
            if not os.path.exists(os.path.join(part["folder"], "regs_seen.txt")):
                raise CaseError(f"simulation ended early (exit {status}), see {log}\n{tail(log)}")
            summary = part["summary"]
            title = os.path.relpath(part["source"], work)
            if k == 0 and cut_kind == "reset":
                dac, records, state = compare_cut(part, cut, cut_kind)
                print(f"{title}: cut by {cut_kind} at cycle {cut} of {part['case']['cycles']}")
                report("DAC words before the cut (lane, cycle, timebase, expected, seen)", dac)
                report("result records before the cut", records)
                report(f"state after the {cut_kind}", state)
                # a burst still open at the reset gets no response
                host, notes = compare_host(part, part["folder"], cut - HOST_REACH)
                for line in notes:
                    print(f"note: {line}")
                report("host bursts before the cut", host)
                failed |= bool(dac or records or state or host)
            else:
                dac, records, branches, faults, want, got = compare_full(part)
                if k == 0 and cut_kind == "abort":
                    free = summary["free_words"]
                    print(f"{title}: cut by abort at cycle {cut}, words of cycles {free[0]} "
                          f"to {free[1]} free")
                print(f"{title}: {part['case']['cycles']} cycles, {want} records expected, "
                      f"{got} seen, {len(summary['branches'])} branches, faults "
                      f"{json.dumps(summary['faults'])}, least margin {summary['min_margin']}")
                report("DAC words (lane, cycle, timebase, expected, seen)", dac)
                report("result records", records)
                report("branch outcomes", branches)
                report("fault registers", faults)
                host, notes = compare_host(part, part["folder"])
                for line in notes:
                    print(f"note: {line}")
                report("host bursts", host)
                failed |= bool(dac or records or branches or faults or host)
        run_case.report_simulation(status, errors, log)
    except (CaseError, OSError) as error:
        print(f"FAIL: {error}")
        return 1
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
