#!/usr/bin/env python3
# tools/summary.py synth|pnr RUN_DIR..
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


def pnr_row(run):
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
    equiv = run / "equiv/run.log"
    verdict = "not run"
    if equiv.exists():
        found = re.search(r"Verdict: (\S+)", equiv.read_text())
        verdict = found.group(1).lower() if found else "no verdict"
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

ROWS = {"synth": synth_row, "pnr": pnr_row, "corners": corners_row}


def main():
    kind, runs = sys.argv[1], [pathlib.Path(arg) for arg in sys.argv[2:]]
    rows = [HEADS[kind]] + [ROWS[kind](run) for run in runs]
    widths = [max(len(row[i]) for row in rows if i < len(row))
              for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


if __name__ == "__main__":
    main()
