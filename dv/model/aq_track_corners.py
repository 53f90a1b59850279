"""Tracking corners of a case that the ports do not show, for the testbench's functional coverage."""

from __future__ import annotations

import aq_track as track

GAIN_ENDS = {0: "track_gain_zero", (1 << track.PKG["TRACK_SHIFT_WIDTH"]) - 1: "track_gain_fifteen"}


def tracking_corners(phases):
    """Counts of centroid moves at either end of the gain shift, and of copies that meet a set:
    one in the set's latency, one while the set is pending and one in its apply cycle."""
    counts = dict.fromkeys(("track_gain_zero", "track_gain_fifteen", "track_copy_latency",
                            "track_copy_pending", "track_copy_apply_cycle"), 0)
    for phase in phases:
        for tracker in phase.trackers.values():
            for result in tracker.results:
                name = GAIN_ENDS.get(tracker.active.at(result.taken).track.shift)
                if result.moved and name:
                    counts[name] += 1

            for tracked in tracker.sets:
                if tracked.outcome == "dropped":
                    counts["track_copy_latency"] += 1
                elif tracked.outcome == "dropped by copy":
                    counts["track_copy_pending"] += 1
                elif tracked.outcome == "host wins":
                    counts["track_copy_apply_cycle"] += 1
    return {name: count for name, count in counts.items() if count}


def append_tracking_corners(path, phases):
    with open(path, "a", encoding="utf-8") as corners:
        corners.writelines(f"{name} {count}\n" for name, count in tracking_corners(phases).items())
