#!/usr/bin/env python3
"""Centroid tracking of one qubit, bit and cycle exact, for the transaction-level model."""

from __future__ import annotations

import bisect
import heapq
import pathlib
import re
import sys
from dataclasses import dataclass, field

ROOT = pathlib.Path(__file__).resolve().parents[2]
PACKAGE_PATH = ROOT / "rtl" / "pkg" / "aq_pkg.sv"


def package_constants(path=PACKAGE_PATH):
    text = path.read_text()
    constants = {}
    for match in re.finditer(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        expression = match.group(2)
        if "$" in expression:
            continue
        # One conditional operator, as SHELVE_LEAD_MIN has
        if "?" in expression:
            condition, rest = expression.split("?", 1)
            chosen, other = rest.split(":", 1)
            expression = f"({chosen}) if ({condition}) else ({other})"
        constants[match.group(1)] = eval(expression.replace("/", "//"), {}, constants)
    return constants


PKG = package_constants()
CLASSES = PKG["NUM_CENTROIDS"]
BOUNDARIES = PKG["NUM_BOUNDARIES"]
PERIOD = PKG["TRACK_PERIOD"]
SLOT = PKG["TRACK_SLOT"]
SET_LATENCY = PKG["TRACK_SET_LATENCY"]
UPDATE_DEPTH = PKG["TRACK_UPDATE_DEPTH"]
APPLY_DELAY = PKG["TRACK_APPLY_DELAY"]
SNAP_DELAY = PKG["TRACK_SNAP_DELAY"]
GEN_MASK = (1 << PKG["TRACK_GEN_WIDTH"]) - 1
EPOCH_MASK = (1 << PKG["TRACK_EPOCH_WIDTH"]) - 1
IQ_BITS = PKG["IQ_WIDTH"]
COEF_BITS = PKG["COEF_WIDTH"]
COEF_MIN = -(1 << (COEF_BITS - 1))
COEF_MAX = (1 << (COEF_BITS - 1)) - 1
MIN_WINDOW = PKG["MIN_WINDOW"]

# Boundary k compares classes u and v, a vote of 1 means nearer to v
PAIRS = ((0, 1), (1, 2), (0, 2))
ALARM_KINDS = ("drift_i", "drift_q", "saturated")

# Vote table indexed by v0 + 2 v1 + 4 v2, with 3 for ambiguous
DECISION = (0, 1, 0, 3, 3, 1, 2, 2)


class TrackError(Exception):
    pass


# Arithmetic of the specification

def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def update(centroid, result, shift):
    """New centroid after one result with gain shift k, rounding d / 2^k half up."""
    difference = result - centroid
    delta = difference if shift == 0 else (difference + (1 << (shift - 1))) >> shift
    moved = centroid + delta
    if not fits(moved, IQ_BITS):
        raise TrackError(f"centroid {moved} left 32 bits")
    return moved


def boundary(u, v, margin, threshold_shift):
    """(a, b, C) of the boundary between centroids u and v, C before any saturation check."""
    span_i = v[0] - u[0]
    span_q = v[1] - u[1]
    p = 0
    while not (fits(span_i >> p, COEF_BITS) and fits(span_q >> p, COEF_BITS)):
        p += 1
    a = span_i >> p
    b = span_q >> p
    product = a * (u[0] + v[0]) + b * (u[1] + v[1])
    rounded = (product + (1 << threshold_shift)) >> (threshold_shift + 1)
    return a, b, rounded + margin


def boundary_set(centroids, margins, threshold_shift):
    """The nine coefficients ((a0..a2), (b0..b2), (c0..c2)) and whether a c saturates."""
    rows = [boundary(centroids[u], centroids[v], margins[k], threshold_shift)
            for k, (u, v) in enumerate(PAIRS)]
    saturated = any(not COEF_MIN <= c <= COEF_MAX for _, _, c in rows)
    return tuple(tuple(row[n] for row in rows) for n in range(3)), saturated


def drift(centroids, references, limit_i, limit_q):
    """(drift in I, drift in Q) of a set of centroids against the references."""
    drift_i = any(abs(c[0] - r[0]) > limit_i for c, r in zip(centroids, references))
    drift_q = any(abs(c[1] - r[1]) > limit_q for c, r in zip(centroids, references))
    return drift_i, drift_q


def votes(i, q, coefficients, threshold_shift):
    a, b, c = coefficients
    return tuple(a[k] * i + b[k] * q >= c[k] << threshold_shift for k in range(BOUNDARIES))


def decide(i, q, coefficients, threshold_shift):
    v0, v1, v2 = votes(i, q, coefficients, threshold_shift)
    return DECISION[int(v0) + 2 * int(v1) + 4 * int(v2)]


# Settings and state

@dataclass(frozen=True)
class TrackSettings:
    enable: bool = False
    shift: int = 0
    length: int = 0
    limit_i: int = 0
    limit_q: int = 0
    margins: tuple = (0, 0, 0)
    references: tuple = ((0, 0), (0, 0), (0, 0))

    def check(self):
        if not 0 <= self.shift < (1 << PKG["TRACK_SHIFT_WIDTH"]):
            raise TrackError(f"gain shift {self.shift} out of range")
        if not 0 <= self.length < (1 << PKG["WINDOW_LEN_WIDTH"]):
            raise TrackError(f"tracking length {self.length} out of range")
        for limit in (self.limit_i, self.limit_q):
            if not 0 <= limit < (1 << IQ_BITS):
                raise TrackError(f"drift limit {limit} out of range")
        if len(self.margins) != BOUNDARIES or not all(fits(m, COEF_BITS) for m in self.margins):
            raise TrackError(f"margins {self.margins} out of range")
        if len(self.references) != CLASSES or not all(
                fits(v, IQ_BITS) for ref in self.references for v in ref):
            raise TrackError(f"references {self.references} out of range")


@dataclass(frozen=True)
class ActiveSet:
    """What a copy of the shadows puts in force for the tracker and the discriminator."""
    track: TrackSettings
    coefficients: tuple
    threshold_shift: int


@dataclass
class Status:
    running: bool = False
    alarm: bool = False
    kinds: tuple = (False, False, False)
    epoch: int = 0
    generation: int = 0


@dataclass
class Snapshot:
    cycle: int
    now: int
    centroids: tuple
    coefficients: tuple
    status: Status


@dataclass
class Result:
    """One result of the qubit, taken by the tracker in `taken`. The tracker fills in the
    decision and the coefficients it was made with."""
    taken: int
    i: int
    q: int
    length: int
    adc_fault: bool
    owner: object = None
    state: int = -1
    coefficients: tuple = ()
    threshold_shift: int = 0
    moved: bool = False


@dataclass
class TrackedSet:
    read: int
    generation: int
    centroids: tuple
    coefficients: tuple
    kinds: tuple
    kept: bool = False
    outcome: str = ""
    applied: int | None = None

    @property
    def alarm(self):
        return any(self.kinds)


class History:
    """A value that changes at given cycles, asked for in any cycle afterwards."""

    def __init__(self, value):
        self.cycles = [-(1 << 62)]
        self.values = [value]

    def set(self, cycle, value):
        if cycle < self.cycles[-1]:
            raise TrackError(f"history set back from {self.cycles[-1]} to {cycle}")
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def last(self):
        return self.values[-1]


# Order of the events of one cycle
ON_RELOAD, ON_ACTIVATE, ON_SHOWN, ON_APPLIED, ON_COMPLETE, ON_APPLY, ON_RESULT, ON_SLOT, ON_SNAP = range(9)


class Tracker:
    """Tracking of one qubit from reset, given its copies, results, shot starts and snapshots.

    Copies are given by their reload cycle G, results by the cycle the tracker takes them, shot
    starts by the cycle the lane takes its strobe and snapshots by the execute cycle of the
    TRACK_SNAP write. `now_offset` is the cycle in which NOW reads 0."""

    def __init__(self, qubit, reset_set, now_offset=0):
        self.qubit = qubit
        self.now_offset = now_offset
        self.reset_set = reset_set
        self.reloads = []
        self.results = []
        self.shot_starts = []
        self.snap_requests = []
        self.sets = []
        self.snapshots = []
        self.alarms = []
        self.done = False

    def reload(self, cycle, active):
        self.reloads.append((cycle, active))

    def result(self, result):
        self.results.append(result)

    def shot_start(self, cycle):
        self.shot_starts.append(cycle)

    def snap(self, execute):
        self.snap_requests.append(execute)

    def slot_phase(self):
        return (self.qubit * SLOT + self.now_offset) % PERIOD

    # Run

    def run(self, horizon):
        events = []
        serial = 0

        def push(cycle, order, payload=None):
            nonlocal serial
            serial += 1
            heapq.heappush(events, (cycle, order, serial, payload))

        reload_cycles = sorted(cycle for cycle, _ in self.reloads)
        if len(set(reload_cycles)) != len(reload_cycles):
            raise TrackError(f"qubit {self.qubit}: two copies in one cycle")
        for cycle, active in self.reloads:
            active.track.check()
            push(cycle, ON_ACTIVATE, active)
            push(cycle + 1, ON_RELOAD, active)
        for result in self.results:
            push(result.taken, ON_RESULT, result)
        for start in self.shot_starts:
            push(start + APPLY_DELAY, ON_APPLY)
        for execute in self.snap_requests:
            push(execute + SNAP_DELAY, ON_SNAP)
        first = min(reload_cycles, default=horizon)
        slot = first + (self.slot_phase() - first) % PERIOD
        while slot < horizon:
            push(slot, ON_SLOT)
            slot += PERIOD

        active = self.reset_set
        reference = tuple(tuple(r) for r in active.track.references)
        self.centroid = [History(tuple(reference[j])) for j in range(CLASSES)]
        self.coefficients = History(active.coefficients)
        self.epoch = History(0)
        self.generation = History(0)
        self.active = History(active)
        self.alarm = History(None)
        self.running = History(False)
        pending_set = None
        pending_alarm = None
        showing = [None] * CLASSES
        reload_set = set(reload_cycles)

        def running_now(cycle):
            return (self.active.at(cycle).track.enable and pending_alarm is None
                    and self.alarm.at(cycle) is None)

        while events:
            cycle, order, _, payload = heapq.heappop(events)
            if order == ON_ACTIVATE:
                self.active.set(cycle, payload)
            elif order == ON_RELOAD:
                references = payload.track.references
                for j in range(CLASSES):
                    self.centroid[j].set(cycle, tuple(references[j]))
                showing = [None] * CLASSES
                self.coefficients.set(cycle, payload.coefficients)
                self.generation.set(cycle, (self.generation.last() + 1) & GEN_MASK)
                for dropped in (pending_set, pending_alarm):
                    if dropped is not None and dropped.outcome.startswith("pending"):
                        dropped.outcome = "dropped by copy"
                pending_set = None
                pending_alarm = None
                self.alarm.set(cycle, None)
            elif order == ON_SHOWN:
                generation, j, value = payload
                if generation == self.generation.at(cycle) and showing[j] == (cycle, value):
                    self.centroid[j].set(cycle, value)
                    showing[j] = None
            elif order == ON_APPLIED:
                kind, tracked = payload
                if kind == "alarm":
                    self.alarm.set(cycle, tracked.kinds)
                    self.alarms.append((cycle, tracked))
                    pending_alarm = None
                else:
                    self.coefficients.set(cycle, tracked.coefficients)
                    self.epoch.set(cycle, (self.epoch.last() + 1) & EPOCH_MASK)
            elif order == ON_COMPLETE:
                tracked = payload
                # Kept only if no reload fell in the read cycle up to the completion
                tracked.kept = tracked.generation == self.generation.at(cycle)
                if not tracked.kept:
                    tracked.outcome = "dropped"
                elif tracked.alarm:
                    tracked.outcome = "pending alarm"
                    if pending_set is not None:
                        pending_set.outcome = "replaced"
                    pending_set = None
                    pending_alarm = tracked
                else:
                    tracked.outcome = "pending"
                    if pending_set is not None:
                        pending_set.outcome = "replaced"
                    pending_set = tracked
            elif order == ON_APPLY:
                # A pending alarm still stops the tracking in the apply cycle and goes in the next,
                # with the reload's or as the active alarm
                if cycle in reload_set:
                    for dropped in (pending_set, pending_alarm):
                        if dropped is not None:
                            dropped.outcome = "host wins"
                    pending_set = None
                elif pending_alarm is not None:
                    pending_alarm.outcome = "alarm applied"
                    pending_alarm.applied = cycle + 1
                    if pending_set is not None:
                        pending_set.outcome = "dropped by alarm"
                    push(cycle + 1, ON_APPLIED, ("alarm", pending_alarm))
                    pending_set = None
                elif pending_set is not None:
                    pending_set.outcome = "applied"
                    pending_set.applied = cycle + 1
                    push(cycle + 1, ON_APPLIED, ("set", pending_set))
                    pending_set = None
            elif order == ON_RESULT:
                result = payload
                decided = self.active.at(cycle)
                settings = decided.track
                result.coefficients = self.coefficients.at(cycle)
                result.threshold_shift = decided.threshold_shift
                result.state = decide(result.i, result.q, result.coefficients,
                                      decided.threshold_shift)
                j = result.state
                if (running_now(cycle) and result.length == settings.length and j < CLASSES
                        and not result.adc_fault):
                    if showing[j] is not None:
                        raise TrackError(f"qubit {self.qubit}: results in {showing[j][0] - UPDATE_DEPTH}"
                                         f" and {cycle} closer than the update depth")
                    current = self.centroid[j].at(cycle)
                    value = (update(current[0], result.i, settings.shift),
                             update(current[1], result.q, settings.shift))
                    shown = cycle + UPDATE_DEPTH
                    showing[j] = (shown, value)
                    result.moved = True
                    push(shown, ON_SHOWN, (self.generation.at(cycle), j, value))
            elif order == ON_SLOT:
                if running_now(cycle):
                    settings = self.active.at(cycle)
                    centroids = tuple(self.centroid[j].at(cycle) for j in range(CLASSES))
                    coefficients, saturated = boundary_set(centroids, settings.track.margins,
                                                           settings.threshold_shift)
                    drift_i, drift_q = drift(centroids, settings.track.references,
                                             settings.track.limit_i, settings.track.limit_q)
                    tracked = TrackedSet(read=cycle, generation=self.generation.at(cycle),
                                         centroids=centroids, coefficients=coefficients,
                                         kinds=(drift_i, drift_q, saturated))
                    self.sets.append(tracked)
                    push(cycle + SET_LATENCY + 1, ON_COMPLETE, tracked)
            elif order == ON_SNAP:
                self.snapshots.append(Snapshot(
                    cycle=cycle, now=(cycle - self.now_offset) & 0xFFFFFFFF,
                    centroids=tuple(self.centroid[j].at(cycle) for j in range(CLASSES)),
                    coefficients=self.coefficients.at(cycle), status=None))
            self.running.set(cycle, running_now(cycle))

        for snapshot in self.snapshots:
            snapshot.status = self.status(snapshot.cycle)
        self.done = True

    # Questions after the run

    def status(self, cycle):
        kinds = self.alarm.at(cycle)
        return Status(running=self.running.at(cycle), alarm=kinds is not None,
                      kinds=kinds or (False, False, False), epoch=self.epoch.at(cycle),
                      generation=self.generation.at(cycle))

    def centroids_at(self, cycle):
        return tuple(self.centroid[j].at(cycle) for j in range(CLASSES))

    def alarm_at(self, cycle):
        return self.alarm.at(cycle) is not None

    def epoch_at(self, cycle):
        return self.epoch.at(cycle)

    def stable(self, first, last):
        """Whether the status reads the same in every cycle from first to last."""
        value = self.status(first)
        for history in (self.running, self.alarm, self.epoch, self.generation):
            index = bisect.bisect_right(history.cycles, first)
            if index < len(history.cycles) and history.cycles[index] <= last:
                return False
        return value == self.status(last)


# Worked examples of the specification

def self_check():
    assert update(100, 103, 1) == 102
    assert update(100, 97, 1) == 99
    assert update(100, 97, 0) == 97
    assert update(0, -(1 << 31), 15) == -(1 << 16)
    assert update(-(1 << 31), (1 << 31) - 1, 0) == (1 << 31) - 1
    assert update(5, 6, 15) == 5 and update(5, 5 + (1 << 14), 15) == 6

    ground, excited = (1000, 0), (3000, 0)
    assert boundary(ground, excited, 0, 0) == (2000, 0, 4_000_000)
    assert boundary(ground, excited, 0, 8) == (2000, 0, 15_625)
    # With s = 8 the vote 2000 I >= 15,625 x 256 holds from I = 2000 on
    coefficients = ((2000, 0, 0), (0, 0, 0), (15_625, 0, 0))
    assert votes(2000, 0, coefficients, 8)[0] and not votes(1999, 0, coefficients, 8)[0]
    _, saturated = boundary_set((ground, excited, (0, 3000)), (0, 0, 0), 0)
    assert saturated

    # p shifts both differences until they fit, rounding toward minus infinity
    assert boundary((0, 0), (40000, -70000), 0, 31)[:2] == (40000 >> 2, -70000 >> 2)
    assert boundary((0, 0), (32767, -32768), 0, 31)[:2] == (32767, -32768)
    assert boundary((0, 0), (32768, 0), 0, 31)[:2] == (16384, 0)

    # Halves round up: P = 3 with s = 0 gives R = 2, P = -3 gives R = -1
    assert boundary((0, 0), (3, 0), 0, 0) == (3, 0, 5)
    assert boundary((-2, 0), (-1, 0), 0, 0) == (1, 0, -1)

    assert drift(((10, 0), (0, 0), (0, 0)), ((0, 0),) * 3, 9, 0) == (True, False)
    assert drift(((10, -7), (0, 0), (0, 0)), ((0, 0),) * 3, 10, 7) == (False, False)
    assert drift(((0, 0), (0, (1 << 31) - 1), (0, 0)), ((0, 0), (0, -(1 << 31)), (0, 0)),
                 0, 0xFFFFFFFE) == (False, True)

    # Timeline: copy with G = 99, results and a set that is applied at a shot start
    references = ((1000, 0), (3000, 0), (2000, 2000))
    track = TrackSettings(enable=True, shift=1, length=16, limit_i=1 << 20, limit_q=1 << 20,
                          references=references)
    host = boundary_set(references, (0, 0, 0), 8)[0]
    tracker = Tracker(0, ActiveSet(TrackSettings(), ((0,) * 3,) * 3, 0), now_offset=0)
    tracker.reload(99, ActiveSet(track, host, 8))
    first = Result(taken=200, i=1003, q=1, length=16, adc_fault=False)
    other = Result(taken=204, i=1100, q=0, length=8, adc_fault=False)
    tracker.result(first)
    tracker.result(other)
    tracker.shot_start(1024 + SET_LATENCY + 1 - APPLY_DELAY)
    tracker.run(3000)
    assert tracker.centroids_at(202) == references
    assert tracker.centroids_at(203)[0] == (1002, 1)
    assert first.moved and not other.moved
    assert tracker.generation.at(99) == 0 and tracker.generation.at(100) == 1
    applied = [s for s in tracker.sets if s.outcome == "applied"]
    assert len(applied) == 1 and applied[0].read == 1024
    assert applied[0].coefficients == boundary_set(((1002, 1), (3000, 0), (2000, 2000)), (0, 0, 0), 8)[0]
    apply_cycle = 1024 + SET_LATENCY + 1
    assert tracker.epoch_at(apply_cycle) == 0 and tracker.epoch_at(apply_cycle + 1) == 1
    assert tracker.coefficients.at(apply_cycle) == host
    assert tracker.coefficients.at(apply_cycle + 1) == applied[0].coefficients

    # A copy one cycle inside the set's latency drops it, and a copy in the apply cycle wins
    for reload, outcome in ((1024 + SET_LATENCY, "dropped"), (apply_cycle, "host wins")):
        tracker = Tracker(0, ActiveSet(TrackSettings(), host, 8))
        tracker.reload(99, ActiveSet(track, host, 8))
        tracker.reload(reload, ActiveSet(track, host, 8))
        tracker.shot_start(apply_cycle - APPLY_DELAY)
        tracker.run(1500)
        assert tracker.sets[-1].outcome == outcome, tracker.sets[-1].outcome
        assert tracker.epoch_at(apply_cycle + 1) == 0

    # A saturated set stops the tracking and becomes active at the shot start
    tracker = Tracker(1, ActiveSet(TrackSettings(), host, 0))
    tracker.reload(10, ActiveSet(track, host, 0))
    tracker.shot_start(SLOT + SET_LATENCY + 1)
    tracker.run(3000)
    first_set = tracker.sets[0]
    assert first_set.read == SLOT and first_set.kinds == (False, False, True)
    assert not tracker.running.at(SLOT + SET_LATENCY + 1) and tracker.running.at(SLOT + SET_LATENCY)
    assert not tracker.running.at(SLOT + SET_LATENCY + 1 + APPLY_DELAY)
    assert tracker.status(SLOT + SET_LATENCY + APPLY_DELAY + 2).alarm
    assert not tracker.status(SLOT + SET_LATENCY + APPLY_DELAY + 1).alarm
    assert len(tracker.sets) == 1
    print("tracking arithmetic and timeline agree with the specification's examples")


if __name__ == "__main__":
    self_check()
    sys.exit(0)
