"""Checks that every case that uses the predistorter shows its sets on the
DAC words that its run compares.

Each program of such a case runs through the model once as written. The
commit of every lane by every PD_COMMIT write is then taken out alone, and
at least one compared DAC word of that lane must change. Every lane for
which the case writes a set other than the identity must have such a set
committed, and must give at least one compared DAC word that differs from
its mixer word of 5 cycles earlier. The words compared are those that the
case runner compares: none in the span that an abort leaves free, and none
from the cycle of a reset cut on.

A case that shows nothing by intent says so, with the reason, in a line
such as one of these:

    # pd: no dac change L4 L6 because both stay at zero
    # pd: no dac change L5 at 423 because the lane is disabled then
    # pd: no dac change L1 before the run because it is muted until later

The first form excuses the lanes named from showing their sets and
commits, though not from committing a set. The others excuse only the
commit of each lane named whose handshake is in that cycle, or the commit
before the run. A marker that excuses something that the DAC does show, or
nothing at all, is reported as well.
"""

import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "encoder"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import adc  # noqa: E402
import pd  # noqa: E402
import pd_regs  # noqa: E402
import run_case  # noqa: E402
import tmg_asm  # noqa: E402
import tmg_model  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
PD_LINE = re.compile(r"^\s*pd\s", re.M)
MARKER = re.compile(r"^#\s*pd:\s*no dac change\s+(.*)$", re.M)
MARKER_BODY = re.compile(r"^((?:L\d+[ ,]+)+)(?:at (\d+) |(before the run) )?(\w.*)$")
WHOLE_LANE = "lane"
SETUP = "setup"

# a program cut by a reset or an abort, as the seed runner reads it; the
# case runner's own form is taken from it
WRITTEN_CUT = re.compile(r"^cut (reset|abort) at (\d+)\s*$", re.M)
BUILD_LINE = re.compile(r"^build (\w+)", re.M)
CUT_LEAD = 16


class Marker:
    def __init__(self, text):
        match = MARKER_BODY.match(text.strip())
        if not match:
            raise ValueError(f"unparsed marker: # pd: no dac change {text.strip()}")
        self.lanes = [int(lane) for lane in re.findall(r"L(\d+)", match.group(1))]
        self.at = int(match.group(2)) if match.group(2) else SETUP if match.group(3) \
            else WHOLE_LANE
        self.text = text.strip()
        self.used = False


def programs(text):
    """(text, cut kind, cut cycle) of each program of a case."""
    written = WRITTEN_CUT.search(text)
    if written:
        first, _, second = WRITTEN_CUT.sub("", text).partition("\nnext\n")
        build = BUILD_LINE.search(first)
        if build and not BUILD_LINE.search(second):
            second = f"build {build.group(1)}\n" + second
        kind, cut = written.group(1), int(written.group(2))
        return [(first, kind, cut), (second, None, None)]
    inline = run_case.CUT_AT.search(text)
    if inline or run_case.AFTER_CUT.search(text):
        first, *rest = run_case.AFTER_CUT.split(text, maxsplit=1)
        kind, cut = inline.group(1), int(inline.group(2))
        parts = [(run_case.CUT_AT.sub("", first), kind, cut)]
        if rest:
            parts.append((rest[1], None, None))
        return parts
    return [(text, None, None)]


def encode(text, kind, cut):
    case = tmg_asm.assemble(text)
    if kind is not None:
        # the runners drop the stimulus from 16 cycles before a cut
        limit = cut - CUT_LEAD
        case["regs"] = [w for w in case["regs"] if w.get("cycle", -1) < limit]
        if kind == "abort":
            case["regs"].append({"addr": tmg_model.REG_CTRL, "value": tmg_model.CTRL_ABORT,
                                 "cycle": cut})
    return case


def compared(model, kind, cut):
    """Cycles whose DAC words the run compares."""
    keep = np.ones(model.cycles, dtype=bool)
    free = model.free_words()
    if free:
        keep[free[0]:free[1] + 1] = False
    if kind == "reset":
        keep[cut:] = False
    return keep


def written_sets(model):
    """Lanes whose shadow set acts unlike the identity after some accepted write."""
    shadow = pd_regs.reset_shadow(model.n_out)
    lanes = set()
    for _, addr, value in sorted(model.pd_regs.history, key=lambda item: item[0]):
        shadow[addr] = value
        lane = (addr - pd_regs.PD_BASE) // pd_regs.PD_STRIDE
        if not tmg_model.is_identity(pd_regs.coef_set(shadow, lane)):
            lanes.add(lane)
    return lanes


def commit_handshakes(case):
    """Handshake cycle of each commit, keyed by the cycle in which it acts."""
    return {(0 if w.get("cycle") is None else w["cycle"] + 1): w.get("cycle")
            for w in case["regs"] if w["addr"] == pd_regs.REG_PD_COMMIT}


def excused(markers, lane, at=WHOLE_LANE):
    for marker in markers:
        if lane in marker.lanes and marker.at in (WHOLE_LANE, at):
            marker.used = True
            return marker
    return None


def check_program(name, text, kind, cut, markers):
    findings = []
    case = encode(text, kind, cut)
    model = tmg_model.Model(case, adc.record(case)).run()
    keep = compared(model, kind, cut)
    dac = model.dac()
    clips = model.clips
    commits = model.pd_regs.active_sets()
    handshakes = commit_handshakes(case)

    # every commit taken out alone. A lane's DAC words depend on its own
    # commits only, so the n-th commit of every lane is taken out in one run
    ordered = {lane: sorted(commits[lane]) for lane in commits if commits[lane]}
    for rank in range(max((len(c) for c in ordered.values()), default=0)):
        taken = {lane: acts[rank] for lane, acts in ordered.items() if rank < len(acts)}
        model.pd_regs.commits = {lane: {c: s for c, s in commits[lane].items()
                                        if c != taken.get(lane)} for lane in commits}
        other = model.dac()
        model.pd_regs.commits = commits
        for lane, acts in sorted(taken.items()):
            handshake = handshakes.get(acts)
            label = "before the run" if handshake is None else f"at {handshake}"
            shows = bool((other[lane] != dac[lane]).any(axis=1)[keep].any())
            marker = excused(markers, lane, SETUP if handshake is None else handshake)
            if not shows and marker is None:
                findings.append(f"{name}: the commit of L{lane} {label} changes no compared "
                                f"DAC word of L{lane}")
            elif shows and marker is not None and marker.at != WHOLE_LANE:
                findings.append(f"{name}: the commit of L{lane} {label} changes DAC words, "
                                f"against the marker '{marker.text}'")
    model.clips = clips

    # every lane given a set other than the identity, which a marker does not
    # excuse from being committed
    for lane in sorted(written_sets(model)):
        if all(tmg_model.is_identity(coef) for coef in commits[lane].values()):
            findings.append(f"{name}: L{lane} is given a set other than the identity, and no "
                            f"commit copies one")
        mixer = model.lane_samples(model.out_lanes[lane], 0, model.cycles)
        differs = np.zeros(model.cycles, dtype=bool)
        differs[pd.LATENCY:] = (dac[lane][pd.LATENCY:] != mixer[:-pd.LATENCY]).any(axis=1)
        shows = bool(differs[keep].any())
        marker = excused(markers, lane)
        if not shows and marker is None:
            findings.append(f"{name}: L{lane} is given a set other than the identity, and no "
                            f"compared DAC word of it differs from its mixer word")
        elif shows and marker is not None:
            findings.append(f"{name}: L{lane} shows its set on DAC words, against the marker "
                            f"'{marker.text}'")
    return findings


def uses_predistorter(text):
    return bool(PD_LINE.search(text)) or any(
        run_case.uses_predistorter(encode(*program)) for program in programs(text))


def check_text(name, text):
    try:
        markers = [Marker(body) for body in MARKER.findall(text)]
    except ValueError as error:
        return [f"{name}: {error}"]
    findings = []
    for program, kind, cut in programs(text):
        findings += check_program(name, program, kind, cut, markers)
    findings += [f"{name}: the marker '{m.text}' excuses nothing" for m in markers if not m.used]
    return findings


def check_all(folder=CASES, names=None):
    """The number of cases checked and the findings. A case named that does
    not use the predistorter is a finding too."""
    if names is None:
        names = sorted(f[:-4] for f in os.listdir(folder) if f.endswith(".tmg"))
        only_pd = True
    else:
        only_pd = False
    checked, findings = 0, []
    for name in names:
        with open(os.path.join(folder, name + ".tmg")) as handle:
            text = handle.read()
        if not uses_predistorter(text):
            if not only_pd:
                findings.append(f"{name}: the case does not use the predistorter")
            continue
        checked += 1
        findings += check_text(name, text)
    return checked, findings


def main(argv):
    checked, findings = check_all(names=argv or None)
    for line in findings:
        print(line)
    print(f"{checked} cases that use the predistorter, {len(findings)} findings")
    print("FAIL" if findings or not checked else "PASS")
    return 1 if findings or not checked else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
