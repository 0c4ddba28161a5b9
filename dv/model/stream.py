"""Result FIFO and stream, cycle by cycle against a TREADY pattern.

The FIFO holds 64 records, and the record offered on the stream sits in the
stream's output register outside them, so 65 records can be held. A record
that finds the 64 taken is dropped. Neither the cycle in which a record
enters the FIFO nor the cycle in which the head moves to the stream is
fixed, so the outcome is computed for several choices of both (VARIANTS),
and a program whose outcome depends on them is not one that the model
decides.
"""

import random

FIFO_DEPTH = 64
# cycles that the stream pattern runs on after the case, for the drain
TAIL = 4096


class Variant:
    def __init__(self, name, write_lag, serial, offer_lag, judge_before_pop):
        self.name = name
        self.write_lag = write_lag
        self.serial = serial
        self.offer_lag = offer_lag
        self.judge_before_pop = judge_before_pop


# the first is the one reported
VARIANTS = [
    Variant("nominal", 1, True, 1, False),
    Variant("parallel", 1, False, 1, False),
    Variant("early", 0, True, 1, True),
    Variant("late", 6, True, 3, False),
    Variant("slow", 12, False, 2, True),
]


def ready_pattern(stream, length):
    """TREADY in every case cycle from 0 to length - 1: high with the given
    probability from a seeded draw, and low through every stall."""
    rng = random.Random(stream.get("seed", 1))
    probability = stream.get("ready", 1.0)
    ready = [rng.random() < probability for _ in range(length)]
    for first, count in stream.get("stalls", []):
        for cycle in range(max(first, 0), min(first + count, length)):
            ready[cycle] = False
    return ready


def simulate(records, ready, clears, variant, probes=(), abort=None):
    """records in FIFO order, each with its result cycle. clears are the
    cycles in which a RESULT_OVERFLOW clear acts, and abort the cycle in
    which an abort acts, if any. Returns the accepted records with their
    handshake cycles, the dropped ones with their cycles, the ones that the
    abort discards, the drop count and flag as they stand after the last
    cycle, and the FIFO level, drop count and flag at the end of every probe
    cycle."""
    arrivals = {}
    free = None
    for index, record in enumerate(records):
        when = record["cycle"] + variant.write_lag
        if variant.serial and free is not None:
            when = max(when, free)
        free = when + 1
        arrivals.setdefault(when, []).append(index)
    clears = sorted(set(clears))

    fifo = []
    offered = None
    accepted = []
    dropped = []
    flushed = []
    drops = 0
    overflow = False
    seen = {}
    last = max(list(arrivals) + clears + list(probes) + [0])
    cycle = min(list(arrivals) + [0])
    while cycle <= last or fifo or offered is not None:
        if cycle >= len(ready):
            raise ValueError(f"stream pattern ends at cycle {len(ready)} with records held")
        popped = False
        if offered is not None and offered[1] <= cycle and ready[cycle]:
            accepted.append((offered[0], cycle))
            offered = None
            popped = True
        level = len(fifo) + (1 if popped and variant.judge_before_pop else 0)
        if cycle in clears:
            drops, overflow = 0, False
        if abort is not None and cycle >= abort:
            # the abort empties the FIFO and discards later records, but
            # the offered record stays until it is accepted
            flushed += [(index, cycle) for index, _ in fifo]
            flushed += [(index, cycle) for index in arrivals.get(cycle, [])]
            fifo = []
            if cycle in probes:
                seen[cycle] = (0, drops, overflow)
            cycle += 1
            continue
        for index in arrivals.get(cycle, []):
            if level >= FIFO_DEPTH:
                dropped.append((index, cycle))
                drops = min(drops + 1, 0xFFFFFFFF)
                overflow = True
            else:
                fifo.append((index, cycle))
                level += 1
        if offered is None and fifo and fifo[0][1] + variant.offer_lag <= cycle + 1:
            index, written = fifo.pop(0)
            offered = (index, max(written + variant.offer_lag, cycle + 1))
        if cycle in probes:
            seen[cycle] = (len(fifo), drops, overflow)
        cycle += 1
    return {"accepted": accepted, "dropped": dropped, "flushed": flushed, "drops": drops,
            "overflow": overflow, "probes": seen}


# registers that a read in mid-run can check, with the probe value they show
PROBED = {0x054: lambda level, drops, overflow: level,
          0x058: lambda level, drops, overflow: drops,
          0x04C: lambda level, drops, overflow: int(overflow) << 1}
PROBED_MASK = {0x054: 0xFFFFFFFF, 0x058: 0xFFFFFFFF, 0x04C: 0x2}
# cycles from a read's handshake target over which its register must hold
READ_SPAN = 6


def outcome(records, stream, clears, cycles, reads=(), abort=None):
    """The outcome under every variant. decided is False when the variants
    disagree on which records are dropped, the drop count or the flag, or on
    a register read in mid-run at any cycle of its span."""
    ready = ready_pattern(stream, cycles + TAIL)
    reads = [r for r in reads if r["addr"] in PROBED]
    probes = {r["cycle"] + k for r in reads for k in range(READ_SPAN)}
    results = [simulate(records, ready, clears, v, probes, abort) for v in VARIANTS]

    def values(result):
        return [sorted({PROBED[r["addr"]](*result["probes"][r["cycle"] + k])
                        for k in range(READ_SPAN)}) for r in reads]

    def key(result):
        return ([i for i, _ in result["accepted"]], result["drops"], result["overflow"],
                values(result))

    first = results[0]
    spread = [v.name for v, r in zip(VARIANTS, results) if key(r) != key(first)]
    expected = []
    for read, span in zip(reads, values(first)):
        expected.append(dict(read, value=span[0], mask=PROBED_MASK[read["addr"]],
                             steady=len(span) == 1))
    steady = all(r["steady"] for r in expected)
    if not steady:
        spread.append("read span")
    return dict(first, decided=not spread, disagree=spread, ready=ready, reads=expected)
