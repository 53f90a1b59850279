#!/usr/bin/env python3
"""Build the stimulus and expected results of the integrator and discriminator testbench."""

import argparse
import json
import math
import pathlib
import re
import sys
from dataclasses import dataclass, field
from typing import Optional

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import aq_signal as model  # noqa: E402

NUM_QUBITS = 4
DDC_DEPTH = 4
INTEG_DEPTH = 5
DISC_DEPTH = 5
KERNEL_DEPTH = model.KERNEL_DEPTH
PACKAGE = (pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "aq_pkg.sv").read_text()


def package_width(name):
    return int(re.search(rf"localparam int unsigned {name} = (\d+);", PACKAGE).group(1))


# Measurement tag: shelved, herald, shot bits and measure index; the window tag adds four flags and
# the kernel index above it
TAG_BITS = 2 + package_width("SHOT_TAG_WIDTH") + package_width("MEAS_INDEX_WIDTH")
SHELVED_BIT = TAG_BITS - 1
INDEX_BITS = package_width("KERNEL_ADDR_WIDTH")
IN_WINDOW_BIT = TAG_BITS + INDEX_BITS + 3
RESTART_GAP = 8
READBACKS = 8


def to_unsigned(value, bits):
    return int(value) & ((1 << bits) - 1)


def pack_tag(in_window, first, last, fault, index, meas):
    return ((int(in_window) << IN_WINDOW_BIT) | (int(first) << (IN_WINDOW_BIT - 1))
            | (int(last) << (IN_WINDOW_BIT - 2)) | (int(fault) << (IN_WINDOW_BIT - 3))
            | ((int(index) & ((1 << INDEX_BITS) - 1)) << TAG_BITS) | (int(meas) & ((1 << TAG_BITS) - 1)))


def pack_sample(i18, q18):
    return (to_unsigned(q18, model.DDC_WIDTH) << model.DDC_WIDTH) | to_unsigned(i18, model.DDC_WIDTH)


@dataclass
class Window:
    """One window of decimated samples for one qubit, with what the double model says about it."""
    i18: np.ndarray
    q18: np.ndarray
    fault: np.ndarray
    kind: str
    gap: int = 0
    flush_sample: Optional[int] = None  # flush in the cycle this sample would arrive
    flush_after: Optional[int] = None   # flush this many cycles after the last sample
    ideal_i18: Optional[np.ndarray] = None
    ideal_q18: Optional[np.ndarray] = None
    truth: Optional[int] = None
    shelved: bool = False


@dataclass
class Config:
    shift: int = 0
    coef_a: tuple = (0, 0, 0)
    coef_b: tuple = (0, 0, 0)
    coef_c: tuple = (0, 0, 0)
    threshold: int = 0
    # Reported class of each physical class in a shelved window, the register's reset map
    shelve_map: tuple = (0, 1, 1, 3)


@dataclass
class Bench:
    rng: np.random.Generator
    lines: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    windows: list = field(default_factory=list)
    cycle: int = 0
    kernel_i: np.ndarray = field(default_factory=lambda: np.zeros((NUM_QUBITS, KERNEL_DEPTH), np.int64))
    kernel_q: np.ndarray = field(default_factory=lambda: np.zeros((NUM_QUBITS, KERNEL_DEPTH), np.int64))
    configs: list = field(default_factory=lambda: [Config() for _ in range(NUM_QUBITS)])
    next_tag: int = 0

    def meas_tag(self):
        self.next_tag = (self.next_tag + 1 + int(self.rng.integers(0, 7))) % (1 << SHELVED_BIT)
        return self.next_tag

    # Stimulus lines

    def emit_config(self, qubit, config):
        self.configs[qubit] = config
        shelve_map = sum(int(reported) << (2 * physical) for physical, reported in enumerate(config.shelve_map))
        values = [qubit, config.shift, *config.coef_a, *config.coef_b, *config.coef_c, config.threshold,
                  shelve_map]
        self.lines.append("c " + " ".join(str(int(v)) for v in values))

    def emit_cycles(self, count, host=None, flush=None, ktag=None, tag=None, sample=None):
        """Append `count` cycle lines. Unset fields idle with junk in every don't-care bit."""
        rng = self.rng
        if host is None:
            host = np.zeros((count, 4), np.int64)
        if flush is None:
            flush = np.zeros(count, np.int64)
        # Tags outside a window carry random fields with in_window low
        junk = rng.integers(0, 1 << IN_WINDOW_BIT, (count, NUM_QUBITS))
        ktag = junk if ktag is None else np.where(ktag >> IN_WINDOW_BIT & 1, ktag, ktag | junk)
        junk = rng.integers(0, 1 << IN_WINDOW_BIT, (count, NUM_QUBITS))
        tag = junk if tag is None else np.where(tag >> IN_WINDOW_BIT & 1, tag, tag | junk)
        random_samples = rng.integers(0, 1 << 36, (count, NUM_QUBITS), dtype=np.int64)
        sample = random_samples if sample is None else np.where(sample < 0, random_samples, sample)
        for row in range(count):
            fields = [f"{int(flush[row]):x}", f"{int(host[row, 0]):x}", f"{int(host[row, 1]):x}",
                      f"{int(host[row, 2]):x}", f"{int(host[row, 3]):x}"]
            for qubit in range(NUM_QUBITS):
                fields.append(f"{int(ktag[row, qubit]):x} {int(tag[row, qubit]):x} {int(sample[row, qubit]):x}")
            self.lines.append("x " + " ".join(fields))
        self.cycle += count

    def kernel_accesses(self, qubits, kernel_i, kernel_q):
        """Host port rows that write whole kernels and then read a few words back.

        A read carries the expected word in its data field and is followed by three idle cycles, the
        time it has to answer.
        """
        rows = []
        for qubit in qubits:
            for address in range(KERNEL_DEPTH):
                word = (to_unsigned(kernel_q[qubit][address], 16) << 16) | to_unsigned(kernel_i[qubit][address], 16)
                rows.append((1 << qubit, 1, address, word))
        for qubit in qubits:
            for address in self.rng.choice(KERNEL_DEPTH, READBACKS, replace=False):
                word = (to_unsigned(kernel_q[qubit][address], 16) << 16) | to_unsigned(kernel_i[qubit][address], 16)
                rows.append((1 << qubit, 0, int(address), word))
                rows.extend([(0, 0, int(self.rng.integers(0, KERNEL_DEPTH)), 0)] * 3)
        return np.array(rows, np.int64)

    def load_kernels(self, qubits, kernel_i, kernel_q):
        """Load kernels while every qubit is idle."""
        rows = self.kernel_accesses(qubits, kernel_i, kernel_q)
        for qubit in qubits:
            self.kernel_i[qubit] = kernel_i[qubit]
            self.kernel_q[qubit] = kernel_q[qubit]
        self.emit_cycles(len(rows), host=rows)

    # One phase of windows

    def run_phase(self, phase, schedule, double_source, host=None):
        """Stream every qubit's windows back to back and record what must come out.

        schedule[q] is (offset, windows) of qubit q, its first window starting `offset` cycles into
        the phase. double_source names where the double-precision reference of the windows comes
        from. host holds host port rows sent from the start of the phase, for qubits left idle.
        """
        starts = {}
        length = 0
        for qubit, (offset, windows) in schedule.items():
            cycle = offset
            starts[qubit] = []
            for window in windows:
                cycle += window.gap
                starts[qubit].append(cycle)
                # A window cut by a halt ends at the halt
                cycle += len(window.i18) if window.flush_sample is None else window.flush_sample
            length = max(length, cycle + INTEG_DEPTH + DISC_DEPTH + 4)
        if host is not None:
            length = max(length, len(host) + 4)

        base = self.cycle
        flush = np.zeros(length, np.int64)
        ktag = np.zeros((length, NUM_QUBITS), np.int64)
        tag = np.zeros((length, NUM_QUBITS), np.int64)
        sample = np.full((length, NUM_QUBITS), -1, np.int64)

        for qubit, (_, windows) in schedule.items():
            config = self.configs[qubit]
            for window, start in zip(windows, starts[qubit]):
                count = len(window.i18)
                meas = self.meas_tag() | (int(window.shelved) << SHELVED_BIT)
                last = start + count - 1
                flush_cycle = None
                if window.flush_sample is not None:
                    flush_cycle = start + window.flush_sample
                elif window.flush_after is not None:
                    flush_cycle = last + window.flush_after

                for n in range(count):
                    cycle = start + n
                    if flush_cycle is not None and cycle >= flush_cycle:
                        break
                    tag[cycle, qubit] = pack_tag(1, n == 0, n == count - 1, window.fault[n], n, meas)
                    sample[cycle, qubit] = pack_sample(window.i18[n], window.q18[n])
                for n in range(count):
                    cycle = start + n - DDC_DEPTH
                    if cycle < 0:
                        raise ValueError("window starts before its kernel tag can be sent")
                    if flush_cycle is not None and cycle >= flush_cycle:
                        break
                    ktag[cycle, qubit] = pack_tag(1, n == 0, n == count - 1, window.fault[n], n, meas)
                if flush_cycle is not None:
                    flush[flush_cycle] |= 1 << qubit

                # Integer model
                i_value, q_value = model.integrate(window.i18, window.q18, self.kernel_i[qubit],
                                                   self.kernel_q[qubit], config.shift)
                vote = model.votes(i_value, q_value, config.coef_a, config.coef_b, config.coef_c,
                                   config.threshold)
                physical = model.decide(*vote)
                state = config.shelve_map[physical] if window.shelved else physical
                fault = bool(np.any(window.fault))

                # Double-precision model
                ideal_i18 = window.i18 if window.ideal_i18 is None else window.ideal_i18
                ideal_q18 = window.q18 if window.ideal_q18 is None else window.ideal_q18
                double_i, double_q = model.integrate_ideal(ideal_i18, ideal_q18, self.kernel_i[qubit],
                                                           self.kernel_q[qubit], config.shift)
                raw_i, raw_q = model.integrate_ideal(ideal_i18, ideal_q18, self.kernel_i[qubit],
                                                     self.kernel_q[qubit], config.shift, rounded=False)
                double_state = model.discriminate(double_i, double_q, config.coef_a, config.coef_b,
                                                  config.coef_c, config.threshold)
                if window.shelved:
                    double_state = config.shelve_map[double_state]
                distance = model.boundary_distance(double_i, double_q, config.coef_a, config.coef_b,
                                                   config.coef_c, config.threshold)
                exact_acc = model.accumulate(window.i18, window.q18, self.kernel_i[qubit],
                                             self.kernel_q[qubit])

                integ_cycle = base + last + INTEG_DEPTH
                disc_cycle = integ_cycle + DISC_DEPTH
                integ_out = flush_cycle is None or base + flush_cycle >= integ_cycle
                disc_out = flush_cycle is None or base + flush_cycle >= disc_cycle
                if integ_out:
                    self.expected.append((0, qubit, integ_cycle, i_value, q_value, fault, meas, 0, 0,
                                          count))
                if disc_out:
                    self.expected.append((1, qubit, disc_cycle, i_value, q_value, fault, meas, state,
                                          physical, count))

                shift = min(config.shift, model.MAX_SHIFT)
                self.windows.append({
                    "phase": phase, "kind": window.kind, "qubit": qubit, "length": count,
                    "first_cycle": base + start, "integ_cycle": integ_cycle, "disc_cycle": disc_cycle,
                    "integ_out": integ_out, "disc_out": disc_out,
                    "flush_cycle": None if flush_cycle is None else base + flush_cycle,
                    "shift": config.shift, "tag": meas, "fault": fault,
                    "fault_last_only": bool(window.fault[-1] and not np.any(window.fault[:-1])),
                    "i": i_value, "q": q_value, "acc_i": exact_acc[0], "acc_q": exact_acc[1],
                    "tie_i": shift > 0 and exact_acc[0] % (1 << shift) == 1 << (shift - 1),
                    "tie_q": shift > 0 and exact_acc[1] % (1 << shift) == 1 << (shift - 1),
                    "votes": [int(v) for v in vote], "state": state, "physical": physical,
                    "shelved": window.shelved,
                    "map_moves": config.shelve_map[physical] != physical,
                    "double_source": double_source, "double_i": double_i, "double_q": double_q,
                    "double_raw": [raw_i, raw_q],
                    "double_state": double_state, "distance": [float(d) for d in distance],
                    "coef": [list(config.coef_a), list(config.coef_b), list(config.coef_c), config.threshold],
                    "truth": window.truth,
                })

        rows = np.zeros((length, 4), np.int64)
        if host is not None:
            rows[:len(host)] = host
        self.emit_cycles(length, host=rows, flush=flush, ktag=ktag, tag=tag, sample=sample)


# Readout traces

def readout_tones(rng, count):
    tones = []
    spacing = np.linspace(0.03, 0.17, count) + rng.uniform(-0.008, 0.008, count)
    for number in range(count):
        freq = int(spacing[number] * 2**32) & model.PHASE_MASK
        amplitude = rng.uniform(120, 220)
        angle = rng.uniform(0, 2 * np.pi)
        points = (amplitude * np.exp(1j * angle),
                  amplitude * 0.9 * np.exp(1j * (angle + rng.uniform(1.6, 2.4))),
                  amplitude * 0.8 * np.exp(1j * (angle - rng.uniform(1.8, 2.6))))
        tones.append(model.ReadoutTone(freq=freq, points=points, phase=int(rng.integers(0, 1 << 32))))
    return tones


def trace_windows(bench, tones, lengths, gaps, offsets, rotation, noise, t1, ring, kinds,
                  fault_last=(), amplitude_scale=1.0):
    """Windows cut from one synthetic feedline trace, one list per qubit, with their ideal samples."""
    rng = bench.rng
    measurements = []
    layout = {}
    for qubit in range(NUM_QUBITS):
        cycle = offsets[qubit]
        layout[qubit] = []
        for number, length in enumerate(lengths[qubit]):
            cycle += gaps[qubit][number]
            state = int(rng.choice([model.GROUND, model.EXCITED, model.LEAKAGE], p=[0.45, 0.45, 0.10]))
            layout[qubit].append((cycle, length, state, len(measurements)))
            measurements.append(model.Measurement(qubit, cycle, length, state))
            cycle += length

    nwords = max(m.first + m.length for m in measurements) + 8
    scaled = [model.ReadoutTone(t.freq, tuple(p * amplitude_scale for p in t.points), t.phase) for t in tones]
    trace = model.make_feedline_trace(nwords, scaled, measurements, rotation=rotation, noise=noise,
                                      t1=t1, ring=ring, rng=rng)

    # Converter faults on the last word of chosen windows
    for qubit, number in fault_last:
        first, length, _, _ = layout[qubit][number]
        trace.valid[first + length - 1] = False
    aligned, fault = model.align(trace.raw, rotation, trace.valid, trace.overrange)

    windows = {}
    for qubit in range(NUM_QUBITS):
        windows[qubit] = []
        for number, (first, length, state, index) in enumerate(layout[qubit]):
            words = aligned[first:first + length]
            i18, q18 = model.ddc(words, tones[qubit].freq, tones[qubit].phase)
            ideal_i18, ideal_q18 = model.ddc_ideal(words, tones[qubit].freq, tones[qubit].phase)
            windows[qubit].append(Window(
                i18=i18, q18=q18, fault=fault[first:first + length].copy(), kind=kinds,
                gap=gaps[qubit][number], ideal_i18=ideal_i18, ideal_q18=ideal_q18,
                truth=trace.final_state[index]))
    return windows


def expected_centres(tone, kernel_i, kernel_q, length, shift, ring):
    """Integrated I/Q of the three noiseless responses for a window of `length` words."""
    centres = []
    samples = np.arange(length * 4, dtype=np.float64)
    profile = 1.0 - np.exp(-samples / ring) if ring > 0 else np.ones(length * 4)
    weight = profile.reshape(length, 4).mean(axis=1)
    for point in tone.points:
        base = 32.0 * point * weight
        acc = np.sum(base * (kernel_i[:length] + 1j * kernel_q[:length]))
        centres.append(acc / 2.0**shift)
    return centres


def readout_phase(bench, phase, tones, ring):
    """Matched kernels at the operating shift, boundaries between the expected state centres."""
    rng = bench.rng
    lengths, gaps = {}, {}
    for qubit in range(NUM_QUBITS):
        choice = [int(v) for v in rng.integers(4, 1025, 6)]
        if phase == 0:
            choice[:2] = [model.MAX_WINDOW, model.MIN_WINDOW]
        lengths[qubit] = choice
        gaps[qubit] = [0 if rng.random() < 0.7 else int(rng.integers(1, 4)) for _ in choice]
    offsets = [DDC_DEPTH + qubit for qubit in range(NUM_QUBITS)]

    kernel_i = bench.kernel_i.copy()
    kernel_q = bench.kernel_q.copy()
    for qubit in range(NUM_QUBITS):
        kernel_i[qubit], kernel_q[qubit] = model.matched_kernel(tones[qubit], KERNEL_DEPTH,
                                                                peak=16384, ring=ring)

    # Operating shift: the longest window's centres fit in 16 bits
    typical = int(np.median([v for values in lengths.values() for v in values]))
    for qubit in range(NUM_QUBITS):
        largest = max(abs(c) for c in expected_centres(tones[qubit], kernel_i[qubit], kernel_q[qubit],
                                                      max(lengths[qubit]), 0, ring))
        shift = max(0, math.ceil(math.log2(largest)) - 15)
        centres = expected_centres(tones[qubit], kernel_i[qubit], kernel_q[qubit], typical, shift, ring)
        coef_a, coef_b, coef_c, threshold = model.fit_boundaries(centres, coef_bits=int(rng.integers(10, 16)))
        bench.emit_config(qubit, Config(shift, coef_a, coef_b, coef_c, threshold))
    bench.load_kernels(range(NUM_QUBITS), kernel_i, kernel_q)

    fault_last = [(qubit, int(rng.integers(0, 6))) for qubit in range(NUM_QUBITS) if rng.random() < 0.75]
    windows = trace_windows(bench, tones, lengths, gaps, offsets, rotation=int(rng.integers(0, 4)),
                            noise=40.0, t1=30000.0, ring=ring, kinds="readout", fault_last=fault_last)
    bench.run_phase(phase, {q: (offsets[q], windows[q]) for q in range(NUM_QUBITS)}, "ideal_lo")


def shift_phase(bench, phase, tones, shifts, reload):
    """Full-scale traces and kernels with one shift per qubit, for saturation and every shift value."""
    rng = bench.rng
    if reload:
        kernel_i = rng.integers(20000, 32768, (NUM_QUBITS, KERNEL_DEPTH))
        kernel_q = rng.integers(-32768, 32768, (NUM_QUBITS, KERNEL_DEPTH))
        kernel_i[:, :8] = 32767
        kernel_q[:, :8] = -32768
        signs = np.array([1, -1, 1, -1])[:, None]
        bench.load_kernels(range(NUM_QUBITS), kernel_i * signs, kernel_q)
    for qubit in range(NUM_QUBITS):
        coef = tuple(int(v) for v in rng.integers(-32768, 32768, 9))
        bench.emit_config(qubit, Config(shifts[qubit], coef[0:3], coef[3:6], coef[6:9],
                                        int(rng.integers(0, 32))))

    lengths = {q: [int(v) for v in rng.choice([4, 64, 300, 1024], 3, replace=False)] for q in range(NUM_QUBITS)}
    gaps = {q: [0, 0, 0] for q in range(NUM_QUBITS)}
    offsets = [DDC_DEPTH + 2 * qubit for qubit in range(NUM_QUBITS)]
    windows = trace_windows(bench, tones, lengths, gaps, offsets, rotation=int(rng.integers(0, 4)),
                            noise=20.0, t1=None, ring=0.0, kinds="fullscale", amplitude_scale=14.0)
    bench.run_phase(phase, {q: (offsets[q], windows[q]) for q in range(NUM_QUBITS)}, "ideal_lo")


# Constructed windows

def split_value(target, weight, slots):
    """Samples s with weight * sum(s[:slots]) + remainder hitting target, each within 18 bits."""
    high = int(round(target / weight))
    remainder = target - high * weight
    parts = []
    for _ in range(slots):
        part = max(-(1 << 17), min((1 << 17) - 1, high))
        parts.append(part)
        high -= part
    if high != 0:
        raise ValueError("target out of reach")
    return parts, remainder


def tie_phase(bench, phase):
    """Windows whose sums land exactly half way between two results, both signs, many shifts."""
    rng = bench.rng
    weight = 1 << 14
    kernel_i = np.full((NUM_QUBITS, KERNEL_DEPTH), weight, np.int64)
    kernel_i[:, 0] = 1
    kernel_q = np.zeros((NUM_QUBITS, KERNEL_DEPTH), np.int64)
    bench.load_kernels(range(NUM_QUBITS), kernel_i, kernel_q)

    schedule = {}
    shifts = [1, 7, 16, 23, 30, 35, 38, 41]
    for qubit in range(NUM_QUBITS):
        shift = shifts[qubit * 2 + (phase % 2)]
        bench.emit_config(qubit, Config(shift, (1, 0, -1), (0, 1, 1), (0, 0, 0), 0))
        windows = []
        for number in range(6):
            needed = (1 << max(0, shift - 32)) + 2
            length = 1024 if shift >= 36 else int(rng.integers(max(4, needed), max(5, needed) + 40))
            limit = (length - 1) * ((1 << 17) - 1) * weight
            sign = 1 if number % 2 == 0 else -1
            values = []
            for _ in range(2):
                odd = 2 * int(rng.integers(0, max(1, min((limit >> shift) - 1, 1 << 20)))) + 1
                target = sign * odd * (1 << (shift - 1))
                parts, remainder = split_value(target, weight, length - 1)
                values.append([remainder] + parts)
                sign = -sign
            i18 = np.array(values[0], np.int64)
            q18 = np.array(values[1], np.int64)
            windows.append(Window(i18=i18, q18=q18, fault=np.zeros(length, bool), kind="tie",
                                  gap=int(rng.integers(0, 2))))
        # Most negative sample and weight once
        extreme = np.full(4, -(1 << 17), np.int64)
        windows.append(Window(i18=extreme, q18=extreme.copy(), fault=np.zeros(4, bool), kind="extreme"))
        schedule[qubit] = (DDC_DEPTH + qubit, windows)
    bench.run_phase(phase, schedule, "same_samples")


def solve_line(a, b, target, centre, limit):
    """Integer (I, Q) on a*I + b*Q = target near `centre` within +-limit, or None."""
    old_r, r, old_s, s, old_t, t = a, b, 1, 0, 0, 1
    while r != 0:
        quotient = old_r // r
        old_r, r = r, old_r - quotient * r
        old_s, s = s, old_s - quotient * s
        old_t, t = t, old_t - quotient * t
    if old_r < 0:
        old_r, old_s, old_t = -old_r, -old_s, -old_t
    s, t, g = old_s, old_t, old_r
    if g == 0 or target % g:
        return None
    i0, q0 = s * (target // g), t * (target // g)
    step_i, step_q = b // g, -a // g
    norm = step_i * step_i + step_q * step_q
    k = round(((centre.real - i0) * step_i + (centre.imag - q0) * step_q) / norm) if norm else 0
    i_value, q_value = i0 + k * step_i, q0 + k * step_q
    if abs(i_value) > limit or abs(q_value) > limit:
        return None
    return i_value, q_value


def point_window(bench, i_value, q_value, kind, scale):
    """Window whose result is exactly (I, Q) with the two-tap kernel [scale, 1]."""
    rng = bench.rng
    length = int(rng.integers(4, 9))
    i18 = rng.integers(-(1 << 17), 1 << 17, length)
    q18 = rng.integers(-(1 << 17), 1 << 17, length)
    i18[0] = int(round(i_value / scale))
    q18[0] = int(round(q_value / scale))
    i18[1] = i_value - scale * i18[0]
    q18[1] = q_value - scale * q18[0]
    return Window(i18=i18, q18=q18, fault=np.zeros(length, bool), kind=kind, gap=int(rng.integers(0, 3)))


def boundary_config(rng, centres, coef_bits, opening):
    """Bisectors of the three centres as 16-bit coefficients, each line moved by `opening` LSBs.

    The threshold shift is the smallest that keeps every c within 15 bits. a and b are made coprime
    so that every line holds integer points.
    """
    pairs = ((model.GROUND, model.EXCITED), (model.EXCITED, model.LEAKAGE), (model.GROUND, model.LEAKAGE))
    lines = []
    for (low, high), move in zip(pairs, opening):
        normal = centres[high] - centres[low]
        middle = (centres[high] + centres[low]) / 2
        scale = ((1 << coef_bits) - 1) / max(abs(normal.real), abs(normal.imag))
        coef_a = int(round(normal.real * scale))
        coef_b = int(round(normal.imag * scale))
        while math.gcd(coef_a, coef_b) != 1:
            coef_b += 1 if coef_b < 32767 else -1
        offset = coef_a * middle.real + coef_b * middle.imag + move * math.hypot(coef_a, coef_b)
        lines.append((coef_a, coef_b, offset))
    largest = max(abs(line[2]) for line in lines)
    threshold = max(0, math.ceil(math.log2(largest + 1)) - 15)
    if threshold > 31:
        return None
    coef_c = tuple(int(np.clip(round(line[2] / 2.0**threshold), -32768, 32767)) for line in lines)
    return Config(0, tuple(line[0] for line in lines), tuple(line[1] for line in lines), coef_c, threshold)


def line_crossing(config, first, second):
    a1, b1, a2, b2 = config.coef_a[first], config.coef_b[first], config.coef_a[second], config.coef_b[second]
    c1 = config.coef_c[first] * 2.0**config.threshold
    c2 = config.coef_c[second] * 2.0**config.threshold
    det = a1 * b2 - a2 * b1
    if det == 0:
        return None
    return complex((c1 * b2 - c2 * b1) / det, (a1 * c2 - a2 * c1) / det)


def discriminator_phase(bench, phase, shelve=False):
    """Boundaries around three centres with an open middle triangle, points on and around every line.

    With shelve set, every qubit gets a map that moves every class, and every other window is shelved.
    """
    rng = bench.rng
    scale = 32767
    kernel_i = np.zeros((NUM_QUBITS, KERNEL_DEPTH), np.int64)
    kernel_q = np.zeros((NUM_QUBITS, KERNEL_DEPTH), np.int64)
    kernel_i[:, 0], kernel_i[:, 1] = scale, 1
    bench.load_kernels(range(NUM_QUBITS), kernel_i, kernel_q)

    limit = scale * ((1 << 17) - 1)
    schedule = {}
    for qubit in range(NUM_QUBITS):
        # Centre spread and coefficient size picked per qubit so the threshold shift spans 0..31
        while True:
            span = 2.0 ** rng.uniform(6, 31)
            centres = [complex(*rng.uniform(-span, span, 2)) for _ in range(3)]
            radius = max(abs(c - sum(centres) / 3) for c in centres)
            opening = rng.choice([-1, 1], 3) * 0.2 * radius
            config = boundary_config(rng, centres, int(rng.integers(2, 16)), opening)
            if config is not None:
                break
        if shelve:
            turn = 1 + qubit % 3
            config.shelve_map = tuple((physical + turn) % 4 for physical in range(4))
        bench.emit_config(qubit, config)

        middle = sum(centres) / 3
        windows = []
        in_range = (1 << 31) - 1
        for k in range(3):
            target = config.coef_c[k] << config.threshold
            for offset, kind in ((0, "on_boundary"), (-1, "below_boundary"), (1, "above_boundary")):
                point = solve_line(config.coef_a[k], config.coef_b[k], target + offset, middle, in_range)
                if point is not None:
                    windows.append(point_window(bench, point[0], point[1], kind, scale))

        # Centres, the middle triangle, a ring around it and far points that saturate
        corners = [line_crossing(config, 0, 1), line_crossing(config, 1, 2), line_crossing(config, 0, 2)]
        if all(corner is not None for corner in corners):
            centroid = sum(corners) / 3
            if abs(centroid.real) < limit and abs(centroid.imag) < limit:
                windows.append(point_window(bench, int(round(centroid.real)), int(round(centroid.imag)),
                                            "triangle", scale))
        for centre in centres + [middle]:
            windows.append(point_window(bench, int(centre.real), int(centre.imag), "centre", scale))
        for angle in np.linspace(0, 2 * np.pi, 12, endpoint=False):
            for factor in (0.05, 0.3, 1.5):
                point = middle + factor * radius * np.exp(1j * angle)
                point = complex(np.clip(point.real, -limit, limit), np.clip(point.imag, -limit, limit))
                windows.append(point_window(bench, int(point.real), int(point.imag), "ring", scale))
        for _ in range(3):
            far = rng.choice([-1, 1], 2) * limit
            windows.append(point_window(bench, int(far[0]), int(far[1]), "saturated", scale))
        order = rng.permutation(len(windows))
        windows = [windows[n] for n in order]
        if shelve:
            for window in windows[::2]:
                window.shelved = True
        schedule[qubit] = (DDC_DEPTH + qubit, windows)
    bench.run_phase(phase, schedule, "same_samples")


def flush_phase(bench, phase, tones, ring):
    """Halts in mid-window, after the last sample and inside the discriminator, each followed by a clean window."""
    rng = bench.rng
    lengths = {q: [int(v) for v in rng.integers(8, 200, 6)] for q in range(NUM_QUBITS)}
    gaps = {q: [0] * 6 for q in range(NUM_QUBITS)}
    offsets = [DDC_DEPTH + 3 * qubit for qubit in range(NUM_QUBITS)]
    windows = trace_windows(bench, tones, lengths, gaps, offsets, rotation=0, noise=40.0, t1=None,
                            ring=ring, kinds="readout")

    # Flush in mid-window, one cycle before the integrator result, in its cycle, one cycle before
    # the discriminator result, and two cycles after the last sample
    plans = [None, INTEG_DEPTH - 1, INTEG_DEPTH, INTEG_DEPTH + DISC_DEPTH - 1, 2]
    for qubit in range(NUM_QUBITS):
        chosen = [1, 3] if qubit % 2 == 0 else [2, 4]
        for number, plan in zip(chosen, [plans[qubit % len(plans)], plans[(qubit + 2) % len(plans)]]):
            window = windows[qubit][number]
            window.kind = "flushed"
            following = windows[qubit][number + 1]
            if plan is None:
                window.flush_sample = int(rng.integers(1, len(window.i18) - 1))
                following.gap = RESTART_GAP
            else:
                window.flush_after = plan
                following.gap = plan + RESTART_GAP
    bench.run_phase(phase, {q: (offsets[q], windows[q]) for q in range(NUM_QUBITS)}, "ideal_lo")


def short_phase(bench, phase, tones, ring):
    """Back-to-back windows of the minimum length, one result every four cycles per qubit.

    The last qubit sits idle and gets a new kernel through the host port while the others stream.
    """
    rng = bench.rng
    lengths = {q: [4] * 24 + [5, 6, 7, 1024] for q in range(NUM_QUBITS)}
    gaps = {q: [0] * 28 for q in range(NUM_QUBITS)}
    offsets = [DDC_DEPTH + qubit for qubit in range(NUM_QUBITS)]
    windows = trace_windows(bench, tones, lengths, gaps, offsets, rotation=int(rng.integers(1, 4)),
                            noise=40.0, t1=None, ring=ring, kinds="short",
                            fault_last=[(q, 3 + q) for q in range(NUM_QUBITS)])

    idle = NUM_QUBITS - 1
    kernel_i = bench.kernel_i.copy()
    kernel_q = bench.kernel_q.copy()
    kernel_i[idle], kernel_q[idle] = model.matched_kernel(tones[idle], KERNEL_DEPTH, peak=-12000, ring=ring)
    host = bench.kernel_accesses([idle], kernel_i, kernel_q)
    bench.run_phase(phase, {q: (offsets[q], windows[q]) for q in range(idle)}, "ideal_lo", host=host)
    bench.kernel_i[idle] = kernel_i[idle]
    bench.kernel_q[idle] = kernel_q[idle]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/model/accuracy")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bench = Bench(rng=rng)
    tones = readout_tones(rng, NUM_QUBITS)
    ring = 120.0
    phase = 0

    bench.emit_cycles(4)
    for _ in range(3):
        readout_phase(bench, phase, tones, ring)
        phase += 1
    short_phase(bench, phase, tones, ring)
    phase += 1
    flush_phase(bench, phase, tones, ring)
    phase += 1

    # Shifts 0..63, four per phase, kernel loaded once
    values = list(range(64))
    for group in range(16):
        shift_phase(bench, phase, tones, values[group::16], reload=group == 0)
        phase += 1
    for _ in range(2):
        tie_phase(bench, phase)
        phase += 1
    for _ in range(3):
        discriminator_phase(bench, phase)
        phase += 1
    discriminator_phase(bench, phase, shelve=True)
    phase += 1

    # A capture left from an older stimulus must not be checked against this one
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for stale in out.glob("capture*.txt"):
        stale.unlink()
    (out / "stimulus.txt").write_text("\n".join(bench.lines) + "\n")
    bench.expected.sort(key=lambda row: (row[2], row[0], row[1]))
    with (out / "expected.txt").open("w") as handle:
        for unit, qubit, cycle, i_value, q_value, fault, meas, state, physical, length in bench.expected:
            handle.write(f"{unit} {qubit} {cycle} {to_unsigned(i_value, 32):x} {to_unsigned(q_value, 32):x} "
                         f"{int(fault)} {meas:x} {state} {physical} {length}\n")
    (out / "windows.json").write_text(json.dumps({"num_qubits": NUM_QUBITS, "cycles": bench.cycle,
                                                  "windows": bench.windows}, default=float))
    print(f"{len(bench.windows)} windows in {phase} phases, {bench.cycle} cycles, "
          f"{len(bench.expected)} expected results, written to {out}")


if __name__ == "__main__":
    main()
