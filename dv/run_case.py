#!/usr/bin/env python3
import argparse
import json
import os
import re
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "gen"))

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ENCODER = os.path.join(ROOT, "dv", "encoder", "tmg_asm.py")
MODEL = os.path.join(ROOT, "dv", "model", "tmg_model.py")
TB_LIST = os.path.join("dv", "tb", "tb.f")
DIRECTED = os.path.join(ROOT, "dv", "tb", "tb_directed.svh")
SHOWN = 8
ERROR_LINE = re.compile(r"^(ERROR|FATAL)\b|: error:|^%Error|^%Fatal|^Error:", re.IGNORECASE)

REG_STATUS = 0x00C
REG_LANE_FAULT = 0x040
REG_RO_FAULT = 0x044
REG_THREAD_FAULT = 0x048
REG_MISC_FAULT = 0x04C
REG_THREAD_STATE = 0x034
REG_RESULT_LEVEL = 0x054
REG_RESULT_DROPS = 0x058
REG_IRQ_EN = 0x050
REG_PD_COMMIT = 0x064
REG_PD_CLIP = 0x068
PD_FIRST = 0x400
PD_LAST = 0x5FC
IRQ_CLIP = 4
ACTIVE_STATES = (1, 2, 3)
# a case cut by an abort or a reset: "abort at CYCLE" or "reset at CYCLE" in
# its program, and the program that runs after the cut below a line "after
# abort" or "after reset"
CUT_AT = re.compile(r"^(abort|reset) at (\d+)[ \t]*$", re.M)
AFTER_CUT = re.compile(r"^after (abort|reset)[ \t]*$", re.M)
CUTS = {"none": 0, "reset": 1, "abort": 2}
BUILDS = {
    "large": {"n_out": 8, "n_ro": 2, "n_thr": 8, "imem_depth": 4096},
    "small": {"n_out": 2, "n_ro": 1, "n_thr": 4, "imem_depth": 1024},
}
REG_CTRL = 0x008
CTRL_ABORT = 2
# the abort handshake keeps this many cycles from the span in which the model
# lets the design raise a fault or lose an event, and STREAM_DRAIN from a
# record, so that the outcome at the abort is decided
ABORT_GUARD = 8
STREAM_DRAIN = 64


class CaseError(Exception):
    pass


def directed_tests():
    with open(DIRECTED) as handle:
        return re.findall(r"^task automatic test_(\w+)\(", handle.read(), re.M)


def run(command, log, cwd=ROOT, env=None):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        try:
            done = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  env=env)
        except FileNotFoundError as error:
            raise CaseError(f"tool not found: {error.filename}") from None
    return done.returncode


def tail(log, count=25):
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    return "\n".join(lines[-count:])


def work_folder(args, *default):
    """The folder named by --out or TMG_OUT, else the default below the
    repository root."""
    work = os.path.abspath(args.out or os.environ.get("TMG_OUT") or os.path.join(ROOT, *default))
    os.makedirs(work, exist_ok=True)
    return work


def encode(source, case_json, log):
    if run([sys.executable, ENCODER, source, "-o", case_json], log) != 0:
        raise CaseError(f"encoder failed on {source}:\n{tail(log)}")
    with open(case_json) as handle:
        return json.load(handle)


def run_model(case_json, expected, log):
    if run([sys.executable, MODEL, case_json, "--out", expected], log,
           cwd=os.path.dirname(MODEL)) != 0:
        raise CaseError(f"model failed on {case_json}:\n{tail(log)}")
    with open(os.path.join(expected, "expected.json")) as handle:
        return json.load(handle)


def params(build):
    return [f"-GN_OUT={build['n_out']}", f"-GN_RO={build['n_ro']}",
            f"-GN_THR={build['n_thr']}", f"-GIMEM_DEPTH={build['imem_depth']}"]


def team_command(seed):
    command = os.environ.get("TMG_SIM")
    if command:
        return shlex.split(command)
    # ask the Makefile for the simulator command of the build flow
    rule = "print-sim: ; @echo $(SIM) $(call SIM_RANDOM_START,$(TOP))"
    done = subprocess.run(["make", "-s", "--no-print-directory", f"SEED={seed}", f"--eval={rule}",
                           "print-sim"], cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0 or not done.stdout.strip():
        raise CaseError("cannot get the simulator command from the Makefile")
    return shlex.split(done.stdout.strip())


def file_list(path, seen=None):
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-f "):
                files += file_list(line[3:].strip())
            else:
                files.append(line)
    return files


def check_sources(tb_list):
    missing = [f for f in file_list(tb_list) if not os.path.exists(os.path.join(ROOT, f))]
    if missing:
        raise CaseError("missing source files: " + ", ".join(missing))


def verilator_binary(build, work, tb_list):
    sources = [os.path.join(ROOT, f) for f in file_list(tb_list)] + [DIRECTED]
    tag = os.path.splitext(os.path.basename(tb_list))[0]
    folder = os.path.join(work, f"verilator_{tag}_{build['n_out']}_{build['n_ro']}_{build['n_thr']}")
    binary = os.path.join(folder, "tb")
    if os.path.exists(binary):
        built = os.path.getmtime(binary)
        if all(os.path.getmtime(s) < built for s in sources):
            return binary
    os.makedirs(folder, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--top-module", "tb", "-f", tb_list, "-Mdir", folder, "-o", "tb",
               "-j", str(min(8, os.cpu_count() or 2))] + params(build)
    log = os.path.join(folder, "build.log")
    if run(command, log) != 0 or not os.path.exists(binary):
        raise CaseError(f"Verilator build failed, see {log}\n{tail(log)}")
    return binary


def simulate(args, build, plusargs, work):
    log = os.path.join(work, "sim.log")
    check_sources(args.files)
    if args.verilator:
        binary = verilator_binary(build, os.path.join(ROOT, "build", "tb"), args.files)
        command = [binary, f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2", "+verilator+error+limit+100"] + plusargs
    else:
        command = team_command(args.seed) + ["-f", args.files, "--top", "tb"] + params(build) \
            + plusargs
    status = run(command, log)
    with open(log, errors="replace") as handle:
        text = handle.read()
    errors = [line for line in text.splitlines() if ERROR_LINE.search(line)]
    warnings = [line for line in text.splitlines() if line.startswith("WARNING")]
    return status, errors, warnings, log


def report_simulation(status, errors, log):
    """Prints the first testbench errors and a failed exit status, and
    tells whether either is there."""
    if errors:
        print(f"testbench errors ({len(errors)}), the first:")
        for line in errors[:SHOWN]:
            print("  " + line)
    if status != 0:
        print(f"simulator exit status {status}, see {log}")
    return bool(errors) or status != 0


def write_stimulus(case, expected, stim):
    os.makedirs(stim, exist_ok=True)
    with open(os.path.join(stim, "mem.txt"), "w") as handle:
        for address, data in case["mem_writes"]:
            handle.write(f"{address:08x} {data}\n")
    with open(os.path.join(stim, "regs.txt"), "w") as handle:
        for write in case["regs"]:
            handle.write(f"{write['addr']:04x} {write['value'] & 0xFFFFFFFF:08x} "
                         f"{write.get('cycle', -1)} {write.get('resp', 0)}\n")
    with open(os.path.join(stim, "trig.txt"), "w") as handle:
        for trigger in case.get("triggers", []):
            handle.write(f"{trigger['input']} {trigger['cycle']}\n")
    with open(os.path.join(stim, "sync.txt"), "w") as handle:
        for cycle in case.get("syncs", []):
            handle.write(f"{cycle}\n")
    with open(os.path.join(stim, "reads.txt"), "w") as handle:
        for read in case.get("reads", []):
            handle.write(f"{read['addr']:04x} {read['cycle']}\n")
    ready = os.path.join(expected, "tready.txt")
    if os.path.exists(ready):
        shutil.copy(ready, os.path.join(stim, "tready.txt"))
    for r in range(case["build"]["n_ro"]):
        source = os.path.join(expected, f"adc{r}.hex")
        if os.path.exists(source):
            shutil.copy(source, os.path.join(stim, f"adc{r}.hex"))


def read_hex(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle.read().split()]


def dac_seen(work):
    """DAC words by (lane, case cycle), with the timebase seen in that cycle.
    A capture line without its case cycle is keyed by its timebase."""
    seen = {}
    with open(os.path.join(work, "dac_seen.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) not in (3, 4):
                raise CaseError(f"unparsed DAC capture line: {line.strip()}")
            time = int(fields[1], 16)
            cycle = int(fields[3]) if len(fields) == 4 else time // 8
            seen[(int(fields[0]), cycle)] = (int(fields[2], 16), time)
    return seen


def compare_dac(case, expected, work, free=(), cut=None):
    """Every word but those of the span free, which the manual leaves open
    after an abort, and those from a reset cut on."""
    differences = []
    seen = dac_seen(work)
    timebase = read_hex(os.path.join(expected, "timebase.hex"))
    for lane in range(case["build"]["n_out"]):
        path = os.path.join(expected, f"dac{lane}.hex")
        if not os.path.exists(path):
            raise CaseError(f"expected file {path} missing")
        for k, word in enumerate(read_hex(path)):
            # words that the manual leaves free after an abort, and words
            # after a reset
            if free and free[0] <= k <= free[1] or cut is not None and k >= cut:
                continue
            got, time = seen.get((lane, k), (None, None))
            if got != word or time != timebase[k]:
                differences.append((k, lane, word, got, time))
    differences.sort()
    return [f"lane {lane}, cycle {k} (timebase {timebase[k]:012x}, seen "
            + ("nothing" if time is None else f"{time:012x}") + f"): expected {word:032x}, seen "
            + ("nothing" if got is None else f"{got:032x}")
            for k, lane, word, got, time in differences]


def compare_records(expected, work):
    want = read_hex(os.path.join(expected, "results.hex"))
    got = []
    with open(os.path.join(work, "results_seen.txt")) as handle:
        for line in handle:
            got.append(int(line.split()[0], 16))
    differences = []
    for k in range(max(len(want), len(got))):
        a = f"{want[k]:032x}" if k < len(want) else "nothing"
        b = f"{got[k]:032x}" if k < len(got) else "nothing"
        if a != b:
            differences.append(f"record {k}: expected {a}, seen {b}")
    return differences, want, got


def compare_branches(summary, records):
    differences = []
    lines = []
    for branch in summary.get("branches", []):
        if branch.get("op") != "brr":
            continue
        key = (branch["lane"], branch["tone"], branch["m"] & ((1 << 48) - 1))
        match = [r for r in records
                 if ((r >> 48) & 0xF, (r >> 52) & 0x7, r & ((1 << 48) - 1)) == key]
        text = (f"thread {branch['thread']} brr r{branch['lane']}.t{branch['tone']} at M={branch['m']}:"
                f" bit {branch['bit']}, {'taken' if branch['taken'] else 'not taken'}")
        if not match and dropped_record(summary, key, "dropped"):
            lines.append(text + ", its record dropped by the full result FIFO")
            continue
        if not match and dropped_record(summary, key, "flushed"):
            lines.append(text + ", its record discarded by the abort")
            continue
        if not match:
            differences.append(text + ", no result record for it")
        elif any(((r >> 55) & 1) != branch["bit"] for r in match):
            differences.append(text + ", record carries the other bit")
        lines.append(text)
    return differences, lines


def dropped_record(summary, key, how):
    dropped = summary.get("stream", {}).get(how, [])
    return any((r["lane"], r["tone"], r["m"] & ((1 << 48) - 1)) == key for r in dropped)


def expected_irq(case, summary):
    """irq_o from the expected fault bits and the last IRQ_EN write, or None
    when it rests on a CLIP bit that the model leaves open."""
    enable = 0
    for write in case["regs"]:
        if write["addr"] == REG_IRQ_EN:
            enable = write["value"]
    faults = summary["faults"]
    groups = [faults["lane_late"] or faults["lane_collision"],
              faults["ro_late"] or faults["ro_collision"],
              any(faults["thread"].values()),
              summary.get("stream", {}).get("overflow", False),
              summary.get("pd_clip")]
    high = any(bool(g) and (enable >> k) & 1 for k, g in enumerate(groups))
    if not high and summary.get("pd_clip_open") and (enable >> IRQ_CLIP) & 1:
        return None
    return int(high)


def irq_judged(case):
    """irq_o is given in every cycle when no IRQ_EN write enables a group
    other than the predistorter clip."""
    return all(w["value"] & ~(1 << IRQ_CLIP) == 0 for w in case["regs"]
               if w["addr"] == REG_IRQ_EN)


def compare_irq_trace(case, summary, work, differences):
    """irq_o in every case cycle against the clip group of the model."""
    runs = summary.get("irq_clip")
    if runs is None or not irq_judged(case):
        return
    path = os.path.join(work, "irq_trace.txt")
    if not os.path.exists(path):
        differences.append("irq_o: no trace from the testbench")
        return
    seen = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 2:
                raise CaseError(f"unparsed irq_o trace line: {line.strip()}")
            seen[int(fields[0])] = fields[1]
    if 0 not in seen:
        differences.append("irq_o: the trace has no value for cycle 0")
        return
    value = None
    wrong, open_cycles = [], 0
    for first, last, want in runs:
        for cycle in range(first, last + 1):
            value = seen.get(cycle, value)
            if want is None:
                open_cycles += 1
            elif value != str(want):
                if wrong and wrong[-1][1] == cycle - 1 and wrong[-1][2:] == [want, value]:
                    wrong[-1][1] = cycle
                else:
                    wrong.append([cycle, cycle, want, value])
    for first, last, want, value in wrong:
        differences.append(f"irq_o in cycles {first} to {last}: expected {want}, seen {value}")
    if open_cycles:
        print(f"note: irq_o is not compared in {open_cycles} cycles, where the model leaves "
              "a CLIP bit open")


def compare_stream(case, summary, regs, differences):
    """Drop count, overflow flag, FIFO level and irq_o after the drain."""
    stream = summary.get("stream", {})
    drops = stream.get("drops", 0)
    overflow = int(stream.get("overflow", False))
    for name, address, want in (("MISC_FAULT.RESULT_OVERFLOW", REG_MISC_FAULT, overflow << 1),
                                ("RESULT_DROPS", REG_RESULT_DROPS, drops),
                                ("RESULT_LEVEL", REG_RESULT_LEVEL, 0)):
        value, resp = regs.get(address, (None, None))
        field_mask = 0x2 if address == REG_MISC_FAULT else 0xFFFFFFFF
        if resp != 0:
            differences.append(f"{name}: read response {resp}")
        elif value & field_mask != want:
            differences.append(f"{name}: expected {want:08x}, seen {value & field_mask:08x}")
    irq = regs.get("irq")
    want = expected_irq(case, summary)
    if irq is None:
        differences.append("irq_o: not captured by the testbench")
    elif want is None:
        print("note: irq_o at the end is not compared, since the model leaves a CLIP bit open")
    elif irq != want:
        differences.append(f"irq_o: expected {want}, seen {irq}")


def compare_reads(case, summary, work, differences):
    """Register reads in mid-run against the model's values."""
    reads = case.get("reads", [])
    if not reads:
        return
    expected = {(r["addr"], r["cycle"]): r for r in summary.get("stream", {}).get("reads", [])
                + summary.get("reads", [])}
    seen = {}
    path = os.path.join(work, "reads_seen.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                address, value, resp, cycle = line.split()
                seen[int(address, 16)] = seen.get(int(address, 16), []) + [
                    (int(value, 16), int(resp), int(cycle))]
    for read in reads:
        name = f"read {read['addr']:03x} at cycle {read['cycle']}"
        want = expected.get((read["addr"], read["cycle"]))
        got = [g for g in seen.get(read["addr"], []) if g[2] == read["cycle"]]
        if want is None:
            differences.append(f"{name}: the model gives no value for it")
        elif not got:
            differences.append(f"{name}: no read with its handshake in that cycle")
        elif got[0][1] != want.get("resp", 0):
            differences.append(f"{name}: expected response {want.get('resp', 0)}, "
                               f"seen {got[0][1]}")
        elif got[0][0] & want["mask"] != want["value"]:
            differences.append(f"{name}: expected {want['value']:08x}, "
                               f"seen {got[0][0] & want['mask']:08x}")


def uses_predistorter(case):
    return any(w["addr"] in (REG_PD_COMMIT, REG_PD_CLIP) or PD_FIRST <= w["addr"] <= PD_LAST
               or (w["addr"] == REG_IRQ_EN and (w["value"] >> IRQ_CLIP) & 1)
               for w in case["regs"])


def compare_responses(case, summary, differences):
    """The response that a case expects of a timed write against the model's,
    where the model gives one. The testbench checks the case's own against
    the design."""
    given = summary.get("write_responses")
    if given is None:
        if any("resp" in w for w in case["regs"]):
            differences.append("write responses: the model gives none")
        return
    model = {(w["addr"], w["cycle"]): w["resp"] for w in given}
    for write in case["regs"]:
        if "cycle" not in write:
            continue
        want = model.get((write["addr"], write["cycle"]))
        if want is None and "resp" in write:
            differences.append(f"write {write['addr']:03x} at cycle {write['cycle']}: "
                               "the model gives no response")
        elif want is None:
            continue
        elif want != write.get("resp", 0):
            differences.append(f"write {write['addr']:03x} at cycle {write['cycle']}: the case "
                               f"expects response {write.get('resp', 0)}, the model gives {want}")


def read_regs(work):
    """The status registers read at the end, as address: (value, response)."""
    regs = {}
    with open(os.path.join(work, "regs_seen.txt")) as handle:
        for line in handle:
            address, value, resp = line.split()
            regs[int(address, 16)] = (int(value, 16), int(resp))
    return regs


def compare_faults(case, summary, work):
    build = case["build"]
    regs = read_regs(work)
    irq_file = os.path.join(work, "irq_seen.txt")
    if os.path.exists(irq_file):
        with open(irq_file) as handle:
            regs["irq"] = int(handle.read().split()[-1])
    differences = []
    faults = summary["faults"]

    def mask(bits, shift=0):
        return sum(1 << (b + shift) for b in bits)

    def check(name, address, field_mask, want):
        value, resp = regs.get(address, (None, None))
        if resp != 0:
            differences.append(f"{name}: read response {resp}")
        elif value & field_mask != want:
            differences.append(f"{name}: expected {want:08x}, seen {value & field_mask:08x}")

    lanes = (1 << build["n_out"]) - 1
    ros = (1 << build["n_ro"]) - 1
    threads = (1 << build["n_thr"]) - 1
    check("LANE_FAULT", REG_LANE_FAULT, lanes | lanes << 8,
          mask(faults["lane_late"]) | mask(faults["lane_collision"], 8))
    check("RO_FAULT", REG_RO_FAULT, ros | ros << 8,
          mask(faults["ro_late"]) | mask(faults["ro_collision"], 8))
    illegal = [int(t) for t, names in faults["thread"].items() if "ILLEGAL" in names]
    overflow = [int(t) for t, names in faults["thread"].items() if "EVENT_OVERFLOW" in names]
    check("THREAD_FAULT", REG_THREAD_FAULT, threads | threads << 8,
          mask(illegal) | mask(overflow, 8))
    check("MISC_FAULT.SHARE_REFUSED", REG_MISC_FAULT, 0x1, 0)
    if "pd_clip" in summary:
        # lanes whose bit the model leaves open after an abort are not compared
        open_clip = mask(summary.get("pd_clip_open", []))
        if open_clip:
            print(f"note: PD_CLIP of lanes {summary['pd_clip_open']} is not compared at the end")
        check("PD_CLIP", REG_PD_CLIP, lanes & ~open_clip, mask(summary["pd_clip"]) & ~open_clip)
    elif uses_predistorter(case):
        differences.append("PD_CLIP: the model gives no value for it")
    compare_responses(case, summary, differences)
    compare_stream(case, summary, regs, differences)
    compare_irq_trace(case, summary, work, differences)
    compare_reads(case, summary, work, differences)
    states = summary["thread_states"]
    state_mask = sum(0x7 << (4 * t) for t in range(build["n_thr"]))
    check("THREAD_STATE", REG_THREAD_STATE, state_mask,
          sum(s << (4 * t) for t, s in enumerate(states[:build["n_thr"]])))
    running = any(s in ACTIVE_STATES for s in states)
    check("STATUS.RUNNING", REG_STATUS, 0x1, int(running))
    return differences


def report(title, differences):
    if not differences:
        return
    print(f"{title}: {len(differences)} differences, the first:")
    for line in differences[:SHOWN]:
        print("  " + line)


def prepare_part(work, part, text, cut=None, kind=None):
    """Encode one program of a case and run the model on it. A cut program
    loses its stimulus from 16 cycles before the cut, as the testbench
    drives it, and a program cut by an abort gets the abort write in cycle
    cut."""
    folder = os.path.join(work, part)
    expected = os.path.join(folder, "expected")
    os.makedirs(folder, exist_ok=True)
    source = os.path.join(folder, f"{part}.tmg")
    with open(source, "w") as handle:
        handle.write(text)
    case_json = os.path.join(folder, "case.json")
    case = encode(source, case_json, os.path.join(folder, "encoder.log"))
    if cut is not None:
        limit = cut - 16
        case["regs"] = [w for w in case["regs"] if w.get("cycle", -1) < limit]
        if kind == "abort":
            case["regs"].append({"addr": REG_CTRL, "value": CTRL_ABORT, "cycle": cut})
        case["triggers"] = [t for t in case.get("triggers", []) if t["cycle"] < limit]
        case["syncs"] = [c for c in case.get("syncs", []) if c < limit]
        case["reads"] = [r for r in case.get("reads", []) if r["cycle"] < limit]
        if case.get("host"):
            raise CaseError("host bursts are not taken in a cut case")
        with open(case_json, "w") as handle:
            json.dump(case, handle, indent=1)
    summary = run_model(case_json, expected, os.path.join(folder, "model.log"))
    if kind == "abort":
        for first, last, what in summary["effects"]:
            after = STREAM_DRAIN if what == "record" else ABORT_GUARD
            if first - ABORT_GUARD <= cut <= last + after:
                raise CaseError(f"the abort in cycle {cut} comes within reach of the model's "
                                f"{what} in cycles {first} to {last}, so its outcome is open")
    margin = summary.get("min_margin")
    if margin is not None and margin < 8:
        print(f"note: {part}: the model gives a timing margin of {margin} cycles only")
    write_stimulus(case, expected, os.path.join(folder, "stim"))
    return {"name": part, "folder": folder, "expected": expected, "case": case,
            "summary": summary}


def compare_program(title, case, summary, expected, work):
    """Every DAC word, record, branch outcome and fault register of one
    program, printed, and whether any of them differs."""
    dac = compare_dac(case, expected, work, summary.get("free_words") or ())
    records, want, got = compare_records(expected, work)
    branches, branch_lines = compare_branches(summary, got)
    faults = compare_faults(case, summary, work)
    print(f"{title}: {case['cycles']} cycles, {case['build']['n_out']} output lanes, "
          f"{len(want)} records expected, {len(got)} seen")
    if summary.get("abort") is not None:
        free = summary["free_words"]
        print(f"{title}: abort acts in cycle {summary['abort']}, words of cycles "
              f"{free[0]} to {free[1]} free")
    for line in branch_lines:
        print("branch " + line)
    report("DAC words (lane, cycle, timebase, expected, seen)", dac)
    report("result records", records)
    report("branch outcomes", branches)
    report("fault registers", faults)
    return bool(dac or records or branches or faults)


def compare_part(part):
    if not os.path.exists(os.path.join(part["folder"], "regs_seen.txt")):
        raise CaseError(f"simulation ended before {part['name']} was done")
    return compare_program(part["name"], part["case"], part["summary"], part["expected"],
                           part["folder"])


def compare_cut_records(expected, work, summary, cut):
    """Records of a program cut in cycle cut, as a prefix of the expected ones
    that holds every record finished STREAM_DRAIN cycles before the cut.
    Returns the differences and the counts seen and needed."""
    want = read_hex(os.path.join(expected, "results.hex"))
    with open(os.path.join(work, "results_seen.txt")) as handle:
        got = [int(line.split()[0], 16) for line in handle if line.strip()]
    differences = [f"record {k}: seen {value:032x}, expected "
                   + (f"{want[k]:032x}" if k < len(want) else "nothing")
                   for k, value in enumerate(got) if k >= len(want) or want[k] != value]
    needed = sum(1 for r in summary["records"] if r["cycle"] < cut - STREAM_DRAIN)
    if len(got) < needed:
        differences.append(f"{len(got)} records seen, {needed} finished before cycle "
                           f"{cut - STREAM_DRAIN}")
    return differences, len(got), needed


def state_after_cut(work, kind):
    """Every thread idle and the sequencer stopped after a cut, and every
    fault clear after a reset."""
    regs = {address: value for address, (value, _) in read_regs(work).items()}
    addresses = [REG_THREAD_STATE]
    if kind == "reset":
        addresses += [REG_LANE_FAULT, REG_RO_FAULT, REG_THREAD_FAULT, REG_MISC_FAULT]
    state = [f"register {address:03x} reads "
             + (f"{regs[address]:08x}" if address in regs else "nothing") + f" after the {kind}"
             for address in addresses if regs.get(address) != 0]
    if regs.get(REG_STATUS, 1) & 1:
        state.append(f"STATUS.RUNNING set after the {kind}")
    return state


def compare_reset_part(part, cut):
    """A program cut by a reset: DAC words before the cut, records as a
    prefix that holds every record finished STREAM_DRAIN cycles before it,
    and every thread idle and every fault clear after the reset."""
    case, summary, folder = part["case"], part["summary"], part["folder"]
    if not os.path.exists(os.path.join(folder, "regs_seen.txt")):
        raise CaseError(f"simulation ended before {part['name']} was done")
    dac = compare_dac(case, part["expected"], folder, cut=cut)
    records, seen, needed = compare_cut_records(part["expected"], folder, summary, cut)
    state = state_after_cut(folder, "reset")
    print(f"{part['name']}: cut by reset at cycle {cut} of {case['cycles']}, {seen} records "
          f"seen, {needed} needed")
    report("DAC words before the cut (lane, cycle, timebase, expected, seen)", dac)
    report("result records before the cut", records)
    report("state after the reset", state)
    return bool(dac or records or state)


def run_cut_case(args, name, text):
    """A case cut by an abort or a reset, and the program that runs after
    the cut on the block as the cut left it. After an abort the testbench
    clears the shares and fault bits, and the second program must load the
    waveform banks that the first one left inactive."""
    work = work_folder(args, "build", "cases", name)
    first, *rest = AFTER_CUT.split(text, maxsplit=1)
    match = CUT_AT.search(first)
    if not match or len(CUT_AT.findall(text)) != 1:
        raise CaseError("a cut case names its abort or reset once, in its first program")
    kind, cut = match.group(1), int(match.group(2))
    if rest and rest[0] != kind:
        raise CaseError(f"the case is cut by {kind}, but its second program follows "
                        f"'after {rest[0]}'")
    parts = [prepare_part(work, "program0", CUT_AT.sub("", first), cut, kind)]
    if rest:
        parts.append(prepare_part(work, "program1", rest[1]))
    build = parts[0]["case"]["build"]
    if any(part["case"]["build"] != build for part in parts):
        raise CaseError("both programs of a case run on one build")
    plan = os.path.join(work, "plan.txt")
    with open(plan, "w") as handle:
        for k, part in enumerate(parts):
            handle.write(f"{os.path.join(part['folder'], 'stim')} {part['folder']} "
                         f"{part['case']['cycles']} {CUTS[kind] if k == 0 else 0} "
                         f"{cut if k == 0 else 0}\n")
    status, errors, warnings, log = simulate(args, build, [f"+plan={plan}",
                                                           f"+stream_seed={args.seed}"], work)
    for line in warnings:
        print(line)
    failed = False
    for k, part in enumerate(parts):
        failed |= compare_reset_part(part, cut) if k == 0 and kind == "reset" \
            else compare_part(part)
    failed |= report_simulation(status, errors, log)
    return not failed


def run_case(args):
    name = os.path.splitext(os.path.basename(args.case))[0]
    with open(args.case) as handle:
        text = handle.read()
    if CUT_AT.search(text) or AFTER_CUT.search(text):
        if args.build:
            raise CaseError("a case sets its build with the encoder's build directive")
        return run_cut_case(args, name, text)
    work = work_folder(args, "build", "cases", name)
    expected = os.path.join(work, "expected")
    stim = os.path.join(work, "stim")
    case_json = os.path.join(work, "case.json")

    case = encode(os.path.abspath(args.case), case_json, os.path.join(work, "encoder.log"))
    summary = run_model(case_json, expected, os.path.join(work, "model.log"))
    if args.build:
        raise CaseError("a case sets its build with the encoder's build directive")
    margin = summary.get("min_margin")
    if margin is not None and margin < 8:
        print(f"note: the model gives a timing margin of {margin} cycles only")
    write_stimulus(case, expected, stim)

    plusargs = [f"+stim={stim}", f"+out={work}", f"+cycles={case['cycles']}",
                f"+stream_seed={args.seed}"]
    status, errors, warnings, log = simulate(args, case["build"], plusargs, work)
    for line in warnings:
        print(line)
    if not os.path.exists(os.path.join(work, "regs_seen.txt")):
        raise CaseError(f"simulation ended early (exit {status}), see {log}\n{tail(log)}")

    failed = compare_program(f"case {name}", case, summary, expected, work)
    failed |= report_simulation(status, errors, log)
    return not failed


def cut_case(path):
    with open(path) as handle:
        return re.search(r"^cut (reset|abort) at \d+\s*$", handle.read(), re.M) is not None


def run_directed(args):
    name = args.directed
    if name not in directed_tests():
        raise CaseError(f"unknown directed test {name}; known: {' '.join(directed_tests())}")
    work = work_folder(args, "build", "tb", "directed", name)
    build = BUILDS[args.build or "large"]
    status, errors, warnings, log = simulate(args, build, [f"+test={name}",
                                             f"+stream_seed={args.seed}"], work)
    with open(log, errors="replace") as handle:
        passed = any(line.strip() == "PASS" for line in handle)
    for line in errors[:SHOWN]:
        print("  " + line)
    if status != 0 or errors or not passed:
        print(f"directed test {name} failed (exit {status}), see {log}")
        return False
    return True


def main(argv):
    parser = argparse.ArgumentParser(description="run one case or directed test on tmg_top")
    parser.add_argument("case", nargs="?", help="case file (.tmg)")
    parser.add_argument("--directed", metavar="NAME", help="run a directed test instead")
    parser.add_argument("--list", action="store_true", help="list the directed tests")
    parser.add_argument("--build", choices=("large", "small"),
                        help="build of a directed test (a case sets its own)")
    parser.add_argument("--verilator", action="store_true", help="simulate in Verilator")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SEED", "1")))
    parser.add_argument("--out", help="work folder")
    parser.add_argument("--files", default=TB_LIST,
                        help="testbench file list, relative to the repository root")
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(directed_tests()))
        return 0
    try:
        if args.directed:
            ok = run_directed(args)
        elif args.case and cut_case(args.case):
            # a program cut by reset or abort runs through the plan of the
            # random seeds, which the encoder does not read
            import run_seed
            forward = [args.case, "--files", args.files] + (["--out", args.out] if args.out else []) \
                + (["--verilator"] if args.verilator else [])
            return run_seed.main(forward)
        elif args.case:
            ok = run_case(args)
        else:
            parser.error("name a case file or --directed NAME")
    except (CaseError, OSError) as error:
        print(f"FAIL: {error}")
        return 1
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
