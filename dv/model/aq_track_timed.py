"""Tracking cases timed against the slot schedule: aligned shots, bare copies, TRACK error reads and
checks of what became of each set."""

from __future__ import annotations

import aq_track as track


class TimedError(Exception):
    pass


def aligned_base(case, base, origin):
    """Cycle of shot offset 0, moved on so that its NOW lies `slot_phase` cycles after the start of
    a tracking period. Qubit q then reads its sets at offsets k x TRACK_PERIOD + q x TRACK_SLOT
    less the phase."""
    phase = case.get("shots", {}).get("slot_phase")
    if phase is None:
        return base
    return base + (int(phase) - (base - origin)) % track.PERIOD


def read_cycle(model, qubit, period):
    """Cycle in which qubit `qubit` reads the set of tracking period `period` of an aligned case."""
    phase = model.case.get("shots", {}).get("slot_phase")
    if phase is None:
        raise TimedError("sets are named by their period only where the shots give slot_phase")
    return model.base - int(phase) + int(period) * track.PERIOD + qubit * track.SLOT


def latest_setup(model, qubit):
    setup = model.qubits[qubit]
    for _, changed in model.changes[qubit]:
        setup = changed
    return setup


def error_bit(model, qubit, sample):
    """TRACK bit of a qubit's ERROR in the read's sample cycle. The tracker reports an applied alarm
    in its first active cycle, and the sticky bit shows two cycles later."""
    tracker = model.trackers[qubit]
    return any(cycle + 2 <= sample for cycle, _ in tracker.alarms)


def host_action(model, strobe_cycles, shot, offset, op, args, exact, place, hdr, deferred):
    """Host actions of the tracking cases. Returns False for an action it does not know."""
    timed = op.endswith("@")
    name = op.rstrip("@")
    cycle = strobe_cycles[int(shot)] + int(offset)
    apply_mask = hdr.APPLY_MASK
    track_mask = hdr.CAUSE_TRACK_MASK

    if name == "apply":
        # APPLY alone, so the copy takes the shadows as they stand. The write executes two cycles
        # after it is offered
        if not timed:
            raise TimedError("a bare copy is placed against a shot start, so it needs apply@")
        qubit = int(args[0])
        exact(cycle, f"wr QCFG_APPLY {qubit} 0 {apply_mask:08x} 0")
        model.exact_applies.append((qubit, cycle + 2, latest_setup(model, qubit),
                                    {"at": [shot, offset]}))
        return True

    if name == "track_error":
        # ERROR of one qubit, or ERROR_CAUSE for "all", read under the TRACK bit alone
        target = args[0]
        first = cycle + 2
        last = first if timed else first + int(args[1]) if len(args) > 1 else first + 200

        def line(target=target, first=first, last=last):
            qubits = range(model.count) if target == "all" else [int(target)]
            seen = [any(error_bit(model, q, sample) for q in qubits) for sample in (first, last)]
            if seen[0] != seen[1]:
                raise TimedError(f"the TRACK bit of {target} changes between {first} and {last},"
                                 " so its read must be timed")
            value = track_mask if seen[0] else 0
            if target == "all":
                return f"rd REG_ERROR_CAUSE 0 0 {value:08x} {track_mask:08x} 0"
            return f"rd QSTATUS_ERROR {int(target)} 0 {value:08x} {track_mask:08x} 0"

        if timed:
            exact(cycle, deferred(line))
        else:
            place(shot, offset, [deferred(line)])
        return True

    return False


def shot_of(model, applied):
    """Shot whose start applied a set, from the set's first cycle in force (c + 3)."""
    start = applied - track.APPLY_DELAY - 1
    return model.strobes.get(start)


def expectations(case, model):
    """What the case says became of its sets and alarms, checked on the model before any
    simulation."""
    problems = []
    for want in case.get("expect_sets", []):
        qubit = int(want["qubit"])
        tracker = model.trackers.get(qubit)
        if tracker is None:
            problems.append(f"qubit {qubit}: the case expects sets but has no tracking")
            continue
        read = read_cycle(model, qubit, want["period"])
        found = [s for s in tracker.sets if s.read == read]
        if want.get("outcome") == "none":
            if found:
                problems.append(f"qubit {qubit}: a set is read in period {want['period']}"
                                f" (cycle {read}), the case says none")
            continue
        if not found:
            problems.append(f"qubit {qubit}: no set read in period {want['period']} (cycle {read})")
            continue
        tracked = found[0]
        if "outcome" in want and tracked.outcome != want["outcome"]:
            problems.append(f"qubit {qubit}: the set of period {want['period']} is"
                            f" '{tracked.outcome}', the case says '{want['outcome']}'")
        if "shot" in want:
            shot = shot_of(model, tracked.applied) if tracked.applied is not None else None
            if shot != int(want["shot"]):
                problems.append(f"qubit {qubit}: the set of period {want['period']} is applied by"
                                f" shot {shot}, the case says {want['shot']}")
        if "kinds" in want:
            kinds = sorted(k for k, hit in zip(track.ALARM_KINDS, tracked.kinds) if hit)
            if kinds != sorted(want["kinds"]):
                problems.append(f"qubit {qubit}: the set of period {want['period']} raises {kinds},"
                                f" the case says {want['kinds']}")
    for want in case.get("expect_alarms", []):
        qubit = int(want["qubit"])
        tracker = model.trackers.get(qubit)
        alarms = [] if tracker is None else tracker.alarms
        seen = [(shot_of(model, cycle),
                 sorted(k for k, hit in zip(track.ALARM_KINDS, tracked.kinds) if hit))
                for cycle, tracked in alarms]
        wanted = [(int(entry["shot"]), sorted(entry["kinds"])) for entry in want["alarms"]]
        if seen != wanted:
            problems.append(f"qubit {qubit}: alarms applied {seen}, the case says {wanted}")
    return problems


# Alarm timing of the tracker around its apply cycle

def self_check():
    references = ((1000, 0), (-1000, 0), (0, 1000))
    settings = track.TrackSettings(enable=True, shift=0, length=16, limit_i=10, limit_q=1 << 20,
                                   references=references)
    host = ((1, 1, 1), (0, 0, 0), (0, 0, 0))
    active = track.ActiveSet(settings, host, 14)

    # A result moves ground by 100 in I, so the set read in SLOT raises a drift alarm. The shot
    # start puts its apply cycle on the next slot of the qubit, which must read nothing
    complete = track.SLOT + track.SET_LATENCY + 1
    apply = track.SLOT + track.PERIOD
    tracker = track.Tracker(1, active)
    tracker.reload(10, active)
    tracker.result(track.Result(taken=30, i=1100, q=0, length=16, adc_fault=False))
    tracker.shot_start(apply - track.APPLY_DELAY)
    tracker.run(apply + 2 * track.PERIOD)
    assert [s.read for s in tracker.sets] == [track.SLOT]
    assert tracker.sets[0].outcome == "alarm applied"
    assert tracker.running.at(complete - 1) and not tracker.running.at(complete)
    assert not tracker.running.at(apply) and not tracker.status(apply).alarm
    assert tracker.status(apply + 1).alarm
    assert tracker.status(apply + 1).kinds == (True, False, False)

    # A copy taking the same shot drops the alarm, which still holds the tracking in that cycle
    tracker = track.Tracker(1, active)
    tracker.reload(10, active)
    tracker.result(track.Result(taken=30, i=1100, q=0, length=16, adc_fault=False))
    tracker.shot_start(apply - track.APPLY_DELAY)
    tracker.reload(apply, active)
    tracker.run(apply + 2 * track.PERIOD)
    assert tracker.sets[0].outcome == "host wins"
    assert not tracker.running.at(apply) and tracker.running.at(apply + 1)
    assert not tracker.alarms and tracker.sets[1].read == apply + track.PERIOD
    print("alarm timing around the apply cycle agrees with the specification")


if __name__ == "__main__":
    self_check()
