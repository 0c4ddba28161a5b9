#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table, and runs them on copies of the tree."""
import argparse
import concurrent.futures
import csv
import glob
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COMPILE_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error:", re.M)
FIELDS = ["id", "file", "line", "old", "new", "unit", "test", "status"]
COPIED = ["Makefile", "tools", "rtl", "dv", "scripts"]
MAX_WAIVED = 2

# the package, top, wrappers, checkers and the generated NCO table are not drawn from
NOT_DRAWN = {"tmg_pkg", "tmg_top", "tmg_ram_sp", "tmg_sync2", "tmg_rst_sync", "tmg_clk_gate",
             "tmg_nco_table"}
SKIPPED_LINE = re.compile(r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|"
                          r"parameter|localparam|typedef|genvar|for|function|task|assert|"
                          r"assume|cover|\w+_[te]\s)\b|^\s*[.`$]")
CONTROL = re.compile(r"\b(if|else|case|default)\b|state|valid|ready|enable|_en\b|busy|stall|"
                     r"full|empty|pop|push|start|done|halt|wake|late|mute|kill|flush|grant")


def depths(code):
    """Bracket depth at every character, so index and slice expressions stay untouched."""
    level, result = 0, []
    for char in code:
        level += char == "["
        result.append(level)
        level -= char == "]"
    return result


def assignment(code):
    """Position of the assignment operator outside brackets and parentheses, or -1."""
    paren = bracket = 0
    for k, char in enumerate(code):
        paren += (char == "(") - (char == ")")
        bracket += (char == "[") - (char == "]")
        if paren or bracket or char != "=":
            continue
        if code[k - 1:k] in ("=", "!", ">") or code[k + 1:k + 2] == "=":
            continue
        return k - 1 if code[k - 1:k] == "<" else k
    return -1


def swap(pattern, table):
    def operator(code):
        skip, inside = assignment(code), depths(code)
        for match in re.finditer(pattern, code):
            if match.start() != skip and not inside[match.start()]:
                return code[:match.start()] + table[match.group(0)] + code[match.end():]
        return None
    return operator


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    level = 0
    for k in range(match.end() - 1, len(code)):
        level += (code[k] == "(") - (code[k] == ")")
        if level == 0:
            return code[:match.end()] + "!(" + code[match.end():k] + "))" + code[k + 1:]
    return None


def constant_plus_one(code):
    inside = depths(code)
    pattern = r"(\d+)'([sS]?)([dhb])([0-9a-fA-F_]+)\b|'([01])\b|(?<![\w'.$])(\d+)(?![\w'.])"
    for match in re.finditer(pattern, code):
        if inside[match.start()]:
            continue
        if match.group(1):
            width, base = int(match.group(1)), match.group(3)
            radix = {"d": 10, "h": 16, "b": 2}[base]
            value = (int(match.group(4).replace("_", ""), radix) + 1) % (1 << width)
            digits = {"d": str(value), "h": f"{value:x}", "b": f"{value:b}"}[base]
            text = f"{width}'{match.group(2)}{base}{digits}"
        elif match.group(5):
            text = "'1" if match.group(5) == "0" else "'0"
        else:
            text = str(int(match.group(6)) + 1)
        return code[:match.start()] + text + code[match.end():]
    return None


def swap_ternary(code):
    start = code.find("?")
    if start < 0:
        return None
    level, middle = 0, None
    for k in range(start + 1, len(code) + 1):
        char = code[k] if k < len(code) else ";"
        if char in "([{":
            level += 1
        elif char in ")]}" and level:
            level -= 1
        elif level == 0 and char == ":" and middle is None:
            middle = k
        elif level == 0 and (char in ";,)}" or k == len(code)) and middle is not None:
            first, second = code[start + 1:middle].strip(), code[middle + 1:k].strip()
            if not first or not second or first == second:
                return None
            return f"{code[:start + 1]} {second} : {first}{code[k:]}"
    return None


# the fixed list of fault operators, in the order they are offered
OPERATORS = [
    ("swap == and !=", swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("swap < and <=, > and >=", swap(r"(?<![<>=-])(<=|>=|<|>)(?![<>=])",
                                     {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("swap && and ||, & and |", swap(r"&&|\|\||(?<![&|])[&|](?![&|=])",
                                     {"&&": "||", "||": "&&", "&": "|", "|": "&"})),
    ("swap + and -", swap(r"(?<![+\-])[+\-](?![+\-:>=])", {"+": "-", "-": "+"})),
    ("invert a condition", invert_condition),
    ("constant plus one", constant_plus_one),
    ("swap the arms of a ternary", swap_ternary),
]


def mutations(line):
    code, _, comment = line.rstrip("\n").partition("//")
    if not code.strip() or SKIPPED_LINE.search(code):
        return []
    found = []
    for name, operator in OPERATORS:
        changed = operator(code)
        if changed and changed != code:
            found.append((name, changed.rstrip() + (" //" + comment if comment else "")))
    return found


def unit_of(path):
    return os.path.basename(path)[4:-3].split("_")[0]


# units tested in another unit's testbench
SHARED_TESTS = {"xt": "unit/pd"}


def test_of(unit):
    if unit in SHARED_TESTS:
        return SHARED_TESTS[unit]
    return f"unit/{unit}" if os.path.exists(os.path.join(ROOT, "dv/unit", unit, "tb.f")) else "case/chain"


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name),
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy(source, folder)


def apply(folder, row):
    """Puts the row's fault into the copy. Returns the line used, or None when the line is gone."""
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    wanted = int(row["line"])
    matches = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    number = wanted if wanted in matches else min(matches, key=lambda k: abs(k - wanted))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return number


def builds(folder, test):
    if test.startswith("unit/"):
        top, files = ["--top", "tb"], ["-f", f"dv/{test}/tb.f"]
    else:
        top, files = ["--top", "tmg_top"], ["-f", "rtl/tmg_large.f"]
    command = ["slang", "--quiet", "--timescale", "1ns/1ps"] + top + files
    return subprocess.run(command, cwd=folder, capture_output=True).returncode == 0


def run_test(folder, test, timeout, seed):
    """Returns pass, time-out, or the reason the test failed."""
    result = os.path.join(folder, "build", "test", test + ".result")
    command = ["timeout", str(timeout), "make", "-s", "OUT=build", f"SEED={seed}",
               os.path.relpath(result, folder)]
    done = subprocess.run(command, cwd=folder, capture_output=True)
    if done.returncode == 124:
        return "time-out"
    if not os.path.exists(result):
        return f"no result (make exit {done.returncode})"
    with open(result) as handle:
        return handle.read().strip()


def simulated(folder, test):
    """A failure counts as a kill only if the simulation ran, not on a compile error."""
    log = os.path.join(folder, "build", "test", test + ".log")
    if not os.path.exists(log):
        return False
    with open(log, errors="replace") as handle:
        text = handle.read()
    return not COMPILE_ERROR.search(text)


def draw(args):
    rows = read_table(args.table) if os.path.exists(args.table) else []
    if rows and not args.add:
        sys.exit(f"{args.table} exists; later draws only add rows (--add)")
    taken = {(row["file"], row["old"]) for row in rows}
    work = os.path.join(ROOT, args.out, "draw")
    copy_tree(work)

    # one candidate a line that an operator applies to, then shuffled by shuf
    candidates = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "tmg_*.sv"))):
        name = os.path.basename(path)[:-3]
        if name in NOT_DRAWN or name.endswith("_chk"):
            continue
        if args.modules and name not in args.modules.split():
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if mutations(line):
                    kind = "control" if CONTROL.search(line.partition("//")[0]) else "data"
                    candidates.append(f"rtl/{name}.sv {number} {kind}")
    listing = os.path.join(work, "candidates.txt")
    source = os.path.join(work, "random.bin")
    with open(listing, "w") as handle:
        handle.write("\n".join(candidates) + "\n")
    with open(source, "wb") as handle:
        handle.write(random.Random(args.seed).randbytes(1 << 20))
    order = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                           capture_output=True, text=True).stdout.split("\n")

    units = args.units.split()
    wanted = {"control": args.control, "data": args.data}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for entry in filter(None, order):
        path, number, kind = entry.split()
        if wanted[kind] == 0:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            line = handle.readlines()[int(number) - 1]
        if (path, line.strip()) in taken:
            continue
        choice = random.Random(f"{args.seed} {path} {number}").choice(mutations(line))
        unit = unit_of(path)
        row = {"id": f"{next_id:02d}", "file": path, "line": number, "old": line.strip(),
               "new": choice[1].strip(), "unit": unit, "test": test_of(unit),
               "status": "active" if unit in units else "pending"}
        folder = os.path.join(work, "tree")
        copy_tree(folder)
        apply(folder, row)
        if not builds(folder, row["test"]):
            print(f"skipped {path}:{number}, does not build: {row['new']}")
            continue
        rows.append(row)
        taken.add((path, row["old"]))
        wanted[kind] -= 1
        next_id += 1
        print(f"{row['id']} {kind:7} {path}:{number} {choice[0]}")
    write_table(args.table, rows)
    print(f"{args.table}: {len(rows)} rows")


def run(args):
    if not os.path.exists(args.table):
        print(f"{args.table} not found: no mutants drawn yet")
        return 1
    rows = [row for row in read_table(args.table) if row["unit"] in args.units.split()]
    if not rows:
        print("no mutants of the listed units")
        return 1
    out = os.path.join(ROOT, args.out)
    jobs = args.jobs or os.cpu_count()

    # each test must pass unmutated first
    def baseline(test):
        folder = os.path.join(out, "base", test.replace("/", "_"))
        copy_tree(folder)
        return test, run_test(folder, test, args.timeout, args.sim_seed)

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        broken = {t: r for t, r in pool.map(baseline, sorted({row["test"] for row in rows}))
                  if r != "pass"}
    for test, reason in broken.items():
        print(f"{test} fails without a mutant ({reason}); its mutants are not run")

    def one(row):
        folder = os.path.join(out, row["id"])
        copy_tree(folder)
        number = apply(folder, row)
        if number is None:
            return "GONE", "line not found, the row leaves the table"
        if not builds(folder, row["test"]):
            return "NO BUILD", "does not build, the row leaves the table"
        result = run_test(folder, row["test"], args.timeout, args.sim_seed)
        if result == "pass":
            if row["status"].startswith("waived"):
                return "WAIVED", row["status"]
            return "SURVIVED", "the test passed"
        if result == "time-out":
            return "TIME-OUT", f"no result within {args.timeout} s, not a kill"
        if not simulated(folder, row["test"]):
            return "NO BUILD", "the simulator did not compile it, the row leaves the table"
        return "KILLED", result

    runnable = [row for row in rows if row["test"] not in broken]
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(one, runnable))
    counts = {}
    for row, (verdict, note) in zip(runnable, results):
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{verdict} {row['id']} {row['file']}:{row['line']} {row['test']}: {note}")
    killed = counts.get("KILLED", 0)
    survived = counts.get("SURVIVED", 0) + counts.get("WAIVED", 0)
    others = ", ".join(f"{n} {v.lower()}" for v, n in sorted(counts.items())
                       if v not in ("KILLED", "SURVIVED", "WAIVED"))
    print(f"{killed} killed, {survived} survived, {counts.get('WAIVED', 0)} of them waived"
          + (f" ({others})" if others else ""))
    waived = sum(row["status"].startswith("waived") for row in read_table(args.table))
    if waived > MAX_WAIVED:
        print(f"{waived} waivers, at most {MAX_WAIVED} allowed")
    return 0 if killed + counts.get("WAIVED", 0) == len(rows) and waived <= MAX_WAIVED else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("draw", "run"))
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--units", default="", help="units whose tests pass")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--seed", type=int, default=1, help="seed of the draw")
    parser.add_argument("--sim-seed", type=int, default=1, help="seed of the test runs")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="datapath lines to draw")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--modules", default="", help="draw only from these modules")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    parser.add_argument("--jobs", type=int, default=0)
    args = parser.parse_args()
    args.table = os.path.join(ROOT, args.table)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
