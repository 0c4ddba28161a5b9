#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys


def synth_row(run):
    log = run / "synth.log"
    if not log.exists():
        return [run.name, "not run"]
    text = log.read_text()

    def figure(name):
        found = re.search(rf"^{name} (\S+)$", text, re.M)
        return found.group(1) if found else "-"

    worst = re.search(r"^Endpoint (\S+), slack \S+\nStartpoint (\S+),", text, re.M)
    path = f"{worst.group(2)} -> {worst.group(1)}" if worst else "-"
    estimate = re.search(r"the clock of \d+ ps is (.*?), by an estimate", text)
    return [run.name, figure("cells"), figure("registers"), figure("area"),
            figure("worst slack"), figure("total negative slack"),
            estimate.group(1) if estimate else "-", path]


def corner_slacks(report, section):
    """(slack, corner) pairs of the paths of one report_checks section"""
    text = report.read_text()
    start = text.find(f"finish report_checks -path_delay {section}\n")
    if start < 0:
        return []
    end = text.find("\nfinish ", start + 1)
    body = text[start:end]
    corners = re.findall(r"^Corner: (\S+)", body, re.M)
    slacks = re.findall(r"^\s+(-?[\d.]+)\s+slack \(", body, re.M)
    return sorted(zip(map(float, slacks), corners))


# eqcheck's exit statuses other than 0
EQUIV_EXITS = {1: "not equal", 2: "no answer", 3: "netlist refused",
               4: "job refused", 5: "could not run"}


def equiv_jobs(summary):
    """exit status of each job that the check's summary.txt lists"""
    jobs = {}
    for line in summary.read_text().splitlines():
        if not line.strip():
            continue
        found = re.fullmatch(r"(\S.*?)\s+exit (\d+)\s+\d+ s", line.strip())
        if not found:
            return None
        jobs[found.group(1)] = int(found.group(2))
    return jobs


def equiv_cell(run, top, synth_dir):
    """the equivalence column, which begins with FAIL unless every job passed"""
    # a unit with kept modules is proved in a job for each of them, one for
    # its top and one for the routed netlist
    expected = [top]
    kept = synth_dir / run.name / "kept.txt"
    if kept.exists():
        found = re.search(r"^kept (.*)$", kept.read_text(), re.M)
        if not found or not found.group(1).split():
            return f"FAIL: no kept modules in {kept}"
        expected += found.group(1).split() + [f"routed {top}"]
    summary = run / "equiv/summary.txt"
    if not summary.exists():
        return "FAIL: no summary.txt" if summary.parent.exists() else "FAIL: not run"
    jobs = equiv_jobs(summary)
    if jobs is None:
        return f"FAIL: unparsed line in {summary}"
    if len(expected) == 1 and set(jobs) != {top}:
        return f"FAIL: {len(jobs)} jobs where one was expected (no {kept})"
    # a kept module that the unit holds with several sets of parameters has
    # a job for each, named by the module and its parameters
    def module_of(name):
        return name if name.startswith("routed ") else name.split()[0]

    faults = []
    counted = 0
    for name in expected:
        found = [job for job in jobs if module_of(job) == name]
        if not found:
            faults.append(f"{name} missing")
            counted += 1
        for job in found:
            counted += 1
            if jobs[job] != 0:
                faults.append(f"{job} {EQUIV_EXITS.get(jobs[job], f'exit {jobs[job]}')}")
    faults += [f"{name} not expected" for name in jobs if module_of(name) not in expected]
    equal = sum(1 for name in jobs if module_of(name) in expected and jobs[name] == 0)
    if len(expected) == 1:
        return f"FAIL: {faults[0]}" if faults else "equal"
    text = f"{equal} of {counted} equal"
    if faults:
        return f"FAIL: {text}, {', '.join(faults)}"
    return text


def pnr_row(run, synth_dir):
    reports = list(run.glob("reports/asap7/*/base/6_finish.rpt"))
    if not reports:
        return [run.name, "not finished"]
    report = reports[0]
    top = report.parent.parent.name
    logs = run / "logs/asap7" / top / "base"
    final = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    setup = corner_slacks(report, "max")
    hold = corner_slacks(report, "min")
    verdict = equiv_cell(run, top, synth_dir)
    unrouted = (final["finish__design__nets"] - route["detailedroute__route__net"]
                - route["detailedroute__route__net__special"])
    return [run.name,
            str(final["finish__design__instance__count__stdcell"]),
            str(final["finish__design__instance__count__macros"]),
            f'{final["finish__design__instance__area__stdcell"]:.0f}',
            f'{final["finish__design__instance__area__macros"]:.0f}',
            f"{setup[0][0]:.1f} {setup[0][1]}" if setup else "-",
            f"{hold[0][0]:.1f} {hold[0][1]}" if hold else "-",
            str(route["detailedroute__route__drc_errors"]),
            str(unrouted),
            str(final["finish__timing__drv__max_slew"]),
            str(final["finish__timing__drv__max_cap"]),
            str(final["finish__timing__drv__max_fanout"]),
            verdict]


# sections of syn/corners.tcl: the checks of every run, then the paths
# through the crossbar's select mux and the scheduler's grant where the run
# has them
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
BUDGETS = ("precursor", "select", "gate", "grant")


def section_slack(section, body):
    """worst slack of one section, None where it reports no path"""
    if section in CHECKS:
        # report_check_types -format slack_only: a line a path group
        slacks = re.findall(r"^\S+\s+(-?[\d.]+)$", body.split("\n---", 1)[-1], re.M)
    else:
        # report_checks -format end: a line an endpoint
        slacks = re.findall(r"\s(-?[\d.]+) \((?:MET|VIOLATED)\)$", body, re.M)
    return min(map(float, slacks)) if slacks else None


def corners_rows(run):
    """one row a corner, and the faults: a missing section or negative slack"""
    logs = list(run.glob("logs/asap7/*/base/6_corners.log"))
    if not logs:
        return [[run.name, "no report of the corners"]], [f"{run}: no report of the corners"]
    sections = re.split(r"^corner (\S+) (\S+)\n", logs[0].read_text(), flags=re.M)
    bodies = {(corner, section): body for corner, section, body
              in zip(sections[1::3], sections[2::3], sections[3::3])}
    rows, faults = [], []
    for corner in CORNERS:
        row = [run.name, corner]
        for section in CHECKS + BUDGETS:
            if (corner, section) not in bodies:
                row.append("-")
                if section in CHECKS:
                    faults.append(f"no {section} section at {corner}")
                continue
            slack = section_slack(section, bodies[corner, section])
            if slack is None:
                row.append("none")
                faults.append(f"no {section} path at {corner}")
                continue
            row.append(f"{slack:.1f}")
            if slack < 0:
                faults.append(f"{section} {slack:.1f} ps at {corner}")
        rows.append(row)
    return rows, [f"{logs[0]}: {fault}" for fault in faults]


def clocks_row(run):
    """the clock tree of the tree step, and the hold buffers of every repair"""
    logs = [path for path in run.glob("logs/asap7/*/base") if path.is_dir()]
    if not logs:
        return [run.name, "not run"]
    cts = logs[0] / "4_1_cts.log"
    if not cts.exists():
        return [run.name, "no clock tree"]
    tree = re.search(r"CTS-0901\]\s+Latency (-?[\d.]+) - (-?[\d.]+) ps, skew (-?[\d.]+) ps",
                     cts.read_text())
    if not tree:
        sys.exit(f"{cts}: no latency and skew of the tree (CTS-0901)")
    # repairs after the tree, after global routing and after detailed routing
    counts = []
    for step in ("4_1_cts", "5_1_grt", "5_2_route"):
        log = logs[0] / f"{step}.log"
        if not log.exists():
            return [run.name, f"no {log.name}"]
        counts.append(sum(int(found) for found in
                          re.findall(r"RSZ-0032\] Inserted (\d+) hold buffers", log.read_text())))
    report = logs[0] / "6_report.json"
    if not report.exists():
        return [run.name, "not finished"]
    cells = json.loads(report.read_text())["finish__design__instance__count__stdcell"]
    # the tree's own skew, with the latency inside blocks that their models give
    balanced = re.search(r"CTS-0912\] The tree of \S+ has a skew of (-?[\d.]+) ps", cts.read_text())
    return [run.name, f"{tree.group(1)} to {tree.group(2)}", tree.group(3),
            balanced.group(1) if balanced else "-",
            " + ".join(map(str, counts)), str(sum(counts)), str(cells),
            f"{100 * sum(counts) / cells:.1f}%"]


# rows of report_check_types: pin, limit, value, slack
CHECK_ROW = re.compile(r"^(\S+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((?:MET|VIOLATED)\)$")


def block_pin_checks(log):
    """worst slew, load and fanout at each block pin of a top, over the corners"""
    pins = {}
    text = log.read_text()
    if not text.rstrip().endswith("block pins done"):
        sys.exit(f"{log}: the report of the block pins did not finish")
    sections = re.split(r"^block pin (\S+) (.+)$", text, flags=re.M)
    for pin, rest, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        if rest == "unconnected":
            pins.setdefault(pin, {"direction": "unconnected"})
            continue
        found = re.fullmatch(r"fanout (\d+)", rest)
        if found:
            pins.setdefault(pin, {})["loads"] = int(found.group(1))
            continue
        found = re.fullmatch(r"(input|output|bidirect) corner (\S+)", rest)
        if not found:
            sys.exit(f"{log}: unparsed line: block pin {pin} {rest}")
        entry = pins.setdefault(pin, {})
        entry["direction"] = found.group(1)
        kinds = re.split(r"^(max slew|max capacitance|max fanout)\n", body, flags=re.M)
        for kind, rows in zip(kinds[1::2], kinds[2::2]):
            checks = [CHECK_ROW.match(line) for line in rows.splitlines()]
            checks = [check for check in checks if check]
            if not checks:
                sys.exit(f"{log}: no {kind} rows for {pin}")
            # slew at the block pin itself, load and fanout at the net's driver
            if kind == "max slew":
                checks = [check for check in checks if check.group(1) == pin] or checks
            worst = min(checks, key=lambda check: float(check.group(4)))
            value, limit = float(worst.group(3)), float(worst.group(2))
            if kind not in entry or limit - value < entry[kind][1] - entry[kind][0]:
                entry[kind] = (value, limit)
    return pins


def pins_rows(run):
    logs = list(run.glob("logs/asap7/*/base/6_block_pins.log"))
    if not logs:
        return [[run.name, "no report of the block pins"]]
    pins = block_pin_checks(logs[0])
    rows = []
    for kind in ("max slew", "max capacitance", "max fanout"):
        timed = {pin: entry[kind] for pin, entry in pins.items() if kind in entry}
        if kind == "max fanout" and not timed:
            # no fanout limit in the top: the loads of each pin's net alone
            loads = {pin: entry["loads"] for pin, entry in pins.items() if "loads" in entry}
            largest = sorted(loads, key=lambda pin: -loads[pin])[:3]
            rows.append([run.name, "fanout, no limit", str(len(loads)), "-",
                         ", ".join(f"{pin} {loads[pin]}" for pin in largest)])
            continue
        over = [pin for pin, (value, limit) in timed.items() if value > limit]
        worst = sorted(timed, key=lambda pin: timed[pin][1] - timed[pin][0])[:3]
        rows.append([run.name, kind, str(len(timed)), str(len(over)),
                     ", ".join(f"{pin} {timed[pin][0]:g} of {timed[pin][1]:g}" for pin in worst)])
    return rows


HEADS = {
    "synth": ["run", "cells", "registers", "area um2", "worst setup ps",
              "total negative ps", "layout estimate", "worst path"],
    "pnr": ["run", "std cells", "macros", "std area um2", "macro area um2",
            "setup ps (corner)", "hold ps (corner)", "DRC", "unrouted",
            "slew", "cap", "fanout", "equivalence"],
    "corners": ["run", "corner"] + [f"{section} ps" for section in CHECKS + BUDGETS],
    "clocks": ["run", "latency ps", "skew ps", "skew with blocks ps", "hold buffers by repair",
               "hold buffers", "std cells", "share"],
    "pins": ["run", "check", "block pins", "over the limit", "closest to the limit"],
}

ROWS = {"synth": synth_row, "clocks": clocks_row}


def main():
    parser = argparse.ArgumentParser(
        description="figures of synthesis and layout runs, one row a run folder")
    parser.add_argument("kind", choices=sorted(HEADS))
    parser.add_argument("runs", nargs="+", type=pathlib.Path, metavar="RUN_DIR")
    parser.add_argument("--synth", type=pathlib.Path, metavar="SYNTH_DIR",
                        help="synthesis folders of the layout runs, by default "
                             "the folder synth beside the runs' own folder")
    args = parser.parse_args()

    rows = [HEADS[args.kind]]
    failed = False
    faults = []
    for run in args.runs:
        if args.kind == "corners":
            found, run_faults = corners_rows(run)
            rows += found
            faults += run_faults
        elif args.kind == "pnr":
            row = pnr_row(run, args.synth or run.resolve().parent.parent / "synth")
            failed |= len(row) == len(HEADS["pnr"]) and row[-1].startswith("FAIL")
            rows.append(row)
        elif args.kind == "pins":
            found = pins_rows(run)
            failed |= any(len(row) > 3 and row[3] not in ("0", "-") for row in found)
            rows += found
        else:
            rows.append(ROWS[args.kind](run))
    widths = [max(len(row[i]) for row in rows if i < len(row))
              for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if faults:
        sys.exit("\n".join(faults))
    if failed:
        sys.exit("block pins over their limit" if args.kind == "pins"
                 else "equivalence check failed or missing")


if __name__ == "__main__":
    main()
