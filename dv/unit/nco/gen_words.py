#!/usr/bin/env python3
"""Write the frequency word list for the NCO testbench."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import aq_signal  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from check_spurs import spur_dbc  # noqa: E402

MASK = 0xFFFFFFFF


def truncation_candidates(rng):
    # Truncated bits close to a simple fraction of a table step, plus a small drift, so the error
    # pattern repeats only after 2**22 samples and folds onto a few strong spurs
    seen = set()
    for denominator in range(1, 9):
        for numerator in range(denominator):
            if np.gcd(numerator, denominator) != 1:
                continue
            for drift in (-3, -1, 1, 3):
                top = int(rng.integers(0, 1 << 10)) << 22
                word = (top + round(2**22 * numerator / denominator) + drift) & MASK
                if word not in seen:
                    seen.add(word)
                    yield word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/model/nco/words.hex")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--run", type=int, default=4096, help="words per long run")
    parser.add_argument("--worst", type=int, default=8, help="worst truncation words kept")
    parser.add_argument("--random", type=int, default=16)
    parser.add_argument("--short", type=int, default=24, help="short runs for restart timing")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    runs = []

    def add(freq, kind, cycles=args.run, phase=None, gap=0):
        phase = int(rng.integers(0, 1 << 32)) if phase is None else phase
        runs.append({"cycles": int(cycles), "freq": int(freq) & MASK, "phase": int(phase) & MASK,
                     "gap": int(gap), "kind": kind})

    # Worst cases of the plain truncated NCO
    scored = []
    for word in truncation_candidates(rng):
        phase = int(rng.integers(0, 1 << 32))
        lo_cos, lo_sin = aq_signal.nco_lo(word, phase, args.run, correct=False)
        scored.append((spur_dbc(lo_cos, lo_sin)[0], word, phase))
    scored.sort(reverse=True)
    for _, word, phase in scored[:args.worst]:
        add(word, "truncation", phase=phase)

    # Fixed points of the phase wheel
    add(0, "dc", phase=0)
    add(0, "dc")
    add(1, "slow")
    add(1 << 30, "quarter")
    add(1 << 31, "nyquist")
    add((1 << 32) - 12345, "negative")
    add(0x40000001, "quarter")
    add(0x00400000, "step")
    # One fine step a sample reads each of the 2**18 phases that reach the LO exactly once
    add(1 << 14, "sweep", cycles=1 << 16, phase=0)

    # Random words, odd ones give the longest pattern of the truncated bits
    for number in range(args.random):
        word = int(rng.integers(0, 1 << 32))
        add(word | 1 if number % 2 else word, "random")

    # Back-to-back windows of one qubit restart with the same words, some after idle gaps
    for number in range(args.short):
        if number % 4 == 0:
            freq = int(rng.integers(0, 1 << 32))
            phase = int(rng.integers(0, 1 << 32))
        add(freq, "short", cycles=int(rng.integers(4, 10)), phase=phase,
            gap=int(rng.integers(1, 6)) if number % 4 == 1 else 0)

    # A capture left from an older word list must not be checked against this one
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    for stale in out.parent.glob("capture*.txt"):
        stale.unlink()
    with out.open("w") as handle:
        for run in runs:
            handle.write(f"{run['cycles']} {run['freq']:08x} {run['phase']:08x} {run['gap']}\n")
    out.with_suffix(".json").write_text(json.dumps(runs, indent=1))
    total = sum(run["cycles"] + run["gap"] for run in runs)
    print(f"{len(runs)} runs, {total} cycles, worst truncated word {scored[0][1]:08x} "
          f"at {scored[0][0]:.2f} dBc, written to {out}")


if __name__ == "__main__":
    main()
