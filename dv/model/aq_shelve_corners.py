"""Shelving corners of a case that the ports do not show, for the testbench's functional coverage."""

from __future__ import annotations

ALWAYS = 1 << 40
CLASSES = ("ground", "excited", "leakage", "ambiguous")


def shelve_corners(phases):
    """Shelved windows by their physical class, shelves that the channel dropped for a low ready
    or for an engine trigger in their port cycle, herald shelves that a shot error withheld,
    shelved_pi triggers, and shelved requests that found the engine not ready."""
    counts = {}

    def count(name, number=1):
        if number:
            counts[name] = counts.get(name, 0) + number

    for phase in phases:
        end = getattr(phase, "cut", ALWAYS)
        for w in phase.windows:
            if w.shelved and not w.abandoned and w.first < end:
                count(f"shelve_map_{CLASSES[w.decided]}")
        shown = [t for t in phase.triggers if t.port < end]
        for t in shown:
            if t.mark == "shelve" and t.dropped:
                count("shelve_dropped_engine")
            elif t.mark == "shelve" and (t.qubit, t.port) in phase.ready_low:
                count("shelve_dropped_ready")
            elif t.mark == "shelved_pi":
                count("shelve_pi_played")
        count("shelve_withheld", sum(1 for _, _, c in phase.withheld if c < end))
        count("shelve_late", sum(1 for _, _, c in phase.late_shelves if c < end))
    return counts


def append_shelve_corners(path, phases):
    with open(path, "a", encoding="utf-8") as corners:
        corners.writelines(f"{name} {number}\n" for name, number in shelve_corners(phases).items())
