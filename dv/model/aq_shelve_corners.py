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


COUNT_NAMES = ("plain", "first", "herald", "lane shelves", "herald shelves", "dropped ready",
               "dropped engine", "withheld", "shelved pi", "late",
               *(f"class {name}" for name in CLASSES))


def shelve_counts(phases, ends):
    """Shelved windows by kind and by physical class, shelves at the port by kind, those dropped
    by a low ready or by an engine trigger, herald shelves withheld after a shot error, shelved_pi
    triggers and late shelved requests, over runs that end where `ends` says."""
    counts = dict.fromkeys(COUNT_NAMES, 0)
    for model, end in zip(phases, ends):
        for w in model.windows:
            if w.shelved and not w.abandoned and w.first < end:
                counts["herald" if w.herald else "first" if w.reset_first else "plain"] += 1
                counts[f"class {CLASSES[w.decided]}"] += 1
        for t in model.triggers:
            if t.port >= end:
                continue
            if t.mark == "shelve":
                counts["herald shelves" if t.conditional else "lane shelves"] += 1
                if t.dropped:
                    counts["dropped engine"] += 1
                elif (t.qubit, t.port) in model.ready_low:
                    counts["dropped ready"] += 1
            elif t.mark == "shelved_pi":
                counts["shelved pi"] += 1
        counts["withheld"] += sum(1 for _, _, c in model.withheld if c < end)
        counts["late"] += sum(1 for _, _, c in model.late_shelves if c < end)
    return counts
