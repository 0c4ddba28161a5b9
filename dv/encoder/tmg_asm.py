#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys

BUILDS = {
    "large": {"n_out": 8, "n_ro": 2, "n_thr": 8, "imem_depth": 4096},
    "small": {"n_out": 2, "n_ro": 1, "n_thr": 4, "imem_depth": 1024},
}

CONTROL = {"nop": 0, "add": 1, "sub": 2, "and": 3, "or": 4, "xor": 5, "sll": 6, "srl": 7,
           "sra": 8, "mov": 9, "slt": 10, "sltu": 11, "seq": 12, "beq": 16, "bne": 17,
           "blt": 18, "bge": 19, "bltu": 20, "bgeu": 21, "jmp": 22, "brr": 23, "wait": 24,
           "tnow": 25, "tadd": 26, "tfromm": 27, "tabs": 28, "halt": 30, "wide": 31}
TIMED = {"play": 1, "frame": 2, "freq": 3, "phase": 4, "vz": 5, "acquire": 6, "timer": 7}
COMPARE = {"==": "beq", "!=": "bne", "<": "blt", ">=": "bge", "<u": "bltu", ">=u": "bgeu"}
TIME_OPS = ("tnow", "tadd", "tfromm", "tabs")

REG_CTRL = 0x008
REG_THREAD_EN = 0x024
REG_LANE_EN = 0x028
REG_BANK_SEL = 0x02C
REG_TB_LOAD_LO = 0x010
REG_TB_LOAD_HI = 0x014
REG_TB_CTRL = 0x018
REG_IRQ_EN = 0x050
REG_PD_COMMIT = 0x064
REG_PD_CLIP = 0x068
PD_BASE = 0x400
PD_LANE_STRIDE = 64
PD_SOURCE = {"src1": 0x20, "src2": 0x30}
PD_TAPS = 16
PD_SOURCE_TAPS = 4
PD_ENABLE_BIT = 8
IRQ_GROUPS = {"lane": 0, "readout": 1, "thread": 2, "misc": 3, "clip": 4}
RESPONSES = {"okay": 0, "slverr": 2, "decerr": 3}
TB_LOAD_NOW = 1
TB_ARM_SYNC = 2
TIME_MASK = (1 << 48) - 1
# the register port takes one write and one read every second cycle, and the
# testbench places a timed access two cycles after the previous one of its
# channel at the earliest. Multi-write directives step by WRITE_SPACING.
WRITE_SPACING = 6
WRITE_GAP = 2
READ_GAP = 2
WAVE_BASE = 0x0010_0000
WEIGHT_BASE = 0x0020_0000
FRAC_BITS = 40


class AsmError(Exception):
    pass


def number(text):
    text = text.strip()
    try:
        return int(text, 0)
    except ValueError:
        return float(text)


def samples(text):
    sign = -1 if text.startswith("-") else 1
    text = text.lstrip("+-")
    words, _, rest = text.partition(".")
    return sign * (8 * int(words or "0") + int(rest or "0"))


def register(text):
    match = re.fullmatch(r"r(\d+)", text)
    if not match or int(match.group(1)) > 15:
        return None
    return int(match.group(1))


def q15(value):
    if isinstance(value, int) and abs(value) > 1:
        return value
    return max(-32768, min(32767, round(value * 32768)))


def q2_14(text):
    """A coefficient as a decimal (1.0 is 0x4000) or as its 16-bit integer."""
    value = number(text)
    if isinstance(value, float):
        value = round(value * (1 << 14))
    if not -32768 <= value <= 65535:
        raise AsmError(f"coefficient {text} does not fit in 16 bits")
    return value & 0xFFFF


def lane_mask(text):
    mask = 0
    for part in text.split(","):
        mask |= 1 << out_lane(part)
    return mask


def freq_word(mhz):
    return round(mhz * 1e6 / 2.56e9 * (1 << FRAC_BITS)) & ((1 << FRAC_BITS) - 1)


def phase_word(turns):
    return round(turns * (1 << FRAC_BITS)) & ((1 << FRAC_BITS) - 1)


def lane_frame(text):
    match = re.fullmatch(r"L(\d+)\.f(\d+)", text)
    if match:
        return int(match.group(1)), int(match.group(2))
    match = re.fullmatch(r"r(\d+)\.t(\d+)", text)
    if match:
        return 8 + int(match.group(1)), int(match.group(2))
    raise AsmError(f"bad lane and frame {text}")


def out_lane(text):
    match = re.fullmatch(r"L(\d+)", text)
    if not match:
        raise AsmError(f"bad output lane {text}")
    return int(match.group(1))


def ro_lane(text):
    match = re.fullmatch(r"r(\d+)", text)
    if not match:
        raise AsmError(f"bad readout lane {text}")
    return int(match.group(1))


def tones(text):
    mask = 0
    for part in re.split(r"[,+]", text):
        low, _, high = part.partition("-")
        for k in range(int(low), int(high or low) + 1):
            mask |= 1 << k
    return mask


UNITS = ("MHz", "turn", "turns")
FLAGS = ("nowake",)


def keywords(tokens):
    values = {}
    tokens = [t for t in tokens if t not in UNITS]
    k = 0
    while k < len(tokens):
        if tokens[k] in FLAGS:
            values[tokens[k]] = True
            k += 1
            continue
        values[tokens[k]] = tokens[k + 1] if k + 1 < len(tokens) else ""
        k += 2
    return values


def envelope_points(shape, params, length, interp):
    count = (length - 1) // interp + 2
    x = [k * interp for k in range(count)]
    center = (length - 1) / 2
    scale_value = float(params.get("amp", 1.0))
    if shape in ("gauss", "drag"):
        sigma = float(params["sigma"])
        beta = float(params.get("beta", 0.0)) if shape == "drag" else 0.0
        g = [math.exp(-((v - center) ** 2) / (2 * sigma * sigma)) for v in x]
        dg = [-(v - center) / (sigma * sigma) * gv for v, gv in zip(x, g)]
        return [(q15(scale_value * a), q15(-beta * scale_value * b)) for a, b in zip(g, dg)]
    raise AsmError(f"unknown envelope shape {shape}")


def raw_bundle(parts):
    """A code line bundle 0x<hex> is placed as it stands, legal or not."""
    tokens = parts[0].split()
    if len(parts) != 1 or tokens[0] != "bundle":
        return None
    return int(tokens[1], 16) & ((1 << 128) - 1)


def extra_bits(parts):
    """|| bits 0x<hex> sets further bits of the bundle, such as reserved ones."""
    extra = 0
    for part in parts:
        tokens = part.split()
        if tokens[0] == "bits":
            extra |= int(tokens[1], 16) & ((1 << 128) - 1)
    return extra


class Assembler:
    def __init__(self):
        self.build = dict(BUILDS["large"])
        self.labels = {}
        self.program = []
        self.addresses = []
        self.address = 0
        self.threads = {}
        self.envelopes = {}
        self.weights = {}
        self.regs = []
        self.timed_writes = []
        self.lane_enable = 0
        self.bank_select = None
        self.adc = {}
        self.triggers = []
        self.syncs = []
        self.host = []
        self.readback = []
        self.cycles = 4096
        self.run_cycle = 64
        self.stream = {}
        self.reads = []

    def parse(self, text):
        for line_number, raw in enumerate(text.splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            try:
                self.line(line)
            except (AsmError, KeyError, ValueError, IndexError) as error:
                raise AsmError(f"line {line_number}: {raw.strip()}: {error}") from None

    def line(self, line):
        tokens = line.replace(",", " , ").split()
        head = tokens[0]
        directive = getattr(self, "directive_" + head, None)
        if directive and not head.startswith("_"):
            directive(line.split()[1:])
            return
        match = re.match(r"(\w+):\s*(.*)", line)
        if match:
            self.labels[match.group(1)] = self.address
            line = match.group(2)
            if not line:
                return
        if self.address in self.addresses:
            raise AsmError(f"bundle {self.address} is placed twice")
        self.program.append([part.strip() for part in line.split("||")])
        self.addresses.append(self.address)
        self.address += 1

    # org N places the lines that follow from bundle N on. A bundle that no
    # line places is not loaded.
    def directive_org(self, args):
        self.address = int(args[0], 0)

    def directive_build(self, args):
        self.build = dict(BUILDS[args[0]])

    def directive_run(self, args):
        self.cycles = int(args[0])

    def directive_start(self, args):
        self.run_cycle = int(args[0])

    def directive_thread(self, args):
        index = int(args[0].lstrip("t"))
        info = {"start": self.address, "share": 0, "wake": 0}
        rest = " ".join(args[1:])
        share = re.search(r"share (\d+)(?:/64)?", rest)
        if share:
            info["share"] = int(share.group(1))
        start = re.search(r"start (\w+)", rest)
        if start:
            info["start"] = start.group(1)
        wake = re.search(r"wake on ([\w.,\s]+?)(?:\s+start|\s+share|$)", rest)
        if wake:
            for source in re.split(r"[,\s]+", wake.group(1).strip()):
                info["wake"] |= 1 << self.source(source)
        self.threads[index] = info

    def source(self, text):
        match = re.fullmatch(r"r(\d+)\.t(\d+)", text)
        if match:
            return 8 * int(match.group(1)) + int(match.group(2))
        match = re.fullmatch(r"trig(\d)", text)
        if match:
            return 16 + int(match.group(1))
        if text == "timer":
            return 20
        raise AsmError(f"bad event source {text}")

    def directive_env(self, args):
        name = args[0]
        end = args.index("points") if "points" in args else len(args)
        params = keywords(args[1:end] + (["shape", "points"] if end < len(args) else []))
        lanes = [out_lane(x) for x in params["lane"].split(",")]
        interp = int(params.get("interp", 1))
        shape = params["shape"]
        if shape == "points":
            index = args.index("points")
            points = [tuple(int(v, 0) for v in p.split(":")) for p in args[index + 1:]]
            length = int(params.get("len", (len(points) - 1) * interp + 1))
        elif shape == "const":
            length = int(params["len"])
            value = (q15(number(params.get("i", "1.0"))), q15(number(params.get("q", "0"))))
            points = [value] * ((length - 1) // interp + 2)
        else:
            length = int(params["len"])
            points = envelope_points(shape, params, length, interp)
        row = int(params["row"])
        if row + (len(points) + 15) // 16 > 256 or not 1 <= interp <= 16 or length >= 1 << 16:
            raise AsmError("envelope does not fit")
        self.envelopes[name] = {"lanes": lanes, "bank": int(params.get("bank", 1)), "row": row,
                                "interp": interp, "length": length, "points": points}

    def directive_weights(self, args):
        name = args[0]
        params = keywords(args[1:])
        lane = ro_lane(params["lane"])
        row = int(params["row"])
        length = int(params["len"])
        mask = tones(params.get("tones", "0-7"))
        if "rotate" in params:
            amp = float(params.get("amp", 1.0))
            angle = 2 * math.pi * float(params["rotate"])
            value = (q15(amp * math.cos(angle)), q15(amp * math.sin(angle)))
        else:
            value = (q15(number(params.get("wi", "1.0"))), q15(number(params.get("wq", "0"))))
        word = ((value[1] & 0xFFFF) << 16) | (value[0] & 0xFFFF)
        rows = [[word if (mask >> k) & 1 else 0 for k in range(8)] for _ in range(length)]
        self.weights[name] = {"lane": lane, "row": row, "rows": rows}

    def directive_disc(self, args):
        lane, tone = lane_frame(args[0])
        params = keywords(args[1:])
        base = 0x210 + 256 * (lane - 8) + 16 * tone
        self.regs.append((base, int(params.get("ci", "0"), 0) & 0xFFFF))
        self.regs.append((base + 4, int(params.get("cq", "0"), 0) & 0xFFFF))
        self.regs.append((base + 8, int(params.get("th", "0"), 0) & 0xFFFFFFFF))

    def directive_shift(self, args):
        self.regs.append((0x200 + 256 * ro_lane(args[0]), int(args[1])))

    def directive_lanes(self, args):
        for text in args:
            self.lane_enable |= 1 << out_lane(text)

    # stream ready P seed S: TREADY high with probability P in every cycle,
    # drawn from seed S. stall at CYCLE len N: TREADY low for N cycles.
    def directive_stream(self, args):
        params = keywords(args)
        self.stream["ready"] = float(params.get("ready", 1.0))
        self.stream["seed"] = int(params.get("seed", 1))

    def directive_stall(self, args):
        params = keywords(args)
        self.stream.setdefault("stalls", []).append([int(params["at"]), int(params["len"])])

    # read ADDR at CYCLE: a register read whose address handshake is in CYCLE
    def directive_read(self, args):
        self.reads.append({"addr": int(args[0], 0), "cycle": int(args[2])})

    def directive_bank(self, args):
        lane = out_lane(args[0])
        self.bank_select = (self.bank_select or 0) & ~(1 << lane) | (int(args[1]) << lane)

    # write ADDR VALUE [at CYCLE] [expect RESPONSE]
    def directive_write(self, args):
        rest, at, response = self.timing(args[2:])
        if rest:
            raise AsmError(f"unexpected {rest[0]}")
        write = {"addr": int(args[0], 0), "value": int(args[1], 0)}
        if at is not None:
            write["cycle"] = at
        if response != "okay":
            if at is None:
                raise AsmError("a write with an expected response needs a cycle")
            write["resp"] = RESPONSES[response]
        self.timed_writes.append(write)

    # a register write before the run, or at a cycle with its expected response
    def host_register(self, address, value, at=None, response="okay"):
        if at is None:
            if response != "okay":
                raise AsmError("a write with an expected response needs a cycle")
            self.regs.append((address, value & 0xFFFFFFFF))
            return
        write = {"addr": address, "value": value & 0xFFFFFFFF, "cycle": at}
        if response != "okay":
            write["resp"] = RESPONSES[response]
        self.timed_writes.append(write)

    def timing(self, args):
        """Pulls "at CYCLE" and "expect RESPONSE" out of a directive's words."""
        at, response, rest = None, "okay", []
        k = 0
        while k < len(args):
            if args[k] == "at":
                at = int(args[k + 1])
                k += 2
            elif args[k] == "expect":
                response = args[k + 1].lower()
                if response not in RESPONSES:
                    raise AsmError(f"unknown response {args[k + 1]}")
                k += 2
            else:
                rest.append(args[k])
                k += 1
        return rest, at, response

    # pd L1 taps V0 ... V15, or pd L1 taps h4=V h5=V: the lane's own taps,
    # the missing ones zero, and with "at CYCLE" one write a pair of taps,
    # WRITE_SPACING apart. A value with a point is Q2.14 (1.0 is 0x4000), an
    # integer is the register's 16 bits.
    # pd L1 src1 lane L0 on g V0 V1 V2 V3: source 1 (or src2), with any of
    # its lane, its enable (on or off) and its four taps.
    # pd commit L0,L1 / pd clip clear L0 / pd clip read, each "at CYCLE".
    def directive_pd(self, args):
        args, at, response = self.timing(args)
        step = lambda k: None if at is None else at + k * WRITE_SPACING
        if args[0] == "commit":
            self.host_register(REG_PD_COMMIT, lane_mask(args[1]), at, response)
            return
        if args[0] == "clip":
            if args[1] == "read":
                if at is None:
                    raise AsmError("a read needs a cycle")
                self.reads.append({"addr": REG_PD_CLIP, "cycle": at})
            elif args[1] == "clear":
                self.host_register(REG_PD_CLIP, lane_mask(args[2]), at, response)
            else:
                raise AsmError("want pd clip read or pd clip clear LANES")
            return
        lane = out_lane(args[0])
        base = PD_BASE + PD_LANE_STRIDE * lane
        if args[1] == "taps":
            taps = [0] * PD_TAPS
            for k, text in enumerate(args[2:]):
                index, _, value = text.rpartition("=")
                index = int(index.lstrip("h")) if index else k
                if index >= PD_TAPS:
                    raise AsmError(f"a lane has {PD_TAPS} own taps")
                taps[index] = q2_14(value)
            for k in range(PD_TAPS // 2):
                self.host_register(base + 4 * k, taps[2 * k] | taps[2 * k + 1] << 16, step(k),
                                   response)
            return
        if args[1] not in PD_SOURCE:
            raise AsmError("want pd LANE taps ... or pd LANE src1|src2 ...")
        base += PD_SOURCE[args[1]]
        params, taps, enable = {}, None, None
        rest = args[2:]
        k = 0
        while k < len(rest):
            if rest[k] in ("on", "off"):
                enable = rest[k] == "on"
                k += 1
            elif rest[k] == "lane":
                params["lane"] = out_lane(rest[k + 1])
                k += 2
            elif rest[k] == "g":
                taps = [q2_14(v) for v in rest[k + 1:k + 1 + PD_SOURCE_TAPS]]
                if len(taps) != PD_SOURCE_TAPS:
                    raise AsmError(f"a source has {PD_SOURCE_TAPS} taps")
                k += 1 + PD_SOURCE_TAPS
            else:
                raise AsmError(f"unexpected {rest[k]}")
        writes = []
        if enable is not None or "lane" in params:
            writes.append((base, params.get("lane", 0) | int(bool(enable)) << PD_ENABLE_BIT))
        if taps is not None:
            writes += [(base + 4, taps[0] | taps[1] << 16), (base + 8, taps[2] | taps[3] << 16)]
        for k, (address, value) in enumerate(writes):
            self.host_register(address, value, step(k), response)

    # irq clip lane ...: IRQ_EN with the groups named
    def directive_irq(self, args):
        args, at, response = self.timing(args)
        value = 0
        for name in args:
            value |= 1 << IRQ_GROUPS[name]
        self.host_register(REG_IRQ_EN, value, at, response)

    # load VALUE at CYCLE, or load VALUE on sync at CYCLE arm CYCLE. CYCLE is
    # the load cycle, the first in which timebase_o shows VALUE. A negative
    # VALUE counts back from 2^48. load again at CYCLE loads TB_LOAD as it
    # stands, with LOAD_NOW alone.
    def directive_load(self, args):
        params = keywords(args[1:])
        load = int(params["at"])
        if args[0] == "again":
            self.timed_writes.append({"addr": REG_TB_CTRL, "value": TB_LOAD_NOW,
                                      "cycle": load - 2})
            return
        value = int(args[0], 0) & TIME_MASK
        if params.get("on") == "sync":
            arm = int(params["arm"])
            # ARM_SYNC acts in arm + 1 and arms from arm + 2, where sync_i can
            # first load, so the load cycle is arm + 3 at the earliest
            if load < arm + 3:
                raise AsmError("a sync load comes three cycles or more after its arm")
            first = arm
            self.syncs.append(load - 1)
            control = (arm, TB_ARM_SYNC)
        else:
            first = load - 2
            control = (first, TB_LOAD_NOW)
        self.timed_writes += [
            {"addr": REG_TB_LOAD_LO, "value": value & 0xFFFFFFFF,
             "cycle": first - 2 * WRITE_SPACING},
            {"addr": REG_TB_LOAD_HI, "value": value >> 32, "cycle": first - WRITE_SPACING},
            {"addr": REG_TB_CTRL, "value": control[1], "cycle": control[0]}]

    # host write ADDR DATA[,DATA...] at CYCLE, or host read ADDR BEATS at
    # CYCLE: a memory port burst whose address goes out in CYCLE, DATA in 32
    # hex digits a beat
    def directive_host(self, args):
        kind, address = args[0], int(args[1], 0)
        if kind == "readback":
            # host readback ADDR BEATS: read after the program ends
            self.readback.append([address, int(args[2])])
            return
        if args[-2] != "at" or kind not in ("write", "read"):
            raise AsmError("want host write ADDR DATA,... at CYCLE or host read ADDR BEATS at CYCLE")
        access = {"kind": kind, "addr": address, "cycle": int(args[-1])}
        if kind == "write":
            access["data"] = [f"{int(d, 16):032x}" for d in args[2].split(",")]
            access["beats"] = len(access["data"])
        else:
            access["beats"] = int(args[2])
        if address % 16 or not 1 <= access["beats"] <= 16:
            raise AsmError("a host burst is 16-byte aligned and 1 to 16 beats long")
        self.host.append(access)

    # sync at CYCLE: sync_i high in CYCLE, with no register write
    def directive_sync(self, args):
        self.syncs.append(int(args[-1]))

    def directive_trig(self, args):
        self.triggers.append({"input": int(args[0]), "cycle": int(args[-1])})

    def directive_stim(self, args):
        if "." in args[0]:
            lane, tone = lane_frame(args[0])
            stim = self.adc_lane(lane - 8)
            params = keywords(args[1:])
            entry = {"tone": tone, "freq_mhz": float(params["freq"]), "amp": float(params["amp"]),
                     "phase": [float(params.get("phase0", 0)), float(params.get("phase1", 0))],
                     "gain": [float(params.get("gain0", 1)), float(params.get("gain1", 1))]}
            stim["tones"].append(entry)
        else:
            stim = self.adc_lane(ro_lane(args[0]))
            for key, value in keywords(args[1:]).items():
                stim[key] = number(value)

    def directive_shot(self, args):
        stim = self.adc_lane(ro_lane(args[0]))
        params = keywords(args[1:])
        state = 0
        for part in params["state"].split(","):
            if "=" in part:
                tone, value = part.split("=")
                state |= int(value) << int(tone.lstrip("t"))
            else:
                state = int(part, 0)
        stim["shots"].append({"at": samples(params["at"]), "state": state})

    def adc_lane(self, lane):
        return self.adc.setdefault(lane, {"lane": lane, "seed": 1, "noise": 0.0, "tau": 0,
                                          "tones": [], "shots": []})

    def encode(self):
        """Bundles by address, None where no line places one."""
        depth = self.build["imem_depth"]
        for address in self.addresses:
            if address >= depth:
                raise AsmError(f"bundle {address} lies past the last bundle of the build")
        bundles = [None] * (max(self.addresses) + 1 if self.addresses else 0)
        for address, parts in zip(self.addresses, self.program):
            raw = raw_bundle(parts)
            if raw is not None:
                bundles[address] = raw
                continue
            control = (0, 0, 0, 0, 0)
            timed = 0
            wide_phase = None
            extra = extra_bits(parts)
            parts = [part for part in parts if part.split()[0] != "bits"]
            for part in parts:
                # a tone list keeps its commas, which elsewhere separate operands
                part = re.sub(r"(tones\s+)([\d,\-]+)",
                              lambda match: match.group(1) + match.group(2).replace(",", "+"), part)
                tokens = [t for t in part.replace(",", " ").split() if t not in UNITS]
                if tokens[0] in TIMED:
                    timed, wide_phase = self.timed(tokens)
                else:
                    control = self.control(tokens)
            if wide_phase is not None:
                if control[0] != 0:
                    raise AsmError(f"bundle {address}: frame takes the whole bundle")
                word = (CONTROL["wide"] << 123) | (wide_phase << 80)
            else:
                op, rd, rs1, imm_sel, imm = control
                word = (op << 123) | (rd << 119) | (rs1 << 115) | (imm_sel << 114) \
                    | ((imm & 0xFFFFFFFF) << 80)
            bundles[address] = word | timed | extra
        return bundles

    def target(self, name):
        if name not in self.labels:
            raise AsmError(f"unknown label {name}")
        return self.labels[name]

    def control(self, tokens):
        op = tokens[0]
        if op == "br":
            return self.branch(tokens)
        if op in ("nop", "wait", "halt"):
            return (CONTROL[op], 0, 0, 0, 0)
        if op == "jmp":
            return (CONTROL[op], 0, 0, 1, self.target(tokens[-1]) << 16)
        if op in TIME_OPS:
            reg = register(tokens[1])
            if reg is not None:
                return (CONTROL[op], 0, 0, 0, reg)
            return (CONTROL[op], 0, 0, 1, samples(tokens[1]))
        if op in ("beq", "bne", "blt", "bge", "bltu", "bgeu"):
            left, right, label = tokens[1], tokens[2], tokens[-1]
            return self.compare(op, left, right, label)
        if op == "mov":
            rd = register(tokens[1])
            src = tokens[2]
            rs1 = 0
        else:
            rd, rs1 = register(tokens[1]), register(tokens[2])
            src = tokens[3]
        reg = register(src)
        if reg is not None:
            return (CONTROL[op], rd, rs1, 0, reg)
        return (CONTROL[op], rd, rs1, 1, int(src, 0))

    def compare(self, op, left, right, label):
        reg = register(right)
        target = self.target(label) << 16
        if reg is not None:
            return (CONTROL[op], 0, register(left), 0, target | reg)
        value = int(right, 0)
        if not -32768 <= value <= 32767:
            raise AsmError("branch immediate out of range")
        return (CONTROL[op], 0, register(left), 1, target | (value & 0xFFFF))

    def branch(self, tokens):
        left, relation, right, label = tokens[1], tokens[2], tokens[3], tokens[-1]
        if "." in left:
            lane, tone = lane_frame(left)
            value = int(right)
            if relation == "!=":
                value ^= 1
            return (CONTROL["brr"], 0, 8 * (lane - 8) + tone, 1,
                    (self.target(label) << 16) | value)
        return self.compare(COMPARE[relation], left, right, label)

    def when(self, tokens):
        if "at" not in tokens:
            return 0, 0, 0
        text = tokens[tokens.index("at") + 1]
        base_m = 1 if text[0] == "M" else 0
        rest = text[1:]
        if not rest:
            return base_m, 0, 0
        reg = register(rest.lstrip("+"))
        if reg is not None:
            return base_m, 1, reg
        offset = samples(rest)
        if not -(1 << 17) <= offset < (1 << 17):
            raise AsmError("time offset out of range")
        return base_m, 0, offset & 0x3FFFF

    def timed(self, tokens):
        op = tokens[0]
        base_m, off_sel, offset = self.when(tokens)
        lane = 0
        payload = 0
        wide_phase = None
        params = keywords(tokens[2:])
        if op == "timer":
            pass
        elif op == "acquire":
            lane = 8 + ro_lane(tokens[1])
            mask = tones(params["tones"])
            if "weights" in params:
                row = self.weights[params["weights"]]["row"]
            else:
                row = int(params.get("row", "0"))
            nowake = 1 if "nowake" in params else 0
            payload = (mask << 44) | (row << 34) | (nowake << 33) | int(params["len"])
        else:
            lane, frame = lane_frame(tokens[1])
            payload = frame << 48
            if op == "play":
                env = self.envelopes[params["env"]]
                if lane not in env["lanes"]:
                    raise AsmError(f"envelope {params['env']} is not loaded on lane {lane}")
                amp_text = params.get("amp", "1.0")
                reg = register(amp_text)
                if reg is not None:
                    payload |= (reg << 32) | (1 << 31)
                else:
                    payload |= (q15(float(amp_text)) & 0xFFFF) << 32
                length = int(params.get("len", env["length"]))
                payload |= (env["row"] << 22) | ((env["interp"] - 1) << 18) | length
            elif op == "frame":
                payload |= freq_word(float(params["freq"]))
                wide_phase = phase_word(float(params.get("phase", "0")))
            elif op == "freq":
                payload |= freq_word(float(tokens[2]))
            elif op == "phase":
                payload |= phase_word(float(tokens[2]))
            elif op == "vz":
                reg = register(tokens[2])
                if reg is not None:
                    payload |= (1 << 47) | reg
                else:
                    payload |= phase_word(float(tokens[2]))
        timed = (TIMED[op] << 76) | (lane << 72) | (base_m << 71) | (off_sel << 70) \
            | (offset << 52) | payload
        return timed, wide_phase

    def case(self):
        """Registers are written in list order; a write with a cycle must act in
        the cycle after that one (CTRL.RUN acts at run_cycle). mem_writes are
        full 16-byte AXI4 beats to load before the first register write."""
        bundles = self.encode()
        wave = []
        banks = 0
        for env in self.envelopes.values():
            words = [((q & 0xFFFF) << 16) | (i & 0xFFFF) for i, q in env["points"]]
            for lane in env["lanes"]:
                wave.append({"lane": lane, "bank": env["bank"], "row": env["row"], "points": words})
                banks |= env["bank"] << lane
        weights = [{"lane": w["lane"], "row": w["row"], "rows": w["rows"]}
                   for w in self.weights.values()]
        regs = [(REG_BANK_SEL, banks if self.bank_select is None else self.bank_select),
                (REG_LANE_EN, self.lane_enable)]
        enable = 0
        for index, info in sorted(self.threads.items()):
            start = info["start"]
            if isinstance(start, str):
                start = self.target(start)
            regs += [(0x100 + 16 * index, start), (0x104 + 16 * index, info["share"]),
                     (0x108 + 16 * index, info["wake"])]
            enable |= 1 << index
        regs += self.regs
        regs.append((REG_THREAD_EN, enable))
        writes = [{"addr": a, "value": v} for a, v in regs]
        timed = [{"addr": REG_CTRL, "value": 1, "cycle": self.run_cycle - 1}] + self.timed_writes
        timed.sort(key=lambda w: w["cycle"])
        for before, after in zip(timed, timed[1:]):
            if after["cycle"] - before["cycle"] < WRITE_GAP:
                raise AsmError(f"timed writes at cycles {before['cycle']} and {after['cycle']}"
                               f" are closer than {WRITE_GAP} cycles")
        writes += timed
        reads = sorted(read["cycle"] for read in self.reads)
        for before, after in zip(reads, reads[1:]):
            if after - before < READ_GAP:
                raise AsmError(f"timed reads at cycles {before} and {after} are closer than "
                               f"{READ_GAP} cycles")
        return {
            "build": self.build,
            "run_cycle": self.run_cycle,
            "cycles": self.cycles,
            "imem": [None if b is None else f"{b:032x}" for b in bundles],
            "wave": wave,
            "weights": weights,
            "regs": writes,
            "mem_writes": self.beats(bundles, wave, weights),
            "adc": list(self.adc.values()),
            "triggers": self.triggers,
            "syncs": sorted(self.syncs),
            "host": sorted(self.host, key=lambda access: access["cycle"]),
            "labels": self.labels,
        } | ({"stream": self.stream} if self.stream else {}) \
          | ({"reads": self.reads} if self.reads else {}) \
          | ({"readback": self.readback} if self.readback else {})

    def beats(self, bundles, wave, weights):
        beats = [[16 * n, f"{b:032x}"] for n, b in enumerate(bundles) if b is not None]
        for block in wave:
            words = list(block["points"])
            words += [0] * (-len(words) % 16)
            base = WAVE_BASE + 0x8000 * block["lane"] + 0x4000 * block["bank"] + 64 * block["row"]
            for k in range(0, len(words), 4):
                value = sum(w << (32 * j) for j, w in enumerate(words[k:k + 4]))
                beats.append([base + 4 * k, f"{value:032x}"])
        for block in weights:
            for k, row in enumerate(block["rows"]):
                address = WEIGHT_BASE + 0x8000 * block["lane"] + 32 * ((block["row"] + k) % 1024)
                for half in range(2):
                    value = sum(w << (32 * j) for j, w in enumerate(row[4 * half:4 * half + 4]))
                    beats.append([address + 16 * half, f"{value:032x}"])
        return beats


def assemble(text):
    asm = Assembler()
    asm.parse(text)
    return asm.case()


def main(argv):
    parser = argparse.ArgumentParser(description="encode a tmg program and case")
    parser.add_argument("source")
    parser.add_argument("-o", "--output")
    args = parser.parse_args(argv)
    with open(args.source) as handle:
        case = assemble(handle.read())
    text = json.dumps(case, indent=1)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text + "\n")
    else:
        print(text)


if __name__ == "__main__":
    main(sys.argv[1:])
