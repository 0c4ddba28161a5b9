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
from run_case import CaseError, report, run, tail  # noqa: E402
from tmg_gen import PROFILES, Generator, parse_knobs  # noqa: E402

ROOT = run_case.ROOT
BUILDS = {
    "large": {"n_out": 8, "n_ro": 2, "n_thr": 8, "imem_depth": 4096},
    "small": {"n_out": 2, "n_ro": 1, "n_thr": 4, "imem_depth": 1024},
}
CUTS = {"none": 0, "reset": 1, "abort": 2}

# the order of the testbench's mark_kind_t
MARKS = ["pair", "retune", "equal_time", "offset7", "interp16", "late", "collision",
         "adjacent_windows", "overlap_window", "brr_taken", "brr_not_taken", "wait_wake",
         "timer", "trigger", "reaction", "event_overflow", "result_overflow", "illegal"]
LANE_MARKS = ("pair", "retune", "equal_time", "offset7", "interp16", "reaction")

# records of a cut program that must have left the stream before the cut
STREAM_DRAIN = 64
# cycles from the last ADC word of a window to its result at the threads
RESULT_DELAY = 14
# an entry meant to be on time keeps this many cycles to its release at the
# model's dispatch bound, and a deliberately late one is further than
# DELIBERATE_LATE behind it, so the model decides both exactly
MARGIN = 6
DELIBERATE_LATE = -40


def parse_name(name):
    match = re.fullmatch(r"(large|small)-(\d+)((?:-(?:%s))*)(?:-(reset|abort))?"
                         % "|".join(PROFILES), name)
    if not match:
        raise CaseError(f"bad seed name {name}, want <large|small>-<number>[-<profile>]"
                        f"[-reset|-abort], profiles {', '.join(PROFILES)}")
    return match.group(1), int(match.group(2)), match.group(4) or "none"


def profile_knobs(name, knobs):
    """Knobs of the profiles that a seed's name carries, under the ones given."""
    merged = {}
    for tag in name.split("-")[2:]:
        merged.update(PROFILES.get(tag, {}))
    return dict(merged, **knobs)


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


def read_dac(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle.read().split()]


def marks_of(plan, summary, expected, n_out):
    """Feature marks of one program, kept only where the model shows them."""
    dac = {lane: read_dac(os.path.join(expected, f"dac{lane}.hex")) for lane in range(n_out)}
    faults = summary["faults"]
    kept = []
    for name, cycle, lane in plan["marks"]:
        if name in LANE_MARKS:
            words = dac.get(lane, [])
            if not 0 <= cycle < len(words) or words[cycle] == 0:
                continue
        if name in ("late", "late_acquire"):
            if not (faults["lane_late"] or faults["ro_late"]):
                continue
            name, cycle = "late", plan["c0"]
        if name == "collision" and not faults["lane_collision"]:
            continue
        if name == "overlap_window" and not faults["ro_collision"]:
            continue
        kept.append((cycle, MARKS.index(name), lane if name in LANE_MARKS else -1))
    for branch in summary.get("branches", []):
        if branch.get("op") == "brr":
            name = "brr_taken" if branch["taken"] else "brr_not_taken"
            kept.append((branch["m"] // 8 + RESULT_DELAY, MARKS.index(name), -1))
    if any("EVENT_OVERFLOW" in names for names in faults["thread"].values()):
        kept.append((plan["cycles"] - 1, MARKS.index("event_overflow"), -1))
    kept += stream_marks(summary)
    return sorted(kept)


def prepare(work, name, text, plan, build):
    folder = os.path.join(work, name)
    expected = os.path.join(folder, "expected")
    stim = os.path.join(folder, "stim")
    os.makedirs(folder, exist_ok=True)
    source = os.path.join(folder, f"{name}.tmg")
    with open(source, "w") as handle:
        handle.write(text)
    case_json = os.path.join(folder, "case.json")
    if run([sys.executable, run_case.ENCODER, source, "-o", case_json],
           os.path.join(folder, "encoder.log")) != 0:
        raise CaseError(f"encoder failed on {source}:\n{tail(os.path.join(folder, 'encoder.log'))}")
    if run([sys.executable, run_case.MODEL, case_json, "--out", expected],
           os.path.join(folder, "model.log"), cwd=os.path.dirname(run_case.MODEL)) != 0:
        raise CaseError(f"model failed on {source}:\n{tail(os.path.join(folder, 'model.log'))}")
    with open(case_json) as handle:
        case = json.load(handle)
    with open(os.path.join(expected, "expected.json")) as handle:
        summary = json.load(handle)
    stream_decided(summary, source)
    model = tmg_model.Model(case, adc.record(case)).run()
    close = [e for e in model.entries if DELIBERATE_LATE <= e["margin"] < MARGIN]
    if close:
        raise CaseError(f"generator fault in {source}, entries too close to their release: "
                        + "; ".join(f"thread {e['thread']} {e['op']} at {e['t']} margin "
                                    f"{e['margin']}" for e in close[:4]))
    run_case.write_stimulus(case, expected, stim)
    with open(os.path.join(stim, "marks.txt"), "w") as handle:
        for cycle, kind, lane in marks_of(plan, summary, expected, build["n_out"]):
            handle.write(f"{cycle} {kind} {lane}\n")
    return {"folder": folder, "expected": expected, "stim": stim, "case": case,
            "summary": summary, "plan": plan, "source": source}


def dac_seen(folder):
    """DAC words by (lane, case cycle); a line without its cycle is keyed by
    its timebase."""
    seen = {}
    with open(os.path.join(folder, "dac_seen.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) not in (3, 4):
                raise CaseError(f"unparsed DAC capture line: {line.strip()}")
            cycle = int(fields[3]) if len(fields) == 4 else int(fields[1], 16) // 8
            seen[(int(fields[0]), cycle)] = int(fields[2], 16)
    return seen


def compare_dac(case, expected, folder, cut=None):
    seen = dac_seen(folder)
    differences = []
    for lane in range(case["build"]["n_out"]):
        words = read_dac(os.path.join(expected, f"dac{lane}.hex"))
        for k, word in enumerate(words if cut is None else words[:cut]):
            got = seen.get((lane, k))
            if got != word:
                differences.append((k, lane, word, got))
    return [f"lane {lane}, cycle {k}: expected {word:032x}, seen "
            + ("nothing" if got is None else f"{got:032x}")
            for k, lane, word, got in sorted(differences)]


def compare_cut(part, cut, kind):
    """A cut program: DAC words before the cut, records as a prefix."""
    case, expected, folder = part["case"], part["expected"], part["folder"]
    differences = compare_dac(case, expected, folder, cut)
    want = run_case.read_hex(os.path.join(expected, "results.hex"))
    cycles = [r["cycle"] for r in part["summary"]["records"]]
    with open(os.path.join(folder, "results_seen.txt")) as handle:
        got = [int(line.split()[0], 16) for line in handle if line.strip()]
    records = []
    for k, value in enumerate(got):
        if k >= len(want) or want[k] != value:
            records.append(f"record {k}: seen {value:032x}, expected "
                           + (f"{want[k]:032x}" if k < len(want) else "nothing"))
    needed = sum(1 for c in cycles if c < cut - STREAM_DRAIN)
    if len(got) < needed:
        records.append(f"{len(got)} records seen, {needed} finished before cycle "
                       f"{cut - STREAM_DRAIN}")
    regs = {}
    with open(os.path.join(folder, "regs_seen.txt")) as handle:
        for line in handle:
            address, value, resp = line.split()
            regs[int(address, 16)] = int(value, 16)
    state = []
    if regs.get(run_case.REG_THREAD_STATE) != 0:
        state.append(f"THREAD_STATE {regs.get(run_case.REG_THREAD_STATE):08x} after the {kind}")
    if regs.get(run_case.REG_STATUS, 0) & 1:
        state.append(f"STATUS.RUNNING set after the {kind}")
    if kind == "reset":
        for address in (run_case.REG_LANE_FAULT, run_case.REG_RO_FAULT,
                        run_case.REG_THREAD_FAULT, run_case.REG_MISC_FAULT):
            if regs.get(address) != 0:
                state.append(f"register {address:03x} reads {regs.get(address):08x} after reset")
    return differences, records, state


def compare_full(part):
    case, expected, folder = part["case"], part["expected"], part["folder"]
    dac = compare_dac(case, expected, folder)
    records, want, got = run_case.compare_records(expected, folder)
    branches, _ = run_case.compare_branches(part["summary"], got)
    faults = run_case.compare_faults(case, part["summary"], folder)
    return dac, records, branches, faults, len(want), len(got)


def main(argv):
    parser = argparse.ArgumentParser(description="run one random seed on tmg_top")
    parser.add_argument("name", help="<large|small>-<number>[-reset|-abort], or a .tmg program")
    parser.add_argument("--out", help="work folder")
    parser.add_argument("--verilator", action="store_true", help="simulate in Verilator")
    parser.add_argument("--files", default=run_case.TB_LIST)
    parser.add_argument("--knob", action="append", default=[], metavar="NAME=VALUE",
                        help="override a generator knob, for example collision=0.5")
    args = parser.parse_args(argv)
    knobs = profile_knobs(args.name, parse_knobs(parser, args.knob))
    try:
        if args.name.endswith(".tmg"):
            # a written program through the same plan and comparison
            with open(args.name) as handle:
                first_text = handle.read()
            match = re.search(r"^build (\w+)", first_text, re.M)
            build_name, number, cut_kind = match.group(1) if match else "large", 1, "none"
            first_plan = {"marks": [], "c0": 0, "cycles": 0}
            label = os.path.splitext(os.path.basename(args.name))[0]
        else:
            build_name, number, cut_kind = parse_name(args.name)
            # an abort keeps the active banks, so the first program of an
            # abort seed leaves them as they were loaded
            first_knobs = dict(knobs, bank_swap=0) if cut_kind == "abort" else knobs
            # a cut drops the records held in a stall, which the prefix check
            # of a cut program would count as lost
            if cut_kind != "none":
                first_knobs = dict(first_knobs, stream_stall=0)
            first_text, first_plan = Generator(f"{build_name}-{number}-0", build_name,
                                               first_knobs).generate()
            label = args.name
        args.seed = number
        work = os.path.abspath(args.out or os.environ.get("TMG_OUT")
                               or os.path.join(ROOT, "build", "random", label))
        os.makedirs(work, exist_ok=True)
        build = BUILDS[build_name]
        parts = [prepare(work, "program0", first_text, first_plan, build)]
        cut = 0
        if cut_kind != "none":
            # the cut falls in a cycle in which some lane plays, if there is one
            rng = random.Random(f"{build_name}-{number}-cut")
            span = range(first_plan["c0"] + 40, first_plan["cycles"] - 80)
            dac = [read_dac(os.path.join(parts[0]["expected"], f"dac{lane}.hex"))
                   for lane in range(build["n_out"])]
            playing = [c for c in span if any(c < len(words) and words[c] for words in dac)]
            cut = rng.choice(playing or list(span))
            # an abort keeps the active banks, so the next program loads the other one
            bank = 0 if cut_kind == "abort" else 1
            text, plan = Generator(f"{build_name}-{number}-1", build_name, knobs,
                                   bank=bank).generate()
            parts.append(prepare(work, "program1", text, plan, build))

        plan_file = os.path.join(work, "plan.txt")
        with open(plan_file, "w") as handle:
            for k, part in enumerate(parts):
                kind = CUTS[cut_kind] if k == 0 else 0
                handle.write(f"{part['stim']} {part['folder']} {part['case']['cycles']} {kind} "
                             f"{cut if k == 0 else 0}\n")
        status, errors, warnings, log = run_case.simulate(
            args, build, [f"+plan={plan_file}", f"+stream_seed={number}"], work)
        for line in warnings:
            print(line)
        failed = status != 0 or bool(errors)
        for k, part in enumerate(parts):
            if not os.path.exists(os.path.join(part["folder"], "regs_seen.txt")):
                raise CaseError(f"simulation ended early (exit {status}), see {log}\n{tail(log)}")
            summary = part["summary"]
            title = os.path.relpath(part["source"], work)
            if k == 0 and cut_kind != "none":
                dac, records, state = compare_cut(part, cut, cut_kind)
                print(f"{title}: cut by {cut_kind} at cycle {cut} of {part['case']['cycles']}")
                report("DAC words before the cut (lane, cycle, expected, seen)", dac)
                report("result records before the cut", records)
                report(f"state after the {cut_kind}", state)
                failed |= bool(dac or records or state)
            else:
                dac, records, branches, faults, want, got = compare_full(part)
                print(f"{title}: {part['case']['cycles']} cycles, {want} records expected, "
                      f"{got} seen, {len(summary['branches'])} branches, faults "
                      f"{json.dumps(summary['faults'])}, least margin {summary['min_margin']}")
                report("DAC words (lane, cycle, expected, seen)", dac)
                report("result records", records)
                report("branch outcomes", branches)
                report("fault registers", faults)
                failed |= bool(dac or records or branches or faults)
        if errors:
            print(f"testbench errors ({len(errors)}), the first:")
            for line in errors[:run_case.SHOWN]:
                print("  " + line)
        if status != 0:
            print(f"simulator exit status {status}, see {log}")
    except (CaseError, OSError) as error:
        print(f"FAIL: {error}")
        return 1
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
