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


def corners_row(run):
    logs = list(run.glob("logs/asap7/*/base/6_corners.log"))
    if not logs:
        return [run.name, "no report of the corners"]
    sections = re.split(r"^corner (\S+ \S+)\n", logs[0].read_text(), flags=re.M)
    bodies = dict(zip(sections[1::2], sections[2::2]))
    row = [run.name]
    for section in ("WC setup", "WC hold", "BC setup", "BC hold"):
        found = re.search(r"^-+\n\S+\s+(-?[\d.]+)$", bodies.get(section, ""), re.M)
        if not found:
            sys.exit(f"{logs[0]}: no slack of {section}")
        row.append(found.group(1))
    return row


HEADS = {
    "synth": ["run", "cells", "registers", "area um2", "worst setup ps",
              "total negative ps", "layout estimate", "worst path"],
    "pnr": ["run", "std cells", "macros", "std area um2", "macro area um2",
            "setup ps (corner)", "hold ps (corner)", "DRC", "unrouted",
            "slew", "cap", "fanout", "equivalence"],
    "corners": ["run", "setup WC ps", "hold WC ps", "setup BC ps", "hold BC ps"],
}

ROWS = {"synth": synth_row, "corners": corners_row}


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
    for run in args.runs:
        if args.kind == "pnr":
            row = pnr_row(run, args.synth or run.resolve().parent.parent / "synth")
            failed |= len(row) == len(HEADS["pnr"]) and row[-1].startswith("FAIL")
        else:
            row = ROWS[args.kind](run)
        rows.append(row)
    widths = [max(len(row[i]) for row in rows if i < len(row))
              for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if failed:
        sys.exit("equivalence check failed or missing")


if __name__ == "__main__":
    main()
