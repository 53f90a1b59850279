"""Depletion corners of a case that the ports do not show, for the testbench's functional coverage."""

from __future__ import annotations

import aq_track as track

WINDOW_LEAD = track.PKG["WINDOW_LEAD"]
ALWAYS = 1 << 40


def flush_cycles(model):
    """Cycles in which each qubit was flushed, by a halt of its lane's group or by a restart."""
    groups = {}
    for q, setup in enumerate(model.qubits):
        groups.setdefault(setup.group, []).append(q)
    flushes = {q: [] for q in range(model.count)}
    for cycle, lane, *_ in model.halts:
        for q in groups[model.qubits[lane].group]:
            flushes[q].append(cycle)
    for cycle, members in model.restart_flushes:
        for q in members:
            flushes[q].append(cycle)
    return flushes


def cancelled(model, end=ALWAYS):
    """Windows with the flag whose trigger a flush took away, as (window, flush cycle). The model
    drops a cancelled trigger, so a window of the flag without a trigger tells of it, and the
    first flush from its request to its port cycle is the one."""
    flushes = flush_cycles(model)
    shown = {id(t.window) for t in model.depletions}
    found = []
    for w in model.windows:
        if not w.deplete or id(w) in shown or w.first >= end:
            continue
        port = w.last + model.setup_for(w.qubit, w.shot).depletion_delay
        cycle = min((h for h in flushes[w.qubit] if w.first - WINDOW_LEAD <= h < port), default=None)
        if cycle is not None and cycle < end:
            found.append((w, cycle))
    return found


def depletion_corners(phases):
    """Flushes that cancelled at least one trigger whose window had ended."""
    met = set()
    for number, phase in enumerate(phases):
        end = getattr(phase, "cut", ALWAYS)
        met |= {(number, w.qubit, cycle) for w, cycle in cancelled(phase, end) if w.last < cycle}
    return {"depletion_halt_pending": len(met)} if met else {}


def append_depletion_corners(path, phases):
    with open(path, "a", encoding="utf-8") as corners:
        corners.writelines(f"{name} {count}\n" for name, count in depletion_corners(phases).items())
