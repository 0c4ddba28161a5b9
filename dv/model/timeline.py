import bisect

TIME_BITS = 48
TIME_MASK = (1 << TIME_BITS) - 1
WORD = 8

REG_TB_LOAD_LO = 0x010
REG_TB_LOAD_HI = 0x014
REG_TB_CTRL = 0x018
LOAD_NOW = 1
ARM_SYNC = 2
DISARM = 4
# words already computed when a load takes effect, played on the old count
LOAD_LAG = 9


def time_diff(a, b):
    """a - b modulo 2^48, read as a signed 48-bit number."""
    d = (a - b) & TIME_MASK
    return d - (1 << TIME_BITS) if d >> (TIME_BITS - 1) else d


def before(a, b):
    return time_diff(a, b) < 0


def word_of(t):
    return t & ~(WORD - 1) & TIME_MASK


class Timeline:
    """Timebase of every case cycle. A segment runs from a load cycle to the
    next one, the first from before cycle 0, and within it the timebase has
    an unwrapped value that keeps counting past 2^48."""

    def __init__(self, loads=(), offset=0):
        self.starts = [0]
        self.values = [offset]
        for cycle, value in sorted(loads):
            value = word_of(value) + offset
            if cycle == self.starts[-1]:
                self.values[-1] = value
            else:
                self.starts.append(cycle)
                self.values.append(value)

    @classmethod
    def from_case(cls, writes, syncs=(), offset=0):
        """Loads from the case's timed register writes (handshake cycles) and
        its sync_i pulses (cycles in which sync_i is high). A TB_CTRL write
        acts in the cycle after its handshake, a TB_LOAD write stands from
        the cycle after its handshake, and a load takes the value that stands
        at the start of the cycle in which LOAD_NOW acts or sync_i is seen."""
        acts = {}
        stores = {}
        for write in writes:
            if "cycle" not in write:
                continue
            if write["addr"] == REG_TB_CTRL:
                cycle = write["cycle"] + 1
                acts[cycle] = acts.get(cycle, 0) | write["value"]
            elif write["addr"] in (REG_TB_LOAD_LO, REG_TB_LOAD_HI):
                stores.setdefault(write["cycle"], []).append(write)
        syncs = set(syncs)
        value = 0
        armed = False
        loads = []
        for cycle in sorted(set(acts) | set(stores) | syncs):
            control = acts.get(cycle, 0)
            seen = cycle in syncs and armed
            if control & LOAD_NOW or seen:
                loads.append((cycle + 1, value))

            # ARM_SYNC wins over DISARM and over the disarm of a sync load
            if control & ARM_SYNC:
                armed = True
            elif control & DISARM or seen:
                armed = False

            for write in stores.get(cycle, []):
                if write["addr"] == REG_TB_LOAD_LO:
                    value = (value & ~0xFFFFFFFF) | (write["value"] & 0xFFFFFFFF)
                else:
                    value = (value & 0xFFFFFFFF) | ((write["value"] & 0xFFFF) << 32)
        return cls(loads, offset)

    def segment(self, cycle):
        return max(bisect.bisect_right(self.starts, cycle) - 1, 0)

    def segment_end(self, k):
        return self.starts[k + 1] if k + 1 < len(self.starts) else None

    def unwrapped(self, cycle):
        k = self.segment(cycle)
        return self.values[k] + WORD * (cycle - self.starts[k])

    def timebase(self, cycle):
        return self.unwrapped(cycle) & TIME_MASK

    def to_unwrapped(self, t, cycle):
        """The unwrapped value in the segment of cycle that time t names, read
        against the timebase of that cycle."""
        return self.unwrapped(cycle) + time_diff(t, self.timebase(cycle))

    def cycle_of(self, u, k):
        """Cycle in which segment k's count reaches the word of unwrapped u, as
        if the segment went on for ever."""
        return self.starts[k] + (u - self.values[k]) // WORD

    def cut(self, k):
        """First unwrapped sample of segment k that a lane never outputs (T + 72
        of the old count for the load that ends the segment), or None."""
        end = self.segment_end(k)
        if end is None:
            return None
        return self.values[k] + WORD * (end - self.starts[k] + LOAD_LAG)

    def output_segment(self, cycle):
        return self.segment(cycle - LOAD_LAG)

    def output_unwrapped(self, cycle):
        k = self.output_segment(cycle)
        return self.values[k] + WORD * (cycle - self.starts[k])

    def reach(self, t, first):
        """First cycle from first on in which t is not after the timebase."""
        k = self.segment(first)
        cycle = first
        while True:
            behind = time_diff(t, self.timebase(cycle))
            if behind <= 0:
                return cycle
            cycle += -(-behind // WORD)
            end = self.segment_end(k)
            if end is None or cycle < end:
                return cycle
            k += 1
            cycle = end

    def loads_between(self, first, last):
        """Load cycles c with first < c <= last."""
        return [c for c in self.starts[1:] if first < c <= last]
