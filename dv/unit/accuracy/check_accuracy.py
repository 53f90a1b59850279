#!/usr/bin/env python3
"""Check captured integrator and discriminator results against the integer and double-precision models."""

import argparse
import json
import pathlib
import sys
from collections import defaultdict

import numpy as np

IQ_MAX = (1 << 31) - 1
IQ_MIN = -(1 << 31)
ACCURACY_LSB = 1.0
DECISION_MARGIN_LSB = 2.0
# Windows whose double model runs the ideal LO at the operating shift
ACCURACY_KINDS = ("readout", "short", "flushed")


def exact_votes(i_value, q_value, coef):
    coef_a, coef_b, coef_c, threshold = coef
    return [coef_a[k] * i_value + coef_b[k] * q_value - (coef_c[k] << threshold) for k in range(3)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", default="build/model/accuracy/windows.json")
    parser.add_argument("--capture", default="build/model/accuracy/capture.txt")
    args = parser.parse_args()

    windows = json.loads(pathlib.Path(args.windows).read_text())["windows"]
    capture_path = pathlib.Path(args.capture)
    if not capture_path.is_file() or capture_path.stat().st_size == 0:
        print(f"FAIL: no capture at {capture_path}")
        print("0 passed, 1 failed")
        return 1
    if capture_path.stat().st_mtime < pathlib.Path(args.windows).stat().st_mtime:
        print(f"FAIL: {capture_path} is older than {args.windows}")
        print("0 passed, 1 failed")
        return 1
    rows = np.loadtxt(capture_path, dtype=np.int64, ndmin=2)
    seen = {}
    for unit, qubit, cycle, i_value, q_value, fault, tag, state, physical in rows.tolist():
        seen[(unit, qubit, cycle)] = (i_value, q_value, fault, tag, state, physical)

    failures = []
    used = set()
    exact = 0
    compared = 0
    accuracy_error = []
    rounding_margin = []
    fullscale_error = defaultdict(float)
    decisions = 0
    decision_mismatch = []
    decision_far = 0
    near_boundary = 0
    cover = defaultdict(int)

    # Window by window
    for number, window in enumerate(windows):
        qubit = window["qubit"]
        label = (f"window {number} ({window['kind']}, qubit {qubit}, tag {window['tag']:x}, "
                 f"length {window['length']}, shift {window['shift']})")
        integ = seen.get((0, qubit, window["integ_cycle"]))
        disc = seen.get((1, qubit, window["disc_cycle"]))
        if integ is not None:
            used.add((0, qubit, window["integ_cycle"]))
        if disc is not None:
            used.add((1, qubit, window["disc_cycle"]))

        if window["integ_out"] != (integ is not None) or window["disc_out"] != (disc is not None):
            failures.append(f"{label}: integrator result {'seen' if integ else 'absent'}, discriminator "
                            f"{'seen' if disc else 'absent'}, expected {window['integ_out']} and "
                            f"{window['disc_out']}")
            continue
        if window["flush_cycle"] is not None:
            key = "flush_" + ("none" if not window["integ_out"] else "integ_only" if not window["disc_out"] else "both")
            cover[key] += 1
        if integ is None and disc is None:
            continue

        # Bit-exact against the integer model
        expected = (window["i"], window["q"], int(window["fault"]), window["tag"])
        for unit, result in ((0, integ), (1, disc)):
            if result is None:
                continue
            compared += 1
            if tuple(result[:4]) == expected and (unit == 0 or (result[4] == window["state"]
                                                                and result[5] == window["physical"])):
                exact += 1
            else:
                failures.append(f"{label} unit {unit}: expected I {expected[0]} Q {expected[1]} fault "
                                f"{expected[2]} tag {expected[3]:x} state {window['state']} physical "
                                f"{window['physical']}, seen {result}")

        i_value, q_value = (integ or disc)[:2]
        error = max(abs(i_value - window["double_i"]), abs(q_value - window["double_q"]))
        if window["double_source"] == "ideal_lo" and window["kind"] == "fullscale":
            fullscale_error[window["shift"]] = max(fullscale_error[window["shift"]], error)
        else:
            accuracy_error.append(error)
            if abs(i_value) < IQ_MAX and abs(q_value) < IQ_MAX:
                rounding_margin.append(max(abs(window["acc_i"] / 2.0**min(window["shift"], 47) - window["double_raw"][0]),
                                           abs(window["acc_q"] / 2.0**min(window["shift"], 47) - window["double_raw"][1])))
            if error > ACCURACY_LSB:
                failures.append(f"{label}: I {i_value} Q {q_value} is {error:.3f} LSB from the double model "
                                f"({window['double_i']:.1f}, {window['double_q']:.1f})")

        # Coverage of the integrator
        cover[f"shift_{min(window['shift'], 48)}"] += 1
        cover[f"length_{window['length']}"] += 1
        for name, value in (("i", i_value), ("q", q_value)):
            if value == IQ_MAX:
                cover[f"saturate_{name}_high"] += 1
            if value == IQ_MIN:
                cover[f"saturate_{name}_low"] += 1
            acc = window[f"acc_{name}"]
            if window[f"tie_{name}"]:
                cover["tie_negative" if acc < 0 else "tie_positive"] += 1
        if window["fault_last_only"] and (integ or disc)[2] == 1:
            cover["fault_last_only"] += 1

        # Decisions
        if disc is None:
            continue
        decisions += 1
        margins = exact_votes(disc[0], disc[1], window["coef"])
        for k, margin in enumerate(margins):
            if margin == 0:
                cover[f"equal_{k}"] += 1
        cover["votes_" + "".join(str(v) for v in window["votes"])] += 1
        cover[f"state_{disc[4]}"] += 1
        # A shelved window whose map moves its class, and a window without the flag that keeps its
        # own although the map would move it
        if window["map_moves"]:
            cover["shelved_mapped" if window["shelved"] else "unshelved_kept"] += 1
        if disc[4] != window["state"]:
            decision_mismatch.append(f"{label}: state {disc[4]}, integer model {window['state']}")
        if min(window["distance"]) > DECISION_MARGIN_LSB:
            decision_far += 1
            if disc[4] != window["double_state"] and not (window["kind"] == "fullscale"):
                decision_mismatch.append(f"{label}: state {disc[4]}, double model {window['double_state']} "
                                         f"at {min(window['distance']):.2f} LSB from a boundary")
        else:
            near_boundary += 1
    failures.extend(decision_mismatch)

    extra = sorted(set(seen) - used)
    for key in extra[:5]:
        failures.append(f"unexpected result unit {key[0]} qubit {key[1]} cycle {key[2]}: {seen[key]}")

    # Back-to-back windows
    by_qubit = defaultdict(list)
    for window in windows:
        by_qubit[window["qubit"]].append(window)
    for items in by_qubit.values():
        items.sort(key=lambda w: w["first_cycle"])
        for before, after in zip(items, items[1:]):
            if after["first_cycle"] == before["first_cycle"] + before["length"]:
                cover["back_to_back"] += 1
                if after["length"] != before["length"]:
                    cover["back_to_back_mixed"] += 1
            if before["flush_cycle"] is not None and after["integ_out"] and after["disc_out"]:
                cover["clean_after_flush"] += 1

    # Coverage goals
    goals = [f"shift_{s}" for s in range(49)] + [
        "length_4", "length_1024", "back_to_back", "back_to_back_mixed", "saturate_i_high",
        "saturate_i_low", "saturate_q_high", "saturate_q_low", "tie_positive", "tie_negative",
        "equal_0", "equal_1", "equal_2", "fault_last_only", "flush_none", "flush_integ_only",
        "clean_after_flush", "shelved_mapped", "unshelved_kept"] + [
        f"votes_{a}{b}{c}" for a in "01" for b in "01" for c in "01"] + [
        f"state_{s}" for s in range(4)]
    missing = [goal for goal in goals if cover[goal] == 0]
    lengths = sum(1 for key in cover if key.startswith("length_"))
    if lengths < 50:
        missing.append(f"only {lengths} distinct window lengths")
    for goal in missing:
        failures.append(f"coverage goal not reached: {goal}")

    # Report
    worst = max(accuracy_error) if accuracy_error else float("nan")
    print(f"results compared: {compared}, bit-exact with the integer model: {exact}")
    print(f"max |I|,|Q| error against the double model: {worst:.3f} LSB over {len(accuracy_error)} windows "
          f"(limit {ACCURACY_LSB} LSB)")
    if rounding_margin:
        print(f"max error before the final rounding: {max(rounding_margin):.3f} LSB")
    print(f"decisions: {decisions}, {decision_far} farther than {DECISION_MARGIN_LSB} LSB from every boundary, "
          f"{near_boundary} nearer, {len(decision_mismatch)} mismatches")
    if fullscale_error:
        row = ", ".join(f"{s}: {fullscale_error[s]:.0f}" for s in sorted(fullscale_error))
        print(f"full-scale windows, max error against the ideal LO by shift (information): {row}")
    print(f"distinct window lengths: {lengths}, flushed windows: "
          f"{cover['flush_none']} without any result, {cover['flush_integ_only']} cut in the discriminator")
    for failure in failures[:30]:
        print(f"FAIL: {failure}")
    if len(failures) > 30:
        print(f"FAIL: ... {len(failures) - 30} more")
    print(f"{0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
