# Trigger limit reference model

import bisect
import collections
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import oph_model as model  # noqa: E402

NUM_BUCKETS = 8
NUM_BANKS = model.NUM_BANKS
NUM_REGIONS = model.NUM_REGIONS
NUM_CLASSES = model.NUM_CLASSES
PERIOD_MASK = (1 << 32) - 1
BURST_MASK = (1 << 16) - 1
COUNT_MAX = (1 << 32) - 1

# Register map of the interface specification
LIMIT_CTRL = 0xA00
LIMIT_PERIOD = 0xA20
LIMIT_BURST = 0xA40
LIMIT_LEVEL = 0xA60
LIMIT_MAP = 0x160
BANK_STRIDE = 0x400
IRQ_STATUS = 0x040
COUNTER_BASE = 0x080
LIMIT_COUNT_INDEX = 10
IRQ_LIMIT = 12
CTRL_ENABLE_MASK = 0xFF
MAP_RESET = 0x76543210
MAP_FIELD_W = 4
MAP_NONE = 0x8
MAP_BUCKET_MASK = 0x7

# A decision register write and a trigger: old value before BVALID, new value from 8 cycles
# after it, either in between
MAP_SETTLE = 8

# A decision reads its bucket in the cycle before its trigger
READ_LEAD = 1

# A register write, by the cycle in which its BVALID rises, with every byte strobe set
Write = collections.namedtuple("Write", ("cycle", "address", "data"))


class AmbiguousDecision(ValueError):
    """A passing decision within MAP_SETTLE cycles of a LIMIT_MAP write that moves its class."""


def period_address(bucket):
    return LIMIT_PERIOD + 4 * _check_bucket(bucket)


def burst_address(bucket):
    return LIMIT_BURST + 4 * _check_bucket(bucket)


def level_address(bucket):
    return LIMIT_LEVEL + 4 * _check_bucket(bucket)


def count_address(bucket):
    return COUNTER_BASE + 4 * (LIMIT_COUNT_INDEX + _check_bucket(bucket))


def map_address(bank, region):
    if not 0 <= bank < NUM_BANKS or not 0 <= region < NUM_REGIONS:
        raise ValueError(f"no LIMIT_MAP of bank {bank} region {region}")
    return LIMIT_MAP + BANK_STRIDE * bank + 4 * region


def _check_bucket(bucket):
    if not 0 <= int(bucket) < NUM_BUCKETS:
        raise ValueError(f"bucket {bucket} is not 0 to {NUM_BUCKETS - 1}")
    return int(bucket)


def map_value(targets):
    """LIMIT_MAP word of eight class targets, each a bucket or None for no bucket."""
    if len(targets) != NUM_CLASSES:
        raise ValueError(f"a map needs {NUM_CLASSES} targets")
    value = 0
    for c, target in enumerate(targets):
        field = MAP_NONE if target is None else _check_bucket(target)
        value |= field << (MAP_FIELD_W * c)
    return value


def map_targets(value):
    """Targets of a LIMIT_MAP word: the bucket of each class, None where NONE is set."""
    out = []
    for c in range(NUM_CLASSES):
        field = (int(value) >> (MAP_FIELD_W * c)) & 0xF
        out.append(None if field & MAP_NONE else field & MAP_BUCKET_MASK)
    return out


def bucket_of(value, winner):
    return map_targets(value)[int(winner)]


def _decode(address):
    """Kind and index of a register that the bucket model follows, None for the others."""
    if address == LIMIT_CTRL:
        return "ctrl", None
    if LIMIT_PERIOD <= address < LIMIT_PERIOD + 4 * NUM_BUCKETS:
        return "period", (address - LIMIT_PERIOD) // 4
    if LIMIT_BURST <= address < LIMIT_BURST + 4 * NUM_BUCKETS:
        return "burst", (address - LIMIT_BURST) // 4
    for bank in range(NUM_BANKS):
        base = LIMIT_MAP + BANK_STRIDE * bank
        if base <= address < base + 4 * NUM_REGIONS:
            return "map", (bank, (address - base) // 4)
    if address == IRQ_STATUS:
        return "irq", None
    return None, None


class Timeline:
    """Values of one quantity by cycle, kept as the cycles where it changes."""

    def __init__(self, start, value):
        self.cycles = [start]
        self.values = [value]

    def set(self, cycle, value):
        if value == self.values[-1]:
            return
        if cycle < self.cycles[-1]:
            raise ValueError(f"change at cycle {cycle} before the one at {self.cycles[-1]}")
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        k = bisect.bisect_right(self.cycles, cycle) - 1
        if k < 0:
            raise ValueError(f"cycle {cycle} is before the start at {self.cycles[0]}")
        return self.values[k]

    def changes(self):
        return list(zip(self.cycles, self.values))


class Limits:
    """The eight buckets and the limit maps, from reset or from a given state.

    Cycles are those of the interface specification: a write is given by the cycle in which
    its BVALID rises, and a decision by its trigger cycle T, so that it reads its bucket in
    cycle T - 1. Call run once with every decision and write of an epoch between resets.
    """

    def __init__(self, start=0):
        self.start = int(start)
        self.enabled = [False] * NUM_BUCKETS
        self.period = [0] * NUM_BUCKETS
        self.burst = [0] * NUM_BUCKETS
        self.level = [0] * NUM_BUCKETS
        self.due = [None] * NUM_BUCKETS
        self.count = [0] * NUM_BUCKETS
        self.maps = [[MAP_RESET] * NUM_REGIONS for _ in range(NUM_BANKS)]
        self.levels = [Timeline(self.start, 0) for _ in range(NUM_BUCKETS)]
        self.counts = [Timeline(self.start, 0) for _ in range(NUM_BUCKETS)]
        self.cause_sets = []
        self.cause_clears = []
        self.end = self.start

    # Register writes before run, with no decision near them
    def preset(self, address, data):
        kind, index = _decode(address)
        if kind == "map":
            bank, region = index
            self.maps[bank][region] = int(data) & PERIOD_MASK
        elif kind is not None:
            raise ValueError(f"preset takes LIMIT_MAP words only, not 0x{address:03x}")

    def ctrl_value(self):
        return sum(1 << b for b in range(NUM_BUCKETS) if self.enabled[b])

    def _check_cycle(self, cycle):
        if cycle > self.end:
            raise ValueError(f"cycle {cycle} is beyond the model's last cycle {self.end}")
        return cycle

    def level_at(self, bucket, cycle):
        """LEVEL of a bucket in a cycle; a LIMIT_LEVEL read with its address handshake in
        cycle a returns level_at(b, a + 1)."""
        return self.levels[_check_bucket(bucket)].at(self._check_cycle(cycle))

    def count_at(self, bucket, cycle):
        """LIMIT_COUNT of a bucket in a cycle, each limited decision counted from T + 1."""
        return self.counts[_check_bucket(bucket)].at(self._check_cycle(cycle))

    def cause_at(self, cycle):
        """The LIMIT cause in a cycle. A cause set in the cycle of a clear stays set."""
        self._check_cycle(cycle)
        for set_cycle in self.cause_sets:
            if set_cycle <= cycle and not any(set_cycle < clear <= cycle
                                              for clear in self.cause_clears):
                return 1
        return 0

    def run(self, triggers, passed, banks, regions, winners, writes=(), end_cycle=None):
        """Pass, limited, bucket and token taken of every decision, in trigger order.

        triggers, passed, banks, regions and winners give one decision each. writes lists
        Write entries; those to registers that the buckets do not use are ignored. The model
        runs to end_cycle, or to the last input. Returns a dict of arrays: "passed",
        "limited", "bucket" (-1 for none) and "took".
        """
        triggers = np.asarray(triggers, dtype=np.int64).reshape(-1)
        count = len(triggers)
        passed = np.asarray(passed, dtype=bool).reshape(-1)
        banks = np.asarray(banks, dtype=np.int64).reshape(-1)
        regions = np.asarray(regions, dtype=np.int64).reshape(-1)
        winners = np.asarray(winners, dtype=np.int64).reshape(-1)
        if not (len(passed) == len(banks) == len(regions) == len(winners) == count):
            raise ValueError("every decision needs a trigger, pass, bank, region and winner")
        reads = {}
        for k, trigger in enumerate(triggers):
            cycle = int(trigger) - READ_LEAD
            if cycle < self.end:
                raise ValueError(f"decision {k} reads its bucket in cycle {cycle}, before the "
                                 f"model's cycle {self.end}")
            if cycle in reads:
                raise ValueError(f"decisions {reads[cycle]} and {k} read in one cycle {cycle}")
            reads[cycle] = k

        # Writes by cycle, and the map history of each bank and region for the decisions
        writes = sorted((Write(int(w.cycle), int(w.address), int(w.data) & PERIOD_MASK)
                         for w in writes), key=lambda w: w.cycle)
        writes_at = collections.defaultdict(list)
        history = collections.defaultdict(list)
        for w in writes:
            kind, index = _decode(w.address)
            if kind is None:
                continue
            if w.cycle < self.end:
                raise ValueError(f"write at cycle {w.cycle} before the model's cycle {self.end}")
            if kind == "map":
                history[index].append((w.cycle, w.data))
            else:
                writes_at[w.cycle].append((kind, index, w.data))
        targets = self._targets(triggers, passed, banks, regions, winners, history)

        result = {"passed": passed.copy(), "limited": np.zeros(count, dtype=bool),
                  "bucket": targets, "took": np.zeros(count, dtype=bool)}
        inputs = sorted(set(reads) | set(writes_at))
        last = max(inputs) if inputs else self.end
        end_cycle = last + 1 if end_cycle is None else int(end_cycle)
        position = 0
        cycle = self.end
        while True:
            # Jump to the next cycle with a write, a read or a token due
            while position < len(inputs) and inputs[position] < cycle:
                position += 1
            candidates = [inputs[position]] if position < len(inputs) else []
            candidates += [d for b, d in enumerate(self.due) if self.enabled[b] and d is not None]
            if not candidates:
                break
            cycle = max(cycle, min(candidates))
            if cycle >= end_cycle:
                break
            self._step(cycle, reads.get(cycle), writes_at.get(cycle, ()), result)
            cycle += 1
        self.end = max(self.end, end_cycle)

        # Maps after the run, for a run that follows
        for (bank, region), entries in history.items():
            self.maps[bank][region] = entries[-1][1]
        return result

    def _targets(self, triggers, passed, banks, regions, winners, history):
        """Bucket of every decision from its bank's map as sampled with its other registers."""
        cycles = {key: [c for c, _ in entries] for key, entries in history.items()}
        out = np.full(len(triggers), -1, dtype=np.int64)
        for k in range(len(triggers)):
            key = (int(banks[k]), int(regions[k]))
            trigger = int(triggers[k])
            entries = history.get(key, [])
            settled = bisect.bisect_right(cycles.get(key, []), trigger - MAP_SETTLE)
            value = entries[settled - 1][1] if settled else self.maps[key[0]][key[1]]
            target = bucket_of(value, winners[k])

            # Writes whose BVALID is from T - 7 to T may or may not reach the decision
            near = bisect.bisect_right(cycles.get(key, []), trigger)
            for _, other in entries[settled:near]:
                if passed[k] and bucket_of(other, winners[k]) != target:
                    raise AmbiguousDecision(
                        f"decision {k} with trigger {trigger} meets a LIMIT_MAP write of bank "
                        f"{key[0]} region {key[1]} that moves class {int(winners[k])}")
            out[k] = -1 if target is None else target
        return out

    def _step(self, cycle, read, writes, result):
        """Cycle t: tokens due, the decision's read, this cycle's writes, then X(t + 1)."""
        # Tokens due now, by the schedule before this cycle's writes
        due_now = [False] * NUM_BUCKETS
        for b in range(NUM_BUCKETS):
            if self.enabled[b] and self.due[b] == cycle:
                due_now[b] = True
                self.due[b] = cycle + self.period[b]

        # The decision that reads its bucket now
        take = [0] * NUM_BUCKETS
        if read is not None:
            b = int(result["bucket"][read])
            if result["passed"][read] and b >= 0 and self.enabled[b]:
                if self.level[b] >= 1:
                    take[b] = 1
                    result["took"][read] = True
                else:
                    result["passed"][read] = False
                    result["limited"][read] = True
                    self.count[b] = min(self.count[b] + 1, COUNT_MAX)
                    self.counts[b].set(cycle + READ_LEAD + 1, self.count[b])
                    self.cause_sets.append(cycle + READ_LEAD + 1)
        add = [int(due_now[b] and self.level[b] < self.burst[b]) for b in range(NUM_BUCKETS)]

        # Writes in effect from this cycle or the next
        enabled = list(self.enabled)
        burst = list(self.burst)
        for kind, index, data in writes:
            if kind == "ctrl":
                enabled = [bool(data >> b & 1) for b in range(NUM_BUCKETS)]
            elif kind == "burst":
                burst[index] = data & BURST_MASK
            elif kind == "period":
                old = self.period[index]
                self.period[index] = data
                if not self.enabled[index]:
                    continue
                if data == 0:
                    self.due[index] = None
                elif old == 0 or self.due[index] is None:
                    self.due[index] = cycle + data
                else:
                    self.due[index] = cycle + min(self.due[index] - cycle, data)
            elif kind == "irq":
                if data >> IRQ_LIMIT & 1:
                    self.cause_clears.append(cycle)

        # Next state
        for b in range(NUM_BUCKETS):
            if not enabled[b]:
                level = 0
                self.due[b] = None
            elif not self.enabled[b]:
                level = burst[b]
                self.due[b] = cycle + self.period[b] if self.period[b] else None
            else:
                level = min(self.level[b] + add[b] - take[b], burst[b])
            self.level[b] = level
            self.levels[b].set(cycle + 1, level)
        self.enabled = enabled
        self.burst = burst


def limit_decisions(decisions, triggers, writes=(), limits=None, end_cycle=None):
    """Decisions of DECISION_DTYPE with pass, code and limited after the buckets.

    triggers holds the trigger cycle of every decision. limits is the Limits to run, from
    reset when None. Returns the new decisions and the Limits, which keeps the counts, the
    LEVEL of every bucket by cycle and the LIMIT cause.
    """
    limits = Limits() if limits is None else limits
    decisions = np.array(decisions, dtype=model.DECISION_DTYPE, copy=True)
    result = limits.run(triggers, decisions["pass"], decisions["bank"], decisions["region"],
                        decisions["class"], writes, end_cycle)
    limited = result["limited"]
    decisions["pass"][limited] = 0
    decisions["code"][limited] = 0
    decisions["limited"] = limited
    return decisions, limits, result
