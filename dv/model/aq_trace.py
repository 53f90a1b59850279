"""Trace averaging unit of aq_qcu, replayed over a run of the control model."""

from __future__ import annotations

import heapq
import pathlib
import shutil
from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

import aq_signal as sig
from aq_track import package_constants

PKG = package_constants()
TAP = PKG["TRACE_TAP_LATENCY"]
ADD_DEPTH = PKG["TRACE_ADD_DEPTH"]
BINS = PKG["TRACE_BINS"]
ENTRIES = PKG["TRACE_ENTRIES"]
MAX_WINDOWS = PKG["TRACE_MAX_WINDOWS"]
COUNT_MASK = (1 << PKG["TRACE_COUNT_WIDTH"]) - 1
EVENT_MAX = (1 << PKG["TRACE_EVENT_WIDTH"]) - 1
SUM_WIDTH = PKG["TRACE_SUM_WIDTH"]
# A measure accepted in c has its first word at the port in c + 5, and the engine's causes reach
# the unit registered with the sample, so the test in T(0) sees the causes found before P(0) + 6
CAUSE_CUTOFF = TAP - 1
CAUSE_BITS = ("adc", "timeout", "state", "channel", "late", "halt", "exhausted")
RESP_OKAY, RESP_SLVERR = 0, 2
# A read or write offered in p samples or executes in p + 2, and a window read is decided in p + 3
SAMPLE = 2
DECIDE = 3
# Cycles a host access planned in cycle p may take to go out when the bus is shared
LOOSE_SPAN = 200

# Register fields, by the register map of Trace averaging
CTRL_ARM = (0, 1)
CTRL_TWO_BINS = (1, 1)
CTRL_QUBIT = (4, 4)
CTRL_SKIP = (8, 7)
CTRL_WINDOWS = (16, 15)
CTRL_RESET = 0x00011A00
STATUS_ARMED, STATUS_BUSY, STATUS_DONE = 0, 1, 2
COUNT_COUNT = (0, 15)
COUNT_LENGTH = (16, 11)
COUNT_INVALID = (31, 1)
INT_TRACE_DONE = 1 << 4
BIN_REGISTERS = ("TRACE_COUNT", "TRACE_TAINTED", "TRACE_SKIPPED", "TRACE_MISMATCH")
REGISTERS = ("TRACE_CTRL", "TRACE_STATUS", *BIN_REGISTERS, "TRACE_I", "TRACE_Q")


class TraceError(Exception):
    pass


def field_get(value, spec):
    shift, width = spec
    return (value >> shift) & ((1 << width) - 1)


def field_put(value, spec):
    shift, width = spec
    return (int(value) & ((1 << width) - 1)) << shift


def signed32(value):
    value &= (1 << SUM_WIDTH) - 1
    return value - (1 << SUM_WIDTH) if value >> (SUM_WIDTH - 1) else value


def cause_mask(names):
    if isinstance(names, int):
        return names
    return sum(1 << CAUSE_BITS.index(name) for name in names)


@dataclass(frozen=True)
class Settings:
    arm: int = 0
    two_bins: int = 0
    qubit: int = 0
    skip: int = 0
    windows: int = 0

    @staticmethod
    def unpack(value):
        return Settings(arm=field_get(value, CTRL_ARM), two_bins=field_get(value, CTRL_TWO_BINS),
                        qubit=field_get(value, CTRL_QUBIT), skip=field_get(value, CTRL_SKIP),
                        windows=field_get(value, CTRL_WINDOWS))

    def pack(self):
        return (field_put(self.arm, CTRL_ARM) | field_put(self.two_bins, CTRL_TWO_BINS)
                | field_put(self.qubit, CTRL_QUBIT) | field_put(self.skip, CTRL_SKIP)
                | field_put(self.windows, CTRL_WINDOWS))

    def bins(self):
        return (0, 1) if self.two_bins else (0,)


RESET_SETTINGS = Settings.unpack(CTRL_RESET)


def settings_word(spec):
    """TRACE_CTRL from a mapping of its fields, with the reset value for those left out."""
    unknown = set(spec) - {"arm", "two_bins", "qubit", "skip", "windows", "raw"}
    if unknown:
        raise TraceError(f"unknown TRACE_CTRL fields {sorted(unknown)}")
    if "raw" in spec:
        return int(spec["raw"]) & 0xFFFFFFFF
    value = Settings(arm=int(spec.get("arm", 0)), two_bins=int(spec.get("two_bins", 0)),
                     qubit=int(spec.get("qubit", 0)),
                     skip=cause_mask(spec.get("skip", RESET_SETTINGS.skip)),
                     windows=int(spec.get("windows", RESET_SETTINGS.windows)))
    return value.pack()


@dataclass
class Bin:
    count: int = 0
    length: int = 0
    invalid: int = 0
    tainted: int = 0
    skipped: int = 0
    mismatch: int = 0
    version: int = 0

    def frozen(self):
        return (self.count, self.length, self.invalid, self.tainted, self.skipped, self.mismatch,
                self.version)


@dataclass(frozen=True)
class Snapshot:
    cycle: int
    register: int
    busy: bool
    done: bool
    bins: tuple
    raised: bool

    @property
    def settings(self):
        return Settings.unpack(self.register)

    def key(self):
        return (self.register, self.busy, self.done, self.bins, self.raised)

    def idle(self):
        return (not self.settings.arm or self.done) and not self.busy


@dataclass
class Access:
    """A host access of the trace unit: `start` is the cycle it is offered in, or for a placed
    access the cycle the script plans it for, known once the script is laid out."""
    op: str
    name: str
    index: int
    element: int
    value: int | None
    mask: int
    resp: int | None
    start: int | None
    timed: bool
    planned: int | None = None
    seen_resp: int = 0
    seen_value: int = 0
    seen_mask: int = 0xFFFFFFFF
    deadline: int = 1 << 60

    def line(self):
        if self.op == "wr":
            return f"wr {self.name} {self.index} {self.element} {self.value & 0xFFFFFFFF:08x} {self.seen_resp}"
        return (f"rd {self.name} {self.index} {self.element} {self.seen_value & 0xFFFFFFFF:08x} "
                f"{self.seen_mask & 0xFFFFFFFF:08x} {self.seen_resp}")


class Line:
    """A script line of the trace unit, rendered once the replay has answered it. The script
    sets `planned` when it lays the line out, and its accesses take that cycle."""

    def __init__(self, render, accesses):
        self.render = render
        self.accesses = accesses
        self._planned = None

    @property
    def planned(self):
        return self._planned

    @planned.setter
    def planned(self, cycle):
        self._planned = cycle
        for a in self.accesses:
            a.planned = cycle

    def startswith(self, prefix):
        return False

    def __str__(self):
        return self.render()


@dataclass
class Captured:
    window: object
    bin: int
    first: int
    last: int
    stop: int | None
    samples: tuple = field(default=())


class TraceUnit:
    def __init__(self, model, case):
        self.model = model
        self.case = case
        self.count = model.count
        self.used = "averaging" in case
        self.host = self.used
        self.windows = []
        self.accesses = []
        self.history = []
        self.sums = [[(np.zeros(ENTRIES, dtype=np.int64), np.zeros(ENTRIES, dtype=np.int64))]
                     for _ in range(BINS)]
        self.captured = []
        self.outcomes = []
        self.refused_writes = 0
        self.refused_reads = 0
        self.done_edges = []
        self.final = None

    # Events of the control model

    def opened(self, window):
        if not window.capture:
            return
        self.used = True
        window.trace_flushed = False
        window.trace_stop = None
        window.trace_causes = None
        self.windows.append(window)
        engine = self.model.engines[window.qubit]
        cutoff = window.first + CAUSE_CUTOFF

        def take():
            window.trace_causes = engine.accumulated(cutoff)
        self.model.at(cutoff + 1, 20, take)

    def flush(self, qubit, cycle):
        """A halt or restart flush of the qubit's group in `cycle`. Samples at the tap after it
        are never added, and a window not yet tested is never tested."""
        for w in self.windows:
            if w.qubit != qubit or w.trace_flushed:
                continue
            first_tap = w.first + TAP
            if first_tap > cycle:
                w.trace_flushed = True
            elif cycle < w.last + TAP and w.trace_stop is None:
                w.trace_stop = cycle

    # Host accesses, registered before the run and answered by the replay

    def access(self, op, name, index, element, value, mask, resp, start, timed):
        if name not in REGISTERS and name != "REG_INT_STATUS":
            raise TraceError(f"no trace register {name}")
        if op == "wr" and name in ("TRACE_CTRL", "REG_INT_STATUS") and not timed:
            raise TraceError(f"a write of {name} changes the unit from its execute cycle, so it"
                             " must be timed")
        if name in BIN_REGISTERS + ("TRACE_I", "TRACE_Q") and not 0 <= index < BINS:
            raise TraceError(f"no trace bin {index}")
        if name in ("TRACE_I", "TRACE_Q") and not 0 <= element < ENTRIES:
            raise TraceError(f"no trace entry {element}")
        self.used = self.host = True
        record = Access(op=op, name=name, index=index, element=element, value=value, mask=mask,
                        resp=resp, start=start, timed=timed)
        self.accesses.append(record)
        return record

    # Replay

    def finish(self):
        if not self.used:
            return
        model = self.model
        for w in self.windows:
            if w.trace_causes is None and not w.trace_flushed:
                raise TraceError(f"qubit {w.qubit} window at {w.first}: causes never taken")
        # The script waits at each `at` line, so a placed access has gone out by the next one
        following = 1 << 60
        for line in reversed(getattr(model, "script").lines):
            if isinstance(line, str) and line.startswith("at "):
                following = int(line.split()[1])
            elif isinstance(line, Line):
                for a in line.accesses:
                    a.deadline = following
        for a in self.accesses:
            if not a.timed:
                if a.planned is None:
                    raise TraceError(f"{a.op} {a.name} was never laid out in the script")
                a.start = a.planned
        samples = self.window_samples()

        # Cycles in which anything can change, more are added as the replay finds them
        events = []
        writes = {}
        clears = {}
        for a in self.accesses:
            if a.op == "wr" and a.name == "TRACE_CTRL":
                if a.start + SAMPLE in writes:
                    raise TraceError(f"two TRACE_CTRL writes execute in {a.start + SAMPLE}")
                writes[a.start + SAMPLE] = a
                events.append(a.start + SAMPLE)
            elif a.op == "wr" and a.name == "REG_INT_STATUS":
                clears[a.start + SAMPLE] = a
                events.append(a.start + SAMPLE)
            elif a.op == "wr":
                # Writes of the read-only registers and of the trace window are ignored
                a.seen_resp = RESP_OKAY
        tests = {}
        for w in self.windows:
            if w.trace_flushed:
                continue
            tests.setdefault(w.first + TAP, []).append(w)
            events.append(w.first + TAP)
        origin = getattr(model, "origin", 0)
        events.append(origin)
        heapq.heapify(events)

        register = CTRL_RESET
        pending = None
        bins = [Bin() for _ in range(BINS)]
        active = []
        done = False
        raised = False
        raise_at = set()
        end_events = {}
        last = None
        while events:
            c = heapq.heappop(events)
            if c == last:
                continue
            last = c

            # Settings of this cycle, and a new run from an arm. The tap takes the qubit that was
            # selected in the cycle before
            tap_qubit = Settings.unpack(register).qubit
            shown = None
            if pending is not None and pending[0] == c:
                before = Settings.unpack(register)
                register = pending[1]
                pending = None
                if Settings.unpack(register).arm and not before.arm:
                    # The run's tests and DONE take the cleared bins at once, the host sees them
                    # cleared from the next cycle
                    shown = tuple(b.frozen() for b in bins)
                    heapq.heappush(events, c + 1)
                    for b in bins:
                        b.count = b.length = b.invalid = b.tainted = b.skipped = b.mismatch = 0
            cfg = Settings.unpack(register)

            # Status of this cycle
            active = [a for a in active if a.end >= c]
            busy = any(a.begin <= c <= a.end for a in active)
            was_done = done
            done = bool(cfg.arm) and all(bins[b].count == cfg.windows for b in cfg.bins()) \
                and not busy
            if done and not was_done:
                self.done_edges.append(c)
                raise_at.add(c + 2)
                heapq.heappush(events, c + 2)
            if c in raise_at:
                raised = True
            self.snapshot(c, register, busy, done, bins, raised, shown)

            # Host writes executed in this cycle
            if c in writes:
                access = writes[c]
                new = Settings.unpack(access.value)
                disarm = cfg.arm and not new.arm
                if disarm:
                    refused = busy
                    new = Settings(0, cfg.two_bins, cfg.qubit, cfg.skip, cfg.windows)
                else:
                    refused = busy or cfg.arm or not 1 <= new.windows <= MAX_WINDOWS \
                        or new.qubit >= self.count
                access.seen_resp = RESP_SLVERR if refused else RESP_OKAY
                access.disarm = disarm
                if refused:
                    self.refused_writes += 1
                else:
                    pending = (c + 1, new.pack())
                    heapq.heappush(events, c + 1)
            if c in clears:
                # A TRACE_DONE event acting in the execute cycle of its W1C sets the bit again
                # from the next cycle, so it stays set
                access = clears[c]
                access.seen_resp = RESP_OKAY
                if access.value & INT_TRACE_DONE:
                    end_events.setdefault(c, []).append(("lower", None))

            # Windows tested in this cycle, with the settings of this cycle
            for w in tests.get(c, []):
                outcome = "unseen" if w.qubit != tap_qubit else self.test(w, cfg, bins)
                self.outcomes.append((w, c, outcome))
                if outcome != "captured":
                    continue
                bin_ = bins[w.trace_bin]
                stop = w.trace_stop
                last_tap = w.last + TAP if stop is None else stop
                end = last_tap + ADD_DEPTH
                active.append(Span(begin=c + 1, end=end))
                heapq.heappush(events, end + 1)
                if stop is not None:
                    end_events.setdefault(stop, []).append(("invalid", w.trace_bin))
                    heapq.heappush(events, stop)
                elif w.adc_fault:
                    end_events.setdefault(last_tap, []).append(("tainted", w.trace_bin))
                    heapq.heappush(events, last_tap)
                self.add(w, bin_, samples[id(w)], stop, c)

            # Events at the end of this cycle
            changed = bool(tests.get(c)) or c in writes or c in clears or c in raise_at \
                or c in end_events
            for kind, target in end_events.pop(c, []):
                if kind == "invalid":
                    bins[target].invalid = 1
                elif kind == "tainted":
                    bins[target].tainted = min(bins[target].tainted + 1, EVENT_MAX)
                elif kind == "lower":
                    raised = False
            if changed:
                heapq.heappush(events, c + 1)
        self.final = self.history[-1]
        self.answer()

    def test(self, w, cfg, bins):
        """Outcome of a window at its first sample, in the order of Tap and capture test."""
        if (w.qubit != cfg.qubit or not cfg.arm or w.trace_bin not in cfg.bins()
                or bins[w.trace_bin].count >= cfg.windows):
            return "ignored"
        bin_ = bins[w.trace_bin]
        if w.trace_causes & cfg.skip:
            bin_.skipped = min(bin_.skipped + 1, EVENT_MAX)
            return "skipped"
        if bin_.count and bin_.length != w.length:
            bin_.mismatch = min(bin_.mismatch + 1, EVENT_MAX)
            return "mismatch"
        bin_.count += 1
        bin_.length = w.length
        return "captured"

    def add(self, w, bin_, samples, stop, tested):
        """Sums of the bin after the window, kept by version for the reads."""
        i18, q18 = samples
        added = len(i18) if stop is None else stop - (w.first + TAP) + 1
        old_i, old_q = self.sums[w.trace_bin][-1]
        if bin_.count == 1:
            new_i = np.zeros(ENTRIES, dtype=np.int64)
            new_q = np.zeros(ENTRIES, dtype=np.int64)
        else:
            new_i, new_q = old_i.copy(), old_q.copy()
        new_i[:added] += i18[:added]
        new_q[:added] += q18[:added]
        self.sums[w.trace_bin].append((new_i, new_q))
        bin_.version = len(self.sums[w.trace_bin]) - 1
        self.captured.append(Captured(window=w, bin=w.trace_bin, first=tested,
                                      last=w.last + TAP, stop=stop))

    def window_samples(self):
        """Decimated samples I18 and Q18 of every flagged window, from the converter words."""
        model = self.model
        aligned = {}
        found = {}
        for w in self.windows:
            feedline = model.qubits[w.qubit].feedline
            if feedline not in aligned:
                trace = model.traces[feedline]
                aligned[feedline] = sig.align(trace.raw, model.rotation[feedline], trace.valid,
                                              trace.overrange)
            words, fault = aligned[feedline]
            i18, q18, _ = sig.window_samples(words, fault, w.first, w.length, w.setup.freq,
                                             w.setup.phase)
            found[id(w)] = (np.asarray(i18, dtype=np.int64), np.asarray(q18, dtype=np.int64))
        return found

    def snapshot(self, cycle, register, busy, done, bins, raised, shown=None):
        shot = Snapshot(cycle=cycle, register=register, busy=busy, done=done,
                        bins=shown or tuple(b.frozen() for b in bins), raised=raised)
        if self.history and self.history[-1].key() == shot.key():
            return
        if self.history and self.history[-1].cycle == cycle:
            self.history[-1] = shot
        else:
            self.history.append(shot)

    def at(self, cycle):
        position = bisect_right([s.cycle for s in self.history], cycle) - 1
        if position < 0:
            return Snapshot(cycle=cycle, register=CTRL_RESET, busy=False, done=False,
                            bins=tuple(Bin().frozen() for _ in range(BINS)), raised=False)
        return self.history[position]

    # Answers

    def answer(self):
        cycles = [s.cycle for s in self.history]
        # A window read whose cycle 1 meets the execute cycle of a window write waits a cycle
        window_writes = {a.start + SAMPLE for a in self.accesses
                         if a.op == "wr" and a.timed and a.name in ("TRACE_I", "TRACE_Q")}
        for a in self.accesses:
            if a.op == "wr":
                if a.resp is not None and a.resp != a.seen_resp:
                    raise TraceError(f"wr {a.name} {a.index} {a.element} at {a.start}: the case"
                                     f" expects response {a.resp}, the unit gives {a.seen_resp}")
                continue
            point = a.start + SAMPLE
            if a.name in ("TRACE_I", "TRACE_Q"):
                point = a.start + DECIDE
                if a.timed and a.start + 1 in window_writes:
                    point += 1
            if not a.timed:
                self.steady(a, point, cycles)
            value, mask, resp = self.read(a, self.at(point))
            if a.resp is not None and a.resp != resp:
                raise TraceError(f"rd {a.name} {a.index} {a.element} at {a.start}: the case expects"
                                 f" response {a.resp}, the unit gives {resp}")
            if a.value is not None and (a.value ^ value) & mask & a.mask:
                raise TraceError(f"rd {a.name} {a.index} {a.element} at {a.start}: the case expects"
                                 f" {a.value:#x}, the unit gives {value:#x}")
            a.seen_value, a.seen_mask, a.seen_resp = value, mask & a.mask, resp
            if resp != RESP_OKAY:
                self.refused_reads += 1

    def steady(self, access, point, cycles):
        """A placed access may go out anywhere in its span, so nothing may change there."""
        low = bisect_right(cycles, point)
        high = bisect_right(cycles, min(point + LOOSE_SPAN, access.deadline))
        if high > low:
            raise TraceError(f"{access.op} {access.name} planned for {access.start}: the unit changes"
                             f" in {cycles[low]}, so the access must be timed")

    def read(self, access, shot):
        """Value, mask of the defined bits and response of a read against the unit in `shot`."""
        name = access.name
        if name == "TRACE_CTRL":
            return shot.register, 0xFFFFFFFF, RESP_OKAY
        if name == "TRACE_STATUS":
            value = (shot.settings.arm << STATUS_ARMED) | (int(shot.busy) << STATUS_BUSY) \
                | (int(shot.done) << STATUS_DONE)
            return value, 0xFFFFFFFF, RESP_OKAY
        if name == "REG_INT_STATUS":
            return INT_TRACE_DONE if shot.raised else 0, INT_TRACE_DONE, RESP_OKAY
        count, length, invalid, tainted, skipped, mismatch, version = shot.bins[access.index]
        if name == "TRACE_COUNT":
            value = field_put(count, COUNT_COUNT) | field_put(length, COUNT_LENGTH) \
                | field_put(invalid, COUNT_INVALID)
            return value, 0xFFFFFFFF, RESP_OKAY
        if name in BIN_REGISTERS:
            return {"TRACE_TAINTED": tainted, "TRACE_SKIPPED": skipped,
                    "TRACE_MISMATCH": mismatch}[name], 0xFFFFFFFF, RESP_OKAY
        if not shot.idle():
            return 0, 0xFFFFFFFF, RESP_SLVERR
        if invalid:
            # A flush left the bin's entries with unequal numbers of windows, so they are refused
            return 0, 0xFFFFFFFF, RESP_SLVERR
        if access.element >= length:
            return 0, 0xFFFFFFFF, RESP_OKAY
        sums = self.sums[access.index][version][0 if name == "TRACE_I" else 1]
        return signed32(int(sums[access.element])) & 0xFFFFFFFF, 0xFFFFFFFF, RESP_OKAY

    def summary(self):
        kinds = {}
        for _, _, outcome in self.outcomes:
            kinds[outcome] = kinds.get(outcome, 0) + 1
        final = self.final
        bins = ", ".join(f"bin {b}: count {s[0]} length {s[1]} invalid {s[2]} tainted {s[3]}"
                         f" skipped {s[4]} mismatch {s[5]}" for b, s in enumerate(final.bins))
        return (f"trace: {len(self.windows)} flagged windows ("
                + ", ".join(f"{v} {k}" for k, v in sorted(kinds.items())) + f"), {bins},"
                f" {len(self.done_edges)} done edges, {self.refused_writes} writes and"
                f" {self.refused_reads} reads refused")


@dataclass
class Span:
    begin: int
    end: int


# Case handling

def host_action(model, strobe_cycles, shot, offset, op, args, exact, place, deferred):
    """Trace accesses of a case's host list. Returns False for any other action."""
    timed = op.endswith("@")
    name = op.rstrip("@")
    unit = model.trace
    cycle = strobe_cycles[int(shot)] + int(offset)

    def put(accesses, render=None):
        line = Line(render or (lambda: "\n".join(a.line() for a in accesses)), accesses)
        if timed:
            if len(accesses) != 1:
                raise TraceError(f"{op} at {cycle}: a timed line holds one access")
            exact(cycle, line)
        else:
            place(shot, offset, [line])
        return line

    def auto(value):
        return None if value == "auto" else int(value)

    if name == "trace_ctrl":
        value = settings_word(args[0])
        resp = auto(args[1]) if len(args) > 1 else None
        put([unit.access("wr", "TRACE_CTRL", 0, 0, value, 0, resp, cycle, timed)])
        return True
    if name in ("wr", "rd") and args and args[0] in REGISTERS:
        register, index, element, value = args[:4]
        if name == "wr":
            put([unit.access("wr", register, int(index), int(element), int(value), 0,
                             auto(args[4]), cycle, timed)])
        else:
            put([unit.access("rd", register, int(index), int(element), auto(value), int(args[4]),
                             auto(args[5]), cycle, timed)])
        return True
    if name == "trace_int":
        # INT_STATUS bit 4 as the unit's DONE edges and the W1C writes leave it
        put([unit.access("rd", "REG_INT_STATUS", 0, 0, None, 0xFFFFFFFF, None, cycle, timed)])
        return True
    if name == "trace_int_clear":
        put([unit.access("wr", "REG_INT_STATUS", 0, 0, INT_TRACE_DONE, 0, None, cycle, timed)])
        return True
    if name == "trace_status":
        accesses = [unit.access("rd", register, 0, 0, None, 0xFFFFFFFF, None, cycle, False)
                    for register in ("TRACE_STATUS", "TRACE_CTRL")]
        accesses += [unit.access("rd", register, b, 0, None, 0xFFFFFFFF, None, cycle, False)
                     for b in range(BINS) for register in BIN_REGISTERS]
        if timed:
            raise TraceError("trace_status is a group of reads and cannot be timed")
        place_each(place, shot, offset, accesses)
        return True
    if name == "trace_dump":
        # [bins, first entry, entries], the I and Q sums of each entry
        bins = args[0] if isinstance(args[0], list) else [args[0]]
        first, entries = int(args[1]), int(args[2])
        if timed:
            raise TraceError("trace_dump is a group of reads and cannot be timed")
        accesses = [unit.access("rd", register, int(b), n, None, 0xFFFFFFFF, None, cycle, False)
                    for b in bins for n in range(first, first + entries)
                    for register in ("TRACE_I", "TRACE_Q")]
        place_each(place, shot, offset, accesses)
        return True
    if name == "trace_race":
        # [write, bin, entry, read, [aw, w, ar]]: a write and a read at once. The write is
        # TRACE_CTRL from a mapping of its fields, or a window word as [I or Q, bin, entry, value].
        # The read is a window word (I or Q) or another trace register by name
        if not timed:
            raise TraceError("trace_race needs its cycle, so it is timed")
        if isinstance(args[0], list):
            written, written_bin, written_entry, value = args[0]
            written = "TRACE_Q" if str(written).upper() == "Q" else "TRACE_I"
            written_bin, written_entry, value = int(written_bin), int(written_entry), int(value)
        else:
            written, written_bin, written_entry = "TRACE_CTRL", 0, 0
            value = settings_word(args[0])
        register = {"I": "TRACE_I", "Q": "TRACE_Q"}.get(str(args[3]).upper(), str(args[3]))
        if register not in REGISTERS:
            raise TraceError(f"trace_race reads {register}, which is no trace register")
        index, element = int(args[1]), int(args[2])
        if register in ("TRACE_CTRL", "TRACE_STATUS"):
            index = element = 0
        elif register in BIN_REGISTERS:
            element = 0
        aw, w, ar = (int(v) for v in args[4])
        write = unit.access("wr", written, written_bin, written_entry, value, 0, None,
                            cycle + max(aw, w), True)
        read = unit.access("rd", register, index, element, None, 0xFFFFFFFF, None, cycle + ar,
                           True)

        def render():
            return (f"race {written} {written_bin} {written_entry} {value & 0xFFFFFFFF:08x} "
                    f"{write.seen_resp} {register} {read.index} "
                    f"{read.element} {read.seen_value & 0xFFFFFFFF:08x} {read.seen_mask:08x} "
                    f"{read.seen_resp} {aw} {w} {ar}")
        line = Line(render, [write, read])
        exact(cycle, line)
        return True
    return False


def place_each(place, shot, offset, accesses):
    lines = []
    for a in accesses:
        line = Line(lambda a=a: a.line(), [a])
        lines.append(line)
    place(shot, offset, lines)


def expectations(case, model):
    """What a case says the trace unit shows at the end of its run."""
    unit = model.trace
    problems = []
    if not unit.used:
        return problems
    final = unit.final
    for want in case.get("expect_trace", []):
        if "bin" in want:
            b = int(want["bin"])
            count, length, invalid, tainted, skipped, mismatch, _ = final.bins[b]
            seen = {"count": count, "length": length, "invalid": invalid, "tainted": tainted,
                    "skipped": skipped, "mismatch": mismatch}
            for name, value in seen.items():
                if name in want and int(want[name]) != value:
                    problems.append(f"trace bin {b}: {name} {value}, the case says {want[name]}")
            continue
        seen = {"done": int(final.done), "done_edges": len(unit.done_edges),
                "refused_writes": unit.refused_writes, "refused_reads": unit.refused_reads,
                "captured": sum(1 for _, _, o in unit.outcomes if o == "captured"),
                "ignored": sum(1 for _, _, o in unit.outcomes if o in ("ignored", "unseen"))}
        for name, value in seen.items():
            if name in want and int(want[name]) != value:
                problems.append(f"trace: {name} {value}, the case says {want[name]}")
    return problems


def final_reads(model, script):
    """Settings, status, counts and every defined entry once the run is over. Returns the number
    of reads, for the testbench's cycle limit."""
    unit = model.trace
    if not unit.host:
        return 0
    final = unit.final
    reads = 0

    def read(access_name, index=0, element=0):
        nonlocal reads
        access = Access(op="rd", name=access_name, index=index, element=element, value=None,
                        mask=0xFFFFFFFF, resp=None, start=None, timed=False)
        value, mask, resp = unit.read(access, final)
        script.read(access_name, value, mask, index, element, resp)
        reads += 1

    read("TRACE_CTRL")
    read("TRACE_STATUS")
    read("REG_INT_STATUS")
    for b in range(BINS):
        for register in BIN_REGISTERS:
            read(register, b)
    for b in range(BINS):
        length = final.bins[b][1]
        for n in range(min(max(length + 1, 1), ENTRIES)):
            read("TRACE_I", b, n)
            read("TRACE_Q", b, n)
    return reads


def early_accesses(case, script):
    """Accesses offered from the first cycle out of a reset: every trace register is back at its
    reset value and the empty bins read 0."""
    if "averaging" not in case:
        return
    script.read("TRACE_CTRL", CTRL_RESET)
    script.read("TRACE_STATUS", 0)
    for b in range(BINS):
        script.read("TRACE_COUNT", 0, index=b)
    script.read("TRACE_I", 0, index=0, element=0)
    script.read("TRACE_Q", 0, index=1, element=0)


def same_as(case, case_path, out, generate):
    """A case that names another with `same_as` differs from it in its trace capture only, so
    both must expect the same records, triggers, converter words and decoder beats."""
    other = (case.get("averaging") or {}).get("same_as")
    if not other:
        return
    other_out = out.parent / f"{out.name}.same_as"
    generate(pathlib.Path(case_path).parent / f"{other}.yaml", other_out)
    names = ["records.txt", "drive.txt", "readout.txt", "outcomes.txt", "stim.mem", "decoder.txt",
             "dec_ready.mem"]
    names += sorted(path.name for path in out.glob("adc*.mem"))
    for name in names:
        if (out / name).read_bytes() != (other_out / name).read_bytes():
            raise TraceError(f"{name} differs from that of {other}")
    shutil.rmtree(other_out)
