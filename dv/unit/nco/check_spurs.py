#!/usr/bin/env python3
"""Check the captured NCO output bit for bit against the model and measure its spurs."""

import argparse
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import aq_signal  # noqa: E402

# 7-term Blackman-Harris, sidelobes near -180 dB, main lobe within +-7 bins
WINDOW_TERMS = (0.27105140069342, 0.43329793923448, 0.21812299954311, 0.06592544638803,
                0.01081174209837, 0.00077658482522, 0.00001388721735)
LOBE = 8
SPUR_LIMIT_DBC = -60.0
LONG_RUN = 1024


def window(count):
    angle = 2.0 * np.pi * np.arange(count) / count
    return sum((-1) ** k * term * np.cos(k * angle) for k, term in enumerate(WINDOW_TERMS))


def spur_dbc(lo_cos, lo_sin):
    """Worst spur of the complex LO cos + j sin relative to the carrier.

    Returns (dBc, spur offset from the carrier, carrier frequency), frequencies in cycles per sample.
    Tone power is summed over +-LOBE bins, so a tone between bins is measured as well as one on a bin.
    DC and the image at minus the carrier count as spurs.
    """
    lo = (np.asarray(lo_cos, dtype=np.float64) + 1j * np.asarray(lo_sin, dtype=np.float64)).reshape(-1)
    count = lo.size
    power = np.abs(np.fft.fft(lo * window(count))) ** 2
    wrapped = np.concatenate([power[-LOBE:], power, power[:LOBE]])
    band = np.convolve(wrapped, np.ones(2 * LOBE + 1), "valid")

    carrier = int(np.argmax(power))
    carrier_power = band[carrier]
    distance = (np.arange(count) - carrier) % count
    distance = np.minimum(distance, count - distance)
    band[distance <= 2 * LOBE] = 0.0
    worst = int(np.argmax(band))
    level = 10.0 * np.log10(max(band[worst], 1e-30) / carrier_power)
    offset = ((worst - carrier + count // 2) % count - count // 2) / count
    return level, offset, carrier / count


def read_words(path):
    runs = []
    for line in pathlib.Path(path).read_text().split("\n"):
        if line.strip():
            cycles, freq, phase, gap = line.split()
            runs.append((int(cycles), int(freq, 16), int(phase, 16), int(gap)))
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", default="build/model/nco/words.hex")
    parser.add_argument("--capture", default="build/model/nco/capture.txt")
    args = parser.parse_args()

    runs = read_words(args.words)
    capture_path = pathlib.Path(args.capture)
    if not capture_path.is_file() or capture_path.stat().st_size == 0:
        print(f"FAIL: no capture at {capture_path}")
        return 1
    if capture_path.stat().st_mtime < pathlib.Path(args.words).stat().st_mtime:
        print(f"FAIL: {capture_path} is older than {args.words}")
        return 1
    capture = np.loadtxt(capture_path, dtype=np.int64, ndmin=2)
    if capture.shape[1] != 10:
        print(f"FAIL: capture has {capture.shape[1]} columns, expected 10")
        return 1

    failures = []
    compared = 0
    mismatched = 0
    worst_rtl = (-np.inf, None)
    worst_plain = (-np.inf, None)
    print(f"{'run':>4} {'freq':>8} {'phase':>8} {'words':>6} {'rtl dBc':>8} {'plain dBc':>9} {'offset':>9}")

    # Bit-exact compare, run by run
    for number, (cycles, freq, phase, _) in enumerate(runs):
        rows = capture[capture[:, 0] == number]
        if rows.shape[0] != cycles or not np.array_equal(rows[:, 1], np.arange(cycles)):
            failures.append(f"run {number}: captured {rows.shape[0]} words, expected {cycles} in order")
            continue
        lo_cos, lo_sin = aq_signal.nco_lo(freq, phase, cycles)
        seen_cos, seen_sin = rows[:, 2:6], rows[:, 6:10]
        bad = np.nonzero((seen_cos != lo_cos).any(axis=1) | (seen_sin != lo_sin).any(axis=1))[0]
        compared += cycles * aq_signal.SAMPLES_PER_WORD
        mismatched += bad.size
        if bad.size:
            word = int(bad[0])
            failures.append(
                f"run {number} (freq {freq:08x} phase {phase:08x}): {bad.size} words differ, first word "
                f"{word}: expected cos {lo_cos[word].tolist()} sin {lo_sin[word].tolist()}, seen cos "
                f"{seen_cos[word].tolist()} sin {seen_sin[word].tolist()}")

        # Spurs of long runs, from the capture and from the plain truncated model
        if cycles < LONG_RUN:
            continue
        level, offset, carrier = spur_dbc(seen_cos, seen_sin)
        plain = spur_dbc(*aq_signal.nco_lo(freq, phase, cycles, correct=False))[0]
        print(f"{number:4d} {freq:08x} {phase:08x} {cycles:6d} {level:8.2f} {plain:9.2f} {offset:9.5f}")
        if level > worst_rtl[0]:
            worst_rtl = (level, freq)
        if plain > worst_plain[0]:
            worst_plain = (plain, freq)
        bins = cycles * aq_signal.SAMPLES_PER_WORD
        miss = abs((carrier - freq / 2.0**32 + 0.5) % 1.0 - 0.5) * bins
        if miss > 1.0:
            failures.append(f"run {number} (freq {freq:08x}): carrier at {carrier:.5f} cycles/sample, "
                            f"{miss:.0f} bins off")
        if level > SPUR_LIMIT_DBC:
            failures.append(f"run {number} (freq {freq:08x}): spur {level:.2f} dBc above {SPUR_LIMIT_DBC} dBc")

    extra = np.setdiff1d(np.unique(capture[:, 0]), np.arange(len(runs)))
    if extra.size:
        failures.append(f"capture holds unknown runs {extra.tolist()}")
    if worst_rtl[1] is None:
        failures.append("no long run to measure spurs on")
    elif worst_plain[0] <= SPUR_LIMIT_DBC:
        failures.append(f"word list too weak: plain truncation only reaches {worst_plain[0]:.2f} dBc")

    print(f"compared {compared} samples, {mismatched} words differ from the model")
    if worst_rtl[1] is not None:
        print(f"worst spur with correction (capture): {worst_rtl[0]:.2f} dBc at freq {worst_rtl[1]:08x}")
        print(f"worst spur of plain 10-bit truncation (model): {worst_plain[0]:.2f} dBc at freq "
              f"{worst_plain[1]:08x}, limit {SPUR_LIMIT_DBC} dBc")
    for failure in failures[:20]:
        print(f"FAIL: {failure}")
    print(f"{0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
