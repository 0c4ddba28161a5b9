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
# a clip whose word is this close to a PD_CLIP clear may fall on either side
CLIP_GUARD = 6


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
        is left to clip_bits."""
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

    def clip_bits(self, clips, cycle=None):
        """PD_CLIP at cycle (the end of the case when None) from the cycles of
        clipped words on dac_data_o. Returns the bits and the lanes whose bit
        is open because a clip lies within CLIP_GUARD cycles of a clear."""
        bits, open_lanes = 0, []
        for lane in range(self.n_out):
            seen = [c for c in clips.get(lane, []) if cycle is None or c < cycle]
            clears = [c for c in self.clip_clears[lane] if cycle is None or c < cycle]
            last_clear = max(clears) if clears else None
            if any(last_clear is None or c > last_clear for c in seen):
                bits |= 1 << lane
            # a clip well after the clear sets the bit whatever the cycle of one near it
            near = last_clear is not None and any(abs(c - last_clear) <= CLIP_GUARD for c in seen)
            if near and not any(c > last_clear + CLIP_GUARD for c in seen):
                open_lanes.append(lane)
        return bits, open_lanes
