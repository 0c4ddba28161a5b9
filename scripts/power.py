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


def power_rows(name, table):
    """one line per report_power group, in mW"""
    lines = []
    for group in GROUPS:
        if group in table:
            values = " ".join(f"{1e3 * value:10.4f}" for value in table[group])
            lines.append(f"  {name:14} {group:14} {values}")
    return lines


def measure(args):
    instances = outputs(args.netlist)
    flop_count = sum(cell.startswith("DFF") for cell, pins in instances.values())
    if not flop_count:
        sys.exit("power: no flops in the netlist")

    # further busy instances, each also judged against the idle one
    also = [(name, scope) for scope, name in args.also or []]
    if any(name in ("busy", "idle", args.busy_name) for name, scope in also):
        sys.exit("power: a further busy instance needs a name of its own")
    rates = {}
    saif_files = []
    for name, scope in [("busy", args.busy), ("idle", args.idle)] + also:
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
    for name, scope in [("busy", args.busy)] + also:
        if not rates[name]:
            sys.exit(f"power: no flop of {scope} toggles in the window")

    ratio = rates["idle"] / rates["busy"]
    verdict = "PASS" if ratio <= args.limit else "FAIL"
    busy = args.busy_name
    print(f"{args.top}: {flop_count} flops, window of {cycles:.0f} cycles")
    print(f"{args.top}, {busy}: {rates['busy']:.2f} flop toggles per cycle")
    print(f"{args.top}, idle: {rates['idle']:.2f} flop toggles per cycle")
    print(f"{args.top}, idle/{busy}: {100 * ratio:.3f}% (limit {100 * args.limit:.0f}%) {verdict}")
    also_ratios = {name: rates["idle"] / rates[name] for name, scope in also}
    also_verdicts = {name: "PASS" if value <= args.limit else "FAIL"
                     for name, value in also_ratios.items()}
    for name, scope in also:
        print(f"{args.top}, {name}: {rates[name]:.2f} flop toggles per cycle")
        print(f"{args.top}, idle/{name}: {100 * also_ratios[name]:.3f}% "
              f"(limit {100 * args.limit:.0f}%) {also_verdicts[name]}")

    names = [busy, "idle"] + [name for name, scope in also]
    tables = dict(zip(names, sta_power(args, saif_files)))
    print(f"{args.top}, report_power in mW:")
    print(f"  {'':14} {'group':14} " + " ".join(f"{name:>10}" for name in
                                              ("internal", "switching", "leakage", "total")))
    for name, table in tables.items():
        print("\n".join(power_rows(name, table)))

    result = {
        "top": args.top,
        "flops": flop_count,
        "cycles": f"{cycles:.0f}",
        "busy": busy,
        "busy_toggles": f"{rates['busy']:.2f}",
        "idle_toggles": f"{rates['idle']:.2f}",
        "ratio_percent": f"{100 * ratio:.3f}",
        "limit_percent": f"{100 * args.limit:.0f}",
        "verdict": verdict,
        "busy_total_mw": f"{1e3 * tables[busy]['Total'][3]:.2f}",
        "idle_total_mw": f"{1e3 * tables['idle']['Total'][3]:.2f}",
    }
    if also:
        result["also"] = " ".join(name for name, scope in also)
    for name, scope in also:
        result[f"{name}_toggles"] = f"{rates[name]:.2f}"
        result[f"{name}_ratio_percent"] = f"{100 * also_ratios[name]:.3f}"
        result[f"{name}_verdict"] = also_verdicts[name]
        result[f"{name}_total_mw"] = f"{1e3 * tables[name]['Total'][3]:.2f}"
    (Path(args.out) / "result.txt").write_text(
        "".join(f"{key} {value}\n" for key, value in result.items()))
    verdicts = [verdict] + list(also_verdicts.values())
    return 0 if all(each == "PASS" for each in verdicts) else 1


def summary(folders):
    """both blocks' ratios and totals; a block without a result fails"""
    status = 0
    print("power summary")
    for folder in folders:
        path = Path(folder) / "result.txt"
        if not path.is_file():
            print(f"  {folder}: no result, FAIL")
            status = 1
            continue
        result = dict(line.split(None, 1) for line in path.read_text().splitlines())
        print(f"  {result['top']}: idle/{result['busy']} {result['ratio_percent']}% "
              f"({result['idle_toggles']} against {result['busy_toggles']} flop toggles per cycle, "
              f"limit {result['limit_percent']}%) {result['verdict']}, report_power "
              f"{result['busy_total_mw']} mW {result['busy']} and {result['idle_total_mw']} mW idle")
        for name in result.get("also", "").split():
            print(f"  {result['top']}: idle/{name} {result[f'{name}_ratio_percent']}% "
                  f"({result['idle_toggles']} against {result[f'{name}_toggles']} flop toggles per "
                  f"cycle, limit {result['limit_percent']}%) {result[f'{name}_verdict']}, "
                  f"report_power {result[f'{name}_total_mw']} mW {name}")
            if result[f"{name}_verdict"] != "PASS":
                status = 1
        if result["verdict"] != "PASS":
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--summary", nargs="+", metavar="FOLDER",
                        help="print the results written into these folders")
    parser.add_argument("--netlist")
    parser.add_argument("--saif", help="activity of the testbench run")
    parser.add_argument("--top", default="tmg_lane")
    parser.add_argument("--busy", help="scope of the busy instance")
    parser.add_argument("--busy-name", default="busy", help="what the busy instance does")
    parser.add_argument("--idle", default="tb/u_idle")
    parser.add_argument("--also", nargs=2, action="append", metavar=("SCOPE", "NAME"),
                        help="a further busy instance and what it does")
    parser.add_argument("--period", type=float, default=3125.0, help="clock period in ps")
    parser.add_argument("--limit", type=float, default=0.03)
    parser.add_argument("--sdc")
    parser.add_argument("--lib", nargs="+")
    parser.add_argument("--out")
    parser.add_argument("--sta", help="timing tool command that runs a Tcl script")
    parser.add_argument("--timeout", type=float, default=3600.0, help="seconds for the timing tool")
    args = parser.parse_args()

    if args.summary:
        return summary(args.summary)
    missing = [name for name in ("netlist", "saif", "busy", "sdc", "lib", "out", "sta")
               if not getattr(args, name)]
    if missing:
        parser.error("missing " + ", ".join(f"--{name}" for name in missing))
    return measure(args)


if __name__ == "__main__":
    sys.exit(main())
