#!/usr/bin/env python3
"""Random timelines through the tracker against a plain cycle-by-cycle reading of the rules."""

from __future__ import annotations

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import aq_track as track  # noqa: E402


def stepped(qubit, reset_set, reloads, results, starts, snaps, horizon, now_offset):
    """The same tracking, advanced one cycle at a time from the state in cycle x to x + 1."""
    reload_at = dict(reloads)
    results_at = {r.taken: r for r in results}
    start_at = set(s + track.APPLY_DELAY for s in starts)
    snap_at = set(e + track.SNAP_DELAY for e in snaps)
    active = reset_set
    centroids = [tuple(r) for r in active.track.references]
    coefficients = active.coefficients
    epoch = 0
    generation = 0
    pending_set = None
    pending_alarm = None
    alarm = None
    updates = []
    reads = []
    trace = {}
    decisions = {}
    shots = {}

    for x in range(horizon):
        if x in reload_at:
            active = reload_at[x]
        running = active.track.enable and pending_alarm is None and alarm is None
        trace[x] = (tuple(centroids), coefficients, epoch, generation, running, alarm)
        if x in snap_at:
            shots[x] = trace[x]

        # Work of cycle x, seen from x + 1 on
        result = results_at.get(x)
        if result is not None:
            state = track.decide(result.i, result.q, coefficients, active.threshold_shift)
            moved = (running and result.length == active.track.length and state < 3
                     and not result.adc_fault)
            decisions[x] = (state, moved)
            if moved:
                old = centroids[state]
                new = (track.update(old[0], result.i, active.track.shift),
                       track.update(old[1], result.q, active.track.shift))
                updates.append((x + track.UPDATE_DEPTH, state, new))
        if running and (x - now_offset) % track.PERIOD == qubit * track.SLOT:
            settings = active.track
            coefs, saturated = track.boundary_set(centroids, settings.margins, active.threshold_shift)
            drift_i, drift_q = track.drift(centroids, settings.references, settings.limit_i,
                                           settings.limit_q)
            reads.append({"done": x + track.SET_LATENCY, "coefficients": coefs,
                          "kinds": (drift_i, drift_q, saturated), "dropped": False})
        for read in reads:
            if x in reload_at and read["done"] - track.SET_LATENCY <= x <= read["done"]:
                read["dropped"] = True

        next_coefficients = coefficients
        next_epoch = epoch
        next_alarm = alarm
        if x in start_at:
            if x in reload_at:
                pending_set = None
                pending_alarm = None
            elif pending_alarm is not None:
                next_alarm = pending_alarm
                pending_alarm = None
                pending_set = None
            elif pending_set is not None:
                next_coefficients = pending_set
                next_epoch = (epoch + 1) & track.EPOCH_MASK
                pending_set = None
        for read in [r for r in reads if r["done"] == x]:
            reads.remove(read)
            if read["dropped"]:
                continue
            if any(read["kinds"]):
                pending_alarm = read["kinds"]
                pending_set = None
            else:
                pending_set = read["coefficients"]
        for update in [u for u in updates if u[0] == x + 1]:
            updates.remove(update)
            centroids[update[1]] = update[2]
        coefficients, epoch, alarm = next_coefficients, next_epoch, next_alarm
        if x in reload_at:
            centroids = [tuple(r) for r in active.track.references]
            coefficients = active.coefficients
            generation = (generation + 1) & track.GEN_MASK
            pending_set = None
            pending_alarm = None
            alarm = None
            updates = []
    return trace, decisions, shots


def scenario(rng, horizon):
    qubit = rng.randrange(16)
    now_offset = rng.randrange(2048)
    spread = rng.choice([3000, 20000, 1 << 20])
    references = tuple((rng.randrange(-spread, spread), rng.randrange(-spread, spread))
                       for _ in range(3))

    def settings():
        return track.TrackSettings(
            enable=rng.random() < 0.85, shift=rng.choice([0, 1, 2, 5, 15]),
            length=rng.choice([4, 8]),
            limit_i=rng.choice([200, 3000, 0xFFFFFFFF]), limit_q=rng.choice([200, 3000, 0xFFFFFFFF]),
            margins=tuple(rng.randrange(-300, 300) for _ in range(3)),
            references=tuple((i + rng.randrange(-50, 50), q + rng.randrange(-50, 50))
                             for i, q in references))

    def active_set():
        shift = rng.choice([0, 8, 14, 20])
        coefficients, _ = track.boundary_set(references, (0, 0, 0), shift)
        coefficients = tuple(tuple(max(track.COEF_MIN, min(track.COEF_MAX, v)) for v in row)
                             for row in coefficients)
        return track.ActiveSet(settings(), coefficients, shift)

    reloads = {}
    cycle = rng.randrange(5, 40)
    while cycle < horizon:
        reloads[cycle] = active_set()
        cycle += rng.choice([rng.randrange(1, 60), rng.randrange(200, 3000)])
    starts = sorted(rng.sample(range(0, horizon), horizon // 700))
    # Shot starts next to the copies, for the host-wins rule
    starts += [g - track.APPLY_DELAY for g in reloads if rng.random() < 0.3]
    results = []
    cycle = rng.randrange(10, 30)
    while cycle < horizon:
        centre = references[rng.randrange(3)]
        results.append(track.Result(taken=cycle, i=centre[0] + rng.randrange(-400, 400),
                                    q=centre[1] + rng.randrange(-400, 400),
                                    length=rng.choice([4, 8]), adc_fault=rng.random() < 0.1))
        cycle += rng.choice([track.MIN_WINDOW, 5, 9, 30, 120])
    snaps = sorted(rng.sample(range(horizon - 2), 40))
    return qubit, now_offset, reloads, results, sorted(set(starts)), snaps


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", type=int, default=60)
    parser.add_argument("--horizon", type=int, default=12000)
    args = parser.parse_args(argv)
    track.self_check()
    reset_set = track.ActiveSet(track.TrackSettings(), ((0,) * 3,) * 3, 0)
    alarms = moved = 0
    outcomes = {}
    for run in range(args.runs):
        rng = random.Random(run)
        qubit, offset, reloads, results, starts, snaps = scenario(rng, args.horizon)
        tracker = track.Tracker(qubit, reset_set, now_offset=offset)
        for cycle, active in reloads.items():
            tracker.reload(cycle, active)
        for result in results:
            tracker.result(result)
        for start in starts:
            tracker.shot_start(start)
        for execute in snaps:
            tracker.snap(execute)
        tracker.run(args.horizon + 100)
        trace, decisions, shots = stepped(qubit, reset_set, list(reloads.items()), results, starts,
                                          snaps, args.horizon, offset)
        for x, (centroids, coefficients, epoch, generation, running, alarm) in trace.items():
            status = tracker.status(x)
            seen = (tracker.centroids_at(x), tracker.coefficients.at(x), status.epoch,
                    status.generation, status.running, tracker.alarm.at(x))
            if seen != (centroids, coefficients, epoch, generation, running, alarm):
                print(f"run {run}, cycle {x}: tracker {seen}, stepped"
                      f" {(centroids, coefficients, epoch, generation, running, alarm)}")
                return 1
        for result in results:
            if result.taken < args.horizon and (result.state, result.moved) != decisions[result.taken]:
                print(f"run {run}: result in {result.taken} decided {result.state, result.moved},"
                      f" stepped {decisions[result.taken]}")
                return 1
        for snapshot in tracker.snapshots:
            if snapshot.cycle in shots:
                centroids, coefficients, *_ = shots[snapshot.cycle]
                if (snapshot.centroids, snapshot.coefficients) != (centroids, coefficients):
                    print(f"run {run}: snapshot in {snapshot.cycle} differs")
                    return 1
        alarms += len(tracker.alarms)
        for tracked in tracker.sets:
            outcomes[tracked.outcome] = outcomes.get(tracked.outcome, 0) + 1
        moved += sum(r.moved for r in results)
    print(f"{args.runs} timelines agree: {moved} moves, {alarms} alarms applied, sets "
          + ", ".join(f"{count} {name}" for name, count in sorted(outcomes.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
