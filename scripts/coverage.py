#!/usr/bin/env python3
"""Line, branch and cover-point figures per RTL file from merged Verilator coverage data."""
import argparse
import collections
import os
import re
import sys

GOAL = 90.0


def points(path):
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                yield fields, int(match.group(2))


def line_set(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def exclusions(path):
    ranges = collections.defaultdict(list)
    for number, line in enumerate(open(path) if os.path.exists(path) else [], 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: want FILE FIRST-LAST REASON")
        first, _, last = fields[1].partition("-")
        ranges[fields[0]].append((int(first), int(last or first)))
    return ranges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--files", nargs="+", required=True, help="RTL files counted")
    parser.add_argument("--exclude", default="dv/coverage_exclude.txt")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    excluded = exclusions(args.exclude)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    waived = set()
    for fields, count in points(args.data):
        name = os.path.normpath(fields.get("f", ""))
        page = fields.get("page", "")
        if page.startswith("v_user"):
            key = f"{name}:{fields.get('l')}"
            if any(first <= int(fields.get("l")) <= last for first, last in excluded[name]):
                waived.add(key)
                continue
            covers[key] = covers.get(key, 0) + count
            continue
        if name not in args.files:
            continue
        here = int(fields["l"])
        if any(first <= here <= last for first, last in excluded[name]):
            continue
        if page.startswith("v_branch"):
            key = (here, fields.get("n"), fields.get("o"))
            branches[name][key] = branches[name].get(key, 0) + count
        if page.startswith(("v_line", "v_branch")):
            for number in line_set(fields.get("S", str(here))):
                if not any(first <= number <= last for first, last in excluded[name]):
                    lines[name][number] = lines[name].get(number, 0) + count

    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(args.files):
        hit_lines = sum(1 for c in lines[name].values() if c)
        hit_branches = sum(1 for c in branches[name].values() if c)
        figures = [hit_lines, len(lines[name]), hit_branches, len(branches[name])]
        totals = [a + b for a, b in zip(totals, figures)]
        rows.append((name, *figures))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    out = [f"{'file':32} {'lines':>15} {'branches':>15}"]
    for name, hl, tl, hb, tb in rows:
        note = "" if tl else "  no points"
        out.append(f"{name:32} {hl:5}/{tl:5} {percent(hl, tl):5.1f}% {hb:5}/{tb:5} "
                   f"{percent(hb, tb):5.1f}%{note}")
    line_total, branch_total = percent(*totals[:2]), percent(*totals[2:])
    out.append(f"{'total':32} {totals[0]:5}/{totals[1]:5} {line_total:5.1f}% "
               f"{totals[2]:5}/{totals[3]:5} {branch_total:5.1f}%")
    missed = sorted(key for key, count in covers.items() if count == 0)
    out.append(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    out += [f"  not hit: {key}" for key in missed]
    if waived:
        out.append(f"cover points left out by the exclusion list: {len(waived)}")
    failures = []
    if line_total < GOAL or branch_total < GOAL:
        failures.append(f"line or branch coverage under {GOAL:.0f}%")
    # a file of instances and assignments alone has no coverage points
    silent = [row[0] for row in rows if row[2] == 0 and row[0] not in excluded
              and "always" in open(row[0]).read()]
    if silent:
        failures.append("no coverage data for " + " ".join(silent))
    if missed:
        failures.append("cover points not hit")
    out.append("FAIL: " + ", ".join(failures) if failures else "PASS")
    text = "\n".join(out) + "\n"
    with open(args.report, "w") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
