"""Reference model of the readout signal path, bit-exact and in double precision.

Integer model (matches the hardware bit for bit)
    nco_table()                                   quarter-wave sine table T[0..255]
    nco_phases(freq, phase, nwords)               32-bit phase of every sample, shape (nwords, 4)
    nco_lo(freq, phase, nwords, correct=True)     (lo_cos, lo_sin), shape (nwords, 4), int64
    align(raw, rotation, valid, overrange)        (aligned (N, 4), fault (N,)) per port word
    mix(aligned, lo_cos, lo_sin)                  (i18, q18) of each word
    ddc(aligned, freq, phase)                     (i18, q18) of a window's words, NCO restarted
    window_samples(aligned, fault, first, length, freq, phase)
                                                  (i18, q18, fault) of one window
    integrate(i18, q18, kernel_i, kernel_q, shift)
                                                  (I, Q) after rounding and sat32, Python ints
    votes(i, q, coef_a, coef_b, coef_c, threshold_shift)
                                                  (v0, v1, v2)
    decide(v0, v1, v2)                            state code (GROUND, EXCITED, LEAKAGE, AMBIGUOUS)
    discriminate(i, q, coef_a, coef_b, coef_c, threshold_shift)
                                                  state code
    measure(aligned, fault, first, config)        MeasureResult of one window

Double-precision model (ideal LO, exact arithmetic between the two rounding points)
    nco_lo_ideal(freq, phase, nwords)             (cos, sin) * 32767 as float64
    ddc_ideal(aligned, freq, phase)               (i18, q18) float64, with the 18-bit rounding
    integrate_ideal(i18, q18, kernel_i, kernel_q, shift, rounded=True)
                                                  (I, Q) float64
    boundary_distance(i, q, coef_a, coef_b, coef_c, threshold_shift)
                                                  distance to each boundary line, in I/Q LSBs

Synthetic readout
    ReadoutTone, Measurement                      qubit response and window description
    make_feedline_trace(nwords, tones, measurements, ...)
                                                  FeedlineTrace with raw words, flags and truth
    matched_kernel(tone, length, ...)             16-bit kernel for a tone
    fit_boundaries(centres, threshold_shift=None) (a, b, c, t) of the boundaries between state centres

Arrays are NumPy int64 unless stated. Phases, frequency words and offsets are unsigned 32-bit integers.
"""

from __future__ import annotations

import math
from dataclasses import dataclass, field
from typing import Optional, Sequence

import numpy as np

# Widths and constants
SAMPLES_PER_WORD = 4
ADC_WIDTH = 12
ADC_MIN = -(1 << (ADC_WIDTH - 1))
ADC_MAX = (1 << (ADC_WIDTH - 1)) - 1
PHASE_WIDTH = 32
PHASE_MASK = (1 << PHASE_WIDTH) - 1
TABLE_DEPTH = 256
LO_AMPLITUDE = 32767
LO_MAX = 32767
CORRECTION_GAIN = 25736
DDC_WIDTH = 18
DDC_ROUND_SHIFT = 11
KERNEL_DEPTH = 1024
WEIGHT_WIDTH = 16
IQ_WIDTH = 32
IQ_MIN = -(1 << (IQ_WIDTH - 1))
IQ_MAX = (1 << (IQ_WIDTH - 1)) - 1
MAX_SHIFT = 47
NUM_BOUNDARIES = 3
MIN_WINDOW = 4
MAX_WINDOW = 1024

GROUND = 0
EXCITED = 1
LEAKAGE = 2
AMBIGUOUS = 3
STATE_NAMES = ("ground", "excited", "leakage", "ambiguous")

# Vote table indexed by v0 + 2 * v1 + 4 * v2
_DECISION = (GROUND, EXCITED, GROUND, AMBIGUOUS, AMBIGUOUS, EXCITED, LEAKAGE, LEAKAGE)


# NCO

def nco_table() -> np.ndarray:
    """Quarter-wave table T[j] = floor(32767 * sin(2*pi*(j + 0.5) / 1024) + 0.5), j = 0..255."""
    index = np.arange(TABLE_DEPTH, dtype=np.float64)
    return np.floor(LO_AMPLITUDE * np.sin(2.0 * np.pi * (index + 0.5) / 1024.0) + 0.5).astype(np.int64)


_TABLE = nco_table()


def nco_phases(freq: int, phase: int, nwords: int) -> np.ndarray:
    """Phase theta(n, k) = (P + (4n + k) * F) mod 2**32 of each sample, shape (nwords, 4), int64.

    The phase restarts at P with every window, so n counts words from the window start.
    """
    count = np.arange(nwords * SAMPLES_PER_WORD, dtype=np.uint64)
    # uint64 wraps at 2**64, a multiple of 2**32, so the masked product is exact
    theta = (np.uint64(phase & PHASE_MASK) + count * np.uint64(freq & PHASE_MASK)) & np.uint64(PHASE_MASK)
    return theta.astype(np.int64).reshape(nwords, SAMPLES_PER_WORD)


def table_sine(p: np.ndarray) -> np.ndarray:
    """S(p) of the 10-bit table address p (0..1023), built from the quarter-wave table."""
    p = np.asarray(p, dtype=np.int64) & 1023
    quadrant = p >> 8
    index = p & 255
    mirrored = (quadrant & 1) == 1
    value = _TABLE[np.where(mirrored, 255 - index, index)]
    return np.where(quadrant >= 2, -value, value)


def table_cosine(p: np.ndarray) -> np.ndarray:
    """C(p) = S((p + 256) mod 1024)."""
    return table_sine((np.asarray(p, dtype=np.int64) + 256) & 1023)


def sat16(value: np.ndarray) -> np.ndarray:
    """Clamp to -32767..32767."""
    return np.clip(value, -LO_MAX, LO_MAX)


def lo_from_phase(theta: np.ndarray, correct: bool = True) -> tuple[np.ndarray, np.ndarray]:
    """LO (cos, sin) of 32-bit phases. correct=False gives plain 10-bit truncation (table only)."""
    theta = np.asarray(theta, dtype=np.int64)
    p = (theta >> 22) & 1023
    sine = table_sine(p)
    cosine = table_cosine(p)
    if not correct:
        return cosine, sine

    d = ((theta >> 14) & 255) - 128
    e = (d * CORRECTION_GAIN + 256) >> 9
    lo_sin = sat16(sine + ((cosine * e + (1 << 20)) >> 21))
    lo_cos = sat16(cosine - ((sine * e + (1 << 20)) >> 21))
    return lo_cos, lo_sin


def nco_lo(freq: int, phase: int, nwords: int, correct: bool = True) -> tuple[np.ndarray, np.ndarray]:
    """LO of the first nwords words after a restart, (lo_cos, lo_sin) each shape (nwords, 4), int64.

    Sample k of word n has phase (phase + (4n + k) * freq) mod 2**32. correct=False leaves out the
    first-order correction, which is the plain 10-bit truncated NCO used to show the spur test fails.
    """
    return lo_from_phase(nco_phases(freq, phase, nwords), correct)


def nco_lo_ideal(freq: int, phase: int, nwords: int) -> tuple[np.ndarray, np.ndarray]:
    """Ideal LO, 32767 * (cos, sin) of the exact phase, float64, shape (nwords, 4)."""
    angle = nco_phases(freq, phase, nwords).astype(np.float64) * (2.0 * np.pi / 2.0**PHASE_WIDTH)
    return LO_AMPLITUDE * np.cos(angle), LO_AMPLITUDE * np.sin(angle)


# Alignment

def align(raw: np.ndarray, rotation: int, valid: Optional[np.ndarray] = None,
          overrange: Optional[np.ndarray] = None, previous: Optional[dict] = None
          ) -> tuple[np.ndarray, np.ndarray]:
    """Aligned words and their ADC fault for a stream of port words.

    raw is (N, 4) signed samples, sample 0 first. valid (N,) and overrange (N, 4) default to all valid
    and no overrange. Aligned word n belongs to the port cycle of raw word n. It holds the last r
    samples of raw word n - 1 followed by the first 4 - r samples of raw word n, so the stream is
    delayed by r samples and r = 0 gives raw word n itself. Its fault is the OR of the overrange flags of the samples it uses, of
    !valid[n] and, for r != 0, of !valid[n - 1].

    previous describes the word before raw[0] as a dict with keys samples, valid, overrange. By
    default it is zeros and not valid, so with r != 0 aligned word 0 is faulted.
    """
    raw = np.asarray(raw, dtype=np.int64).reshape(-1, SAMPLES_PER_WORD)
    nwords = raw.shape[0]
    valid = np.ones(nwords, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
    overrange = (np.zeros((nwords, SAMPLES_PER_WORD), dtype=bool) if overrange is None
                 else np.asarray(overrange, dtype=bool).reshape(nwords, SAMPLES_PER_WORD))
    if previous is None:
        previous = {"samples": np.zeros(SAMPLES_PER_WORD, dtype=np.int64), "valid": False,
                    "overrange": np.zeros(SAMPLES_PER_WORD, dtype=bool)}

    rotation = int(rotation) & 3
    if rotation == 0:
        return raw.copy(), ~valid | overrange.any(axis=1)

    # Delay the flat sample stream by r samples
    delay = rotation
    flat = np.concatenate([np.asarray(previous["samples"], dtype=np.int64), raw.reshape(-1)])
    flags = np.concatenate([np.asarray(previous["overrange"], dtype=bool), overrange.reshape(-1)])
    start = SAMPLES_PER_WORD - delay
    aligned = flat[start:start + nwords * SAMPLES_PER_WORD].reshape(nwords, SAMPLES_PER_WORD)
    used = flags[start:start + nwords * SAMPLES_PER_WORD].reshape(nwords, SAMPLES_PER_WORD)
    valid_before = np.concatenate([[bool(previous["valid"])], valid[:-1]])
    return aligned, used.any(axis=1) | ~valid | ~valid_before


# Mixer and decimation

def mix(aligned: np.ndarray, lo_cos: np.ndarray, lo_sin: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Decimated I18, Q18 of words (N, 4) against their LO: floor((sum + 2**10) / 2**11)."""
    x = np.asarray(aligned, dtype=np.int64)
    i_sum = (x * lo_cos).sum(axis=1)
    q_sum = -(x * lo_sin).sum(axis=1)
    half = 1 << (DDC_ROUND_SHIFT - 1)
    return (i_sum + half) >> DDC_ROUND_SHIFT, (q_sum + half) >> DDC_ROUND_SHIFT


def ddc(aligned: np.ndarray, freq: int, phase: int) -> tuple[np.ndarray, np.ndarray]:
    """I18, Q18 of the words of one window (W, 4), with the NCO restarted at the first word."""
    aligned = np.asarray(aligned, dtype=np.int64).reshape(-1, SAMPLES_PER_WORD)
    lo_cos, lo_sin = nco_lo(freq, phase, aligned.shape[0])
    return mix(aligned, lo_cos, lo_sin)


def ddc_ideal(aligned: np.ndarray, freq: int, phase: int, rounded: bool = True
              ) -> tuple[np.ndarray, np.ndarray]:
    """Double-precision I18, Q18 of one window: ideal LO, exact mix, then the 18-bit rounding.

    rounded=False skips the 18-bit rounding and returns sum / 2**11.
    """
    x = np.asarray(aligned, dtype=np.float64).reshape(-1, SAMPLES_PER_WORD)
    cosine, sine = nco_lo_ideal(freq, phase, x.shape[0])
    i_sum = (x * cosine).sum(axis=1)
    q_sum = -(x * sine).sum(axis=1)
    scale = float(1 << DDC_ROUND_SHIFT)
    if not rounded:
        return i_sum / scale, q_sum / scale
    half = float(1 << (DDC_ROUND_SHIFT - 1))
    return np.floor((i_sum + half) / scale), np.floor((q_sum + half) / scale)


def window_samples(aligned: np.ndarray, fault: np.ndarray, first: int, length: int, freq: int,
                   phase: int) -> tuple[np.ndarray, np.ndarray, np.ndarray]:
    """(i18, q18, fault) of the window whose first word is aligned word `first`, of `length` words."""
    words = np.asarray(aligned)[first:first + length]
    if words.shape[0] != length:
        raise ValueError("window runs past the end of the aligned stream")
    i18, q18 = ddc(words, freq, phase)
    return i18, q18, np.asarray(fault, dtype=bool)[first:first + length].copy()


# Integrator

def _shift_of(shift: int) -> int:
    return min(int(shift), MAX_SHIFT)


def round_shift(acc: int, shift: int) -> int:
    """sat32(floor((acc + h) / 2**s)), h = 2**(s-1) for s > 0. Shifts above 47 act as 47."""
    s = _shift_of(shift)
    value = (int(acc) + ((1 << (s - 1)) if s > 0 else 0)) >> s
    return max(IQ_MIN, min(IQ_MAX, value))


def accumulate(i18: Sequence[int], q18: Sequence[int], kernel_i: Sequence[int],
               kernel_q: Sequence[int]) -> tuple[int, int]:
    """Exact (acc_I, acc_Q) of a window; weight n applies to sample n."""
    i18 = np.asarray(i18, dtype=np.int64)
    q18 = np.asarray(q18, dtype=np.int64)
    length = i18.shape[0]
    w_i = np.asarray(kernel_i, dtype=np.int64)[:length]
    w_q = np.asarray(kernel_q, dtype=np.int64)[:length]
    acc_i = int((i18 * w_i).sum() - (q18 * w_q).sum())
    acc_q = int((i18 * w_q).sum() + (q18 * w_i).sum())
    return acc_i, acc_q


def integrate(i18: Sequence[int], q18: Sequence[int], kernel_i: Sequence[int],
              kernel_q: Sequence[int], shift: int) -> tuple[int, int]:
    """Integrator result (I, Q) as Python ints: exact sums, round half up by `shift`, sat32."""
    acc_i, acc_q = accumulate(i18, q18, kernel_i, kernel_q)
    return round_shift(acc_i, shift), round_shift(acc_q, shift)


def integrate_ideal(i18: Sequence[float], q18: Sequence[float], kernel_i: Sequence[int],
                    kernel_q: Sequence[int], shift: int, rounded: bool = True
                    ) -> tuple[float, float]:
    """Double-precision integrator: sums in float64, then the final rounding and saturation.

    rounded=False returns acc / 2**s with neither rounding nor saturation.
    """
    i18 = np.asarray(i18, dtype=np.float64)
    q18 = np.asarray(q18, dtype=np.float64)
    length = i18.shape[0]
    w_i = np.asarray(kernel_i, dtype=np.float64)[:length]
    w_q = np.asarray(kernel_q, dtype=np.float64)[:length]
    acc_i = float(np.dot(i18, w_i) - np.dot(q18, w_q))
    acc_q = float(np.dot(i18, w_q) + np.dot(q18, w_i))
    scale = 2.0 ** _shift_of(shift)
    if not rounded:
        return acc_i / scale, acc_q / scale
    s = _shift_of(shift)
    half = 2.0 ** (s - 1) if s > 0 else 0.0

    def finish(acc: float) -> float:
        return float(min(IQ_MAX, max(IQ_MIN, math.floor((acc + half) / scale))))

    return finish(acc_i), finish(acc_q)


# Discriminator

def votes(i, q, coef_a: Sequence[int], coef_b: Sequence[int], coef_c: Sequence[int],
          threshold_shift: int) -> tuple[bool, bool, bool]:
    """Boundary votes v_k = (a_k * I + b_k * Q >= c_k * 2**t). Exact for ints, plain compare for floats."""
    t = int(threshold_shift)
    result = []
    for k in range(NUM_BOUNDARIES):
        if isinstance(i, (int, np.integer)) and isinstance(q, (int, np.integer)):
            left = int(coef_a[k]) * int(i) + int(coef_b[k]) * int(q)
            right = int(coef_c[k]) << t
        else:
            left = float(coef_a[k]) * float(i) + float(coef_b[k]) * float(q)
            right = float(coef_c[k]) * 2.0**t
        result.append(left >= right)
    return tuple(result)


def decide(v0: bool, v1: bool, v2: bool) -> int:
    """State from the three pairwise votes (ground 0, excited 1, leakage 2, ambiguous 3)."""
    return _DECISION[int(bool(v0)) + 2 * int(bool(v1)) + 4 * int(bool(v2))]


def discriminate(i, q, coef_a: Sequence[int], coef_b: Sequence[int], coef_c: Sequence[int],
                 threshold_shift: int) -> int:
    """State code of the point (I, Q)."""
    return decide(*votes(i, q, coef_a, coef_b, coef_c, threshold_shift))


def boundary_distance(i: float, q: float, coef_a: Sequence[int], coef_b: Sequence[int],
                      coef_c: Sequence[int], threshold_shift: int) -> np.ndarray:
    """Euclidean distance of (I, Q) to each boundary line a I + b Q = c 2**t, in I/Q LSBs.

    A boundary with a = b = 0 is a constant vote and gets an infinite distance.
    """
    distance = np.full(NUM_BOUNDARIES, np.inf)
    for k in range(NUM_BOUNDARIES):
        norm = math.hypot(coef_a[k], coef_b[k])
        if norm > 0:
            offset = coef_a[k] * float(i) + coef_b[k] * float(q) - coef_c[k] * 2.0**threshold_shift
            distance[k] = abs(offset) / norm
    return distance


# Whole window

@dataclass
class QubitConfig:
    """Active configuration of one qubit's signal path."""
    freq: int = 0
    phase: int = 0
    kernel_i: np.ndarray = field(default_factory=lambda: np.zeros(KERNEL_DEPTH, dtype=np.int64))
    kernel_q: np.ndarray = field(default_factory=lambda: np.zeros(KERNEL_DEPTH, dtype=np.int64))
    shift: int = 0
    coef_a: tuple = (0, 0, 0)
    coef_b: tuple = (0, 0, 0)
    coef_c: tuple = (0, 0, 0)
    threshold_shift: int = 0


@dataclass
class MeasureResult:
    """Result of one window as it leaves the discriminator, plus the samples that made it."""
    i: int
    q: int
    state: int
    adc_fault: bool
    votes: tuple
    i18: np.ndarray
    q18: np.ndarray
    sample_fault: np.ndarray


def measure(aligned: np.ndarray, fault: np.ndarray, first: int, length: int,
            config: QubitConfig) -> MeasureResult:
    """Integer model of one window, from aligned words to the discriminated state."""
    i18, q18, sample_fault = window_samples(aligned, fault, first, length, config.freq, config.phase)
    i, q = integrate(i18, q18, config.kernel_i, config.kernel_q, config.shift)
    vote = votes(i, q, config.coef_a, config.coef_b, config.coef_c, config.threshold_shift)
    return MeasureResult(i=i, q=q, state=decide(*vote), adc_fault=bool(sample_fault.any()),
                         votes=vote, i18=i18, q18=q18, sample_fault=sample_fault)


# Synthetic readout

@dataclass
class ReadoutTone:
    """Readout response of one qubit on its feedline.

    freq and phase are the qubit's NCO words, so the tone sits at freq / 2**32 cycles per ADC sample
    and a window mixed down with the same words sees the state point as its baseband value. points
    holds the complex tone amplitude in ADC LSBs for ground, excited and leakage.
    """
    freq: int
    points: tuple = (complex(120, 0), complex(-60, 100), complex(-80, -90))
    phase: int = 0


@dataclass
class Measurement:
    """One readout window: qubit index, first aligned word, length in words and prepared state.
    offsets moves the tone's point of each state for this window, as a drifting response does."""
    qubit: int
    first: int
    length: int
    state: int
    offsets: tuple = ()


@dataclass
class FeedlineTrace:
    """Port words of one feedline and what the generator put into them.

    raw (N, 4), overrange (N, 4) and valid (N,) are what the converter delivers. signal is the
    unquantized aligned sample stream. decay[m] is the aligned sample index (from the window start)
    at which measurement m fell from excited to ground, or None. final_state[m] is the state at the
    end of window m.
    """
    raw: np.ndarray
    overrange: np.ndarray
    valid: np.ndarray
    rotation: int
    signal: np.ndarray
    decay: list
    final_state: list


def _envelope(count: int, steps: list, ring: float) -> np.ndarray:
    """Complex envelope over `count` samples following (start, target) steps with a first-order response."""
    envelope = np.zeros(count, dtype=np.complex128)
    level = 0j
    for number, (start, target) in enumerate(steps):
        stop = steps[number + 1][0] if number + 1 < len(steps) else count
        if stop <= start:
            continue
        time = np.arange(stop - start, dtype=np.float64)
        if ring > 0:
            envelope[start:stop] = target + (level - target) * np.exp(-time / ring)
        else:
            envelope[start:stop] = target
        level = envelope[stop - 1]
    return envelope


def make_feedline_trace(nwords: int, tones: Sequence[ReadoutTone], measurements: Sequence[Measurement],
                        rotation: int = 0, noise: float = 4.0, t1: Optional[float] = None,
                        ring: float = 0.0, rng: Optional[np.random.Generator] = None,
                        seed: int = 0, invalid_words: Sequence[int] = ()) -> FeedlineTrace:
    """Synthetic ADC words of one feedline carrying the readout tones of its qubits.

    Every measurement plays its qubit's tone over its window, phase-locked to the window start as the
    NCO is, with the complex amplitude of the prepared state. An excited qubit decays to ground after
    an exponential time of mean t1 samples (no decay if t1 is None), and the response follows state
    changes with a first-order time constant of `ring` samples. Gaussian noise of `noise` LSB rms is
    added, the sum is rounded and clipped to 12 bits, and clipped samples get their overrange flag.

    Windows are given in aligned words. The raw words are placed so that align(raw, rotation) gives
    the generated stream back. With r != 0 the first 4 - r aligned samples belong to the word before
    raw[0] and come back as zeros, so no window should start at word 0.
    """
    if rng is None:
        rng = np.random.default_rng(seed)
    total = nwords * SAMPLES_PER_WORD
    signal = np.zeros(total, dtype=np.float64)
    decay = []
    final_state = []

    for meas in measurements:
        tone = tones[meas.qubit]
        start = meas.first * SAMPLES_PER_WORD
        count = meas.length * SAMPLES_PER_WORD
        if start < 0 or start + count > total:
            raise ValueError("measurement runs outside the trace")

        def point(state):
            moved = meas.offsets[state] if state < len(meas.offsets) else 0j
            return complex(tone.points[state]) + moved

        steps = [(0, point(meas.state))]
        decay_at = None
        state = meas.state
        if meas.state == EXCITED and t1 is not None:
            when = int(rng.exponential(t1))
            if when < count:
                decay_at = when
                steps.append((when, point(GROUND)))
                state = GROUND
        decay.append(decay_at)
        final_state.append(state)

        envelope = _envelope(count, steps, ring)
        angle = nco_phases(tone.freq, tone.phase, meas.length).reshape(-1).astype(np.float64)
        angle *= 2.0 * np.pi / 2.0**PHASE_WIDTH
        signal[start:start + count] += np.real(envelope * np.exp(1j * angle))

    noisy = signal + rng.normal(0.0, noise, total) if noise > 0 else signal.copy()
    rounded = np.round(noisy)
    clipped = np.clip(rounded, ADC_MIN, ADC_MAX)
    aligned_flat = clipped.astype(np.int64)
    flags_flat = rounded != clipped

    # Undo the rotation: raw flat sample m carries aligned sample m + 4 - r (r != 0)
    delay = (SAMPLES_PER_WORD - (rotation & 3)) % SAMPLES_PER_WORD
    raw_flat = np.zeros(total, dtype=np.int64)
    raw_flags = np.zeros(total, dtype=bool)
    if delay:
        raw_flat[:total - delay] = aligned_flat[delay:]
        raw_flags[:total - delay] = flags_flat[delay:]
    else:
        raw_flat[:] = aligned_flat
        raw_flags[:] = flags_flat

    valid = np.ones(nwords, dtype=bool)
    valid[list(invalid_words)] = False
    return FeedlineTrace(raw=raw_flat.reshape(nwords, SAMPLES_PER_WORD),
                         overrange=raw_flags.reshape(nwords, SAMPLES_PER_WORD), valid=valid,
                         rotation=rotation & 3, signal=signal, decay=decay, final_state=final_state)


def matched_kernel(tone: ReadoutTone, length: int, peak: int = 16384, ring: float = 0.0) -> tuple[np.ndarray, np.ndarray]:
    """Kernel (w_I, w_Q) that projects on the excited minus ground direction, scaled to `peak`.

    Weights past `length` are zero. With ring > 0 the weights follow the response's ring-up.
    """
    kernel_i = np.zeros(KERNEL_DEPTH, dtype=np.int64)
    kernel_q = np.zeros(KERNEL_DEPTH, dtype=np.int64)
    difference = complex(tone.points[EXCITED]) - complex(tone.points[GROUND])
    direction = np.conj(difference) / abs(difference)
    samples = np.arange(length, dtype=np.float64) * SAMPLES_PER_WORD
    profile = 1.0 - np.exp(-samples / ring) if ring > 0 else np.ones(length)
    weight = peak * direction * profile
    kernel_i[:length] = np.round(weight.real).astype(np.int64)
    kernel_q[:length] = np.round(weight.imag).astype(np.int64)
    return kernel_i, kernel_q


def fit_boundaries(centres: Sequence[complex], threshold_shift: Optional[int] = None,
                   coef_bits: int = 15) -> tuple[tuple, tuple, tuple, int]:
    """Coefficients (a, b, c, t) of the perpendicular bisectors between integrated state centres.

    centres holds the expected (I + jQ) of ground, excited and leakage. Boundary 0 votes excited over
    ground, 1 leakage over excited and 2 leakage over ground, as the vote table expects. a and b use
    coef_bits bits. With threshold_shift None, t is the smallest shift that keeps every c within
    16 bits. A given shift too small for that scales a and b down instead. Rounding leaves the lines
    close to, not exactly on, the bisectors.
    """
    pairs = ((GROUND, EXCITED), (EXCITED, LEAKAGE), (GROUND, LEAKAGE))
    limit = (1 << coef_bits) - 1
    lines = []
    for low, high in pairs:
        normal = complex(centres[high]) - complex(centres[low])
        middle = (complex(centres[high]) + complex(centres[low])) / 2
        scale = limit / max(abs(normal.real), abs(normal.imag), 1e-12)
        lines.append((normal.real * scale, normal.imag * scale,
                      (normal.real * middle.real + normal.imag * middle.imag) * scale))

    largest = max(abs(line[2]) for line in lines)
    if threshold_shift is None:
        threshold_shift = min(31, max(0, math.ceil(math.log2(largest + 1)) - 15))
    shrink = min(1.0, 32767.0 * 2.0**threshold_shift / max(largest, 1e-12))
    coef_a = tuple(int(round(line[0] * shrink)) for line in lines)
    coef_b = tuple(int(round(line[1] * shrink)) for line in lines)
    coef_c = tuple(int(max(-32768, min(32767, round(line[2] * shrink / 2.0**threshold_shift))))
                   for line in lines)
    return coef_a, coef_b, coef_c, threshold_shift
