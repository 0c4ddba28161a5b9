import pd

OKAY = 0
SLVERR = 2
DECERR = 3

REG_PD_COMMIT = 0x064
REG_PD_CLIP = 0x068
PD_BASE = 0x400
PD_STRIDE = 64
TAP_WORDS = 8
SRC_OFFSETS = (0x20, 0x30)
XT_OFFSETS = ((0x24, 0x28), (0x34, 0x38))
RESERVED_OFFSETS = (0x2C, 0x3C)
REG_IRQ_EN = 0x050
IRQ_CLIP = 4


def decode(addr):
    """(lane, offset) of a predistorter register, or None when addr lies
    outside the predistorter block."""
    if not PD_BASE <= addr < PD_BASE + 8 * PD_STRIDE:
        return None
    return (addr - PD_BASE) // PD_STRIDE, (addr - PD_BASE) % PD_STRIDE


def reset_shadow(n_out):
    shadow = {}
    for lane in range(n_out):
        base = PD_BASE + PD_STRIDE * lane
        for k in range(TAP_WORDS):
            shadow[base + 4 * k] = 0
        shadow[base + 4 * (pd.PRECURSOR // 2)] = pd.UNITY << (16 * (pd.PRECURSOR % 2))
        for offset in SRC_OFFSETS + XT_OFFSETS[0] + XT_OFFSETS[1]:
            shadow[base + offset] = 0
    return shadow


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def coef_set(shadow, lane):
    base = PD_BASE + PD_STRIDE * lane
    taps = []
    for k in range(TAP_WORDS):
        word = shadow[base + 4 * k]
        taps += [signed16(word), signed16(word >> 16)]
    sources = []
    for s in range(pd.SOURCES):
        select = shadow[base + SRC_OFFSETS[s]]
        low, high = (shadow[base + offset] for offset in XT_OFFSETS[s])
        sources.append(pd.Source((select >> 8) & 1, select & 0xF,
                                 (signed16(low), signed16(low >> 16),
                                  signed16(high), signed16(high >> 16))))
    return pd.CoefSet(taps, sources)


class PdRegisters:
    """Writes are taken in order: the case's setup writes (no cycle) first,
    in file order, then the timed writes by handshake cycle. A setup commit
    sets the active set from case cycle 0."""

    def __init__(self, writes, n_out):
        self.n_out = n_out
        self.shadow = reset_shadow(n_out)
        self.history = []
        self.commits = {lane: {} for lane in range(n_out)}
        self.clip_clears = {lane: [] for lane in range(n_out)}
        self.responses = []
        setup = [w for w in writes if "cycle" not in w]
        timed = sorted((w for w in writes if "cycle" in w), key=lambda w: w["cycle"])
        for write in setup + timed:
            self.responses.append(self.write(write))

    def write(self, write):
        addr, value, cycle = write["addr"], write["value"] & 0xFFFFFFFF, write.get("cycle")
        if addr == REG_PD_COMMIT:
            acts = 0 if cycle is None else cycle + 1
            for lane in range(self.n_out):
                if (value >> lane) & 1:
                    self.commits[lane][acts] = coef_set(self.shadow, lane)
            return (addr, cycle, OKAY)
        if addr == REG_PD_CLIP:
            for lane in range(self.n_out):
                if (value >> lane) & 1:
                    self.clip_clears[lane].append(-1 if cycle is None else cycle + 1)
            return (addr, cycle, OKAY)
        place = decode(addr)
        if place is None:
            return None
        lane, offset = place
        if lane >= self.n_out or offset in RESERVED_OFFSETS:
            return (addr, cycle, DECERR)
        if offset in SRC_OFFSETS:
            value &= 0x10F
            if value >> 8 and ((value & 0xF) == lane or (value & 0xF) >= self.n_out):
                return (addr, cycle, SLVERR)
        self.shadow[addr] = value
        self.history.append((-1 if cycle is None else cycle, addr, value))
        return (addr, cycle, OKAY)

    def write_responses(self):
        return [{"addr": a, "cycle": c, "resp": r} for a, c, r in
                (item for item in self.responses if item is not None)]

    def readback(self, addr, cycle):
        """Value and response of a read whose address handshake is in cycle,
        or None for an address outside the predistorter's registers. PD_CLIP
        is left to clip_timeline."""
        if addr == REG_PD_COMMIT:
            return 0, OKAY
        place = decode(addr)
        if place is None:
            return None
        lane, offset = place
        if lane >= self.n_out or offset in RESERVED_OFFSETS:
            return 0, DECERR
        value = reset_shadow(self.n_out)[addr]
        for written, target, data in self.history:
            if target == addr and written < cycle:
                value = data
        return value, OKAY

    def active_sets(self):
        """Per lane, the set copied by each commit, keyed by the cycle in
        which the commit acts."""
        return self.commits

    def clip_timeline(self, clips, cycles, free=None):
        """CLIP of every lane as a read whose address handshake is in cycle t
        sees it, for t = 0 to cycles: 1, 0, or None where it is not decided.
        clips[lane] holds the cycles of clipped words on dac_data_o, and
        free[lane] the cycles of words that the manual leaves free and that
        may clip. A clipped word in cycle c sets the bit from c + 1, and a
        clear that acts in a clears it from a + 1 unless a word clips in a."""
        free = free or {}
        bits = {}
        for lane in range(self.n_out):
            clipped = set(clips.get(lane, ()))
            maybe = set(free.get(lane, ()))
            clears = set(self.clip_clears[lane])
            state = 0
            seen = [state]
            for cycle in range(cycles):
                kept = 0 if cycle in clears else state
                if cycle in clipped or kept == 1:
                    state = 1
                elif cycle in maybe or kept is None:
                    state = None
                else:
                    state = 0
                seen.append(state)
            bits[lane] = seen
        return bits
