#!/usr/bin/env python3
import argparse
import collections
import gzip
import re
import shlex
import subprocess
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
SAIF_NET = re.compile(r"^\((\S+) (\(T0 \d+\) \(T1 \d+\) \(TX (\d+)\) \(TC (\d+)\))\)")

def plain(name):
    """name as the tools print it, without escapes"""
    return name.strip().lstrip("\\").replace("\\", "")


def escaped(name):
    """the timing tool's activity reader takes names as printed, but for the divider"""
    return name.replace("/", "\\/")


def outputs(netlist):
    """cell and pin nets of every instance of one flat module"""
    instances = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "wire", "input", "output"):
                current = instances[plain(match.group(2))] = (match.group(1), {})
                continue
            match = PIN.match(line) if current else None
            if match:
                nets = [plain(net) for net in match.group(2).strip("{} ").split(",")]
                if len(nets) == 1:
                    current[1][match.group(1)] = nets[0]
                for bit, net in enumerate(reversed(nets) if len(nets) > 1 else []):
                    current[1][f"{match.group(1)}[{bit}]"] = net
            if line.strip() == ");":
                current = None
    return instances


def saif_nets(path, scope):
    """activity of the nets directly in scope, and the duration"""
    wanted = scope.split("/")
    stack = []
    nets = {}
    header = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith(("(DURATION", "(TIMESCALE")):
                header[line[1:].split()[0]] = line[1:-1].split(None, 1)[1]
            elif line.startswith("(INSTANCE"):
                stack.append(plain(line.split(None, 1)[1]))
            elif line == "(NET":
                stack.append(None)
            elif line == ")":
                if stack:
                    stack.pop()
            elif stack and stack[-1] is None and stack[:-1] == wanted:
                match = SAIF_NET.match(line)
                if match:
                    nets[plain(match.group(1))] = match.groups()[1:]
    return nets, header


def write_pin_saif(path, instances, nets, header):
    """the activity of every cell pin, read from its net, for the timing tool"""
    with open(path, "w") as out:
        out.write(f'(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DESIGN )\n'
                  f"(DIVIDER / )\n(TIMESCALE {header['TIMESCALE']})\n(DURATION {header['DURATION']})\n"
                  "(INSTANCE lane\n(NET\n")
        for net, activity in nets.items():
            out.write(f"({escaped(net)} {activity[0]})\n")
        out.write(")\n")
        for name, (cell, pins) in instances.items():
            known = [(pin, net) for pin, net in pins.items() if net in nets]
            if known:
                out.write(f"(INSTANCE {escaped(name)}\n(NET\n")
                for pin, net in known:
                    out.write(f"({escaped(pin)} {nets[net][0]})\n")
                out.write(")\n)\n")
        out.write(")\n)\n")


def register(cell):
    """register of a flop cell: its name without bit index and mapping suffix"""
    return re.sub(r"(\[\d+\])+$", "", cell.split("$")[0])


def count(instances, nets, cycles):
    """flop toggles per cycle, by register, and the flops unknown in the window"""
    groups = collections.Counter()
    unknown = 0
    for name, (cell, pins) in instances.items():
        if cell.startswith("DFF"):
            if pins["QN"] not in nets:
                sys.exit(f"power: output of flop {name} not in the activity file")
            activity, unknown_time, toggles = nets[pins["QN"]]
            groups[register(name)] += int(toggles)
            unknown += int(unknown_time) > 0
    return sum(groups.values()) / cycles, groups, unknown


GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
NUMBER = r"(-?[\d.]+(?:[eE][-+]?\d+)?)"


def power_tables(text):
    """report_power rows, group to (internal, switching, leakage, total) in watts"""
    tables = []
    for block in re.split(r"^Group\s+Internal", text, flags=re.M)[1:]:
        rows = {}
        for group in GROUPS:
            match = re.search(rf"^{group}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", block, re.M)
            if match:
                rows[group] = tuple(float(value) for value in match.groups())
        if "Total" not in rows:
            sys.exit("power: a report_power table without its Total row")
        tables.append(rows)
    return tables


def sta_power(args, saif_files):
    """report_power tables, one for each activity file"""
    script = Path(args.out) / "power.tcl"
    lines = [f"read_liberty {lib}" for lib in args.lib]
    lines += [f"read_verilog {args.netlist}", f"link_design {args.top}", f"read_sdc {args.sdc}"]
    for saif in saif_files:
        lines += [f"read_saif -scope lane {saif}", "report_activity_annotation",
                  "report_power -digits 6"]
    script.write_text("\n".join(lines) + "\n")
    log = Path(args.out) / "power_sta.log"
    try:
        run = subprocess.run(shlex.split(args.sta) + [str(script)],
                             capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired as expired:
        partial = expired.stdout or b""
        log.write_bytes(partial if isinstance(partial, bytes) else partial.encode())
        sys.exit(f"power: report_power did not finish within {args.timeout} s, see {log}")
    log.write_text(run.stdout + run.stderr)
    tables = power_tables(run.stdout)
    if run.returncode != 0 or len(tables) != len(saif_files):
        sys.exit(f"power: no report_power totals, see {log}")
    return tables


def milliwatts(row):
    return ", ".join(f"{name} {1e3 * value:.4f} mW"
                     for name, value in zip(("internal", "switching", "leakage", "total"), row))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--saif", required=True, help="activity of the testbench run")
    parser.add_argument("--top", default="tmg_lane")
    parser.add_argument("--play", default="tb/u_play")
    parser.add_argument("--idle", default="tb/u_idle")
    parser.add_argument("--period", type=float, default=3125.0, help="clock period in ps")
    parser.add_argument("--limit", type=float, default=0.03)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--lib", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sta", required=True, help="timing tool command that runs a Tcl script")
    parser.add_argument("--timeout", type=float, default=3600.0, help="seconds for the timing tool")
    args = parser.parse_args()

    instances = outputs(args.netlist)
    flop_count = sum(cell.startswith("DFF") for cell, pins in instances.values())
    if not flop_count:
        sys.exit("power: no flops in the netlist")

    rates = {}
    saif_files = []
    for name in ("play", "idle"):
        scope = getattr(args, name)
        nets, header = saif_nets(args.saif, scope)
        if not nets or "DURATION" not in header:
            sys.exit(f"power: no activity of {scope} in {args.saif}")
        cycles = float(header["DURATION"]) / args.period
        rates[name], groups, unknown = count(instances, nets, cycles)
        if unknown:
            sys.exit(f"power: {unknown} flops of {scope} unknown in the window")
        with open(Path(args.out) / f"{name}_registers.txt", "w") as report:
            for register_name, toggles in groups.most_common():
                if toggles:
                    report.write(f"{toggles / cycles:10.3f} {register_name}\n")
        saif_files.append(Path(args.out) / f"{name}_pins.saif")
        write_pin_saif(saif_files[-1], instances, nets, header)

    ratio = rates["idle"] / rates["play"]
    verdict = "PASS" if ratio <= args.limit else "FAIL"
    print(f"flops per lane: {flop_count}, window: {cycles:.0f} cycles")
    print(f"playing lane: {rates['play']:.2f} flop toggles per cycle")
    print(f"idle lane: {rates['idle']:.2f} flop toggles per cycle")
    print(f"idle/playing: {100 * ratio:.3f}% (limit {100 * args.limit:.0f}%) {verdict}")

    for name, table in zip(("playing", "idle"), sta_power(args, saif_files)):
        print(f"report_power, {name} lane: {milliwatts(table['Total'])}")
        if "Clock" in table:
            print(f"report_power, {name} lane, clock network: {milliwatts(table['Clock'])}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
