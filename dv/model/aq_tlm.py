#!/usr/bin/env python3
"""Transaction-level reference model of aq_qcu: a test case in, stimulus and expectations out."""

from __future__ import annotations

import argparse
import math
import pathlib
import re
import sys
from dataclasses import dataclass

import numpy as np
import yaml

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import aq_decoder  # noqa: E402
import aq_depletion_corners  # noqa: E402
import aq_shelve_corners  # noqa: E402
import aq_signal as sig  # noqa: E402
import aq_trace  # noqa: E402
import aq_track as track  # noqa: E402
import aq_track_corners  # noqa: E402
import aq_track_timed as track_timed  # noqa: E402
from aq_track import package_constants  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER_PATH = ROOT / "sw" / "aq_regs.h"

STATES = {"ground": 0, "excited": 1, "leakage": 2, "ambiguous": 3}
CAUSE_BITS = ("adc", "timeout", "state", "channel", "late", "halt", "exhausted")


class ModelError(Exception):
    pass


# Shared definitions

class Header:
    """Values of the register header's macros, function-like ones as callables."""

    def __init__(self, path=HEADER_PATH):
        text = path.read_text().replace("\\\n", " ")
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        self.macros = {}
        for line in text.splitlines():
            match = re.match(r"\s*#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
            if not match or not match.group(4).strip():
                continue
            body = match.group(4).replace("(unsigned)", "")
            body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
            params = [p.strip() for p in match.group(3).split(",")] if match.group(2) else None
            self.macros[match.group(1)] = (params, body)

    def get(self, name):
        if name not in self.macros:
            raise ModelError(f"the register header has no {name}")
        params, body = self.macros[name]
        if params is None:
            return eval(body, {}, _MacroScope(self))
        return lambda *args: eval(body, {}, _MacroScope(self, dict(zip(params, args))))

    def __getattr__(self, name):
        if name.startswith("_") or name == "macros":
            raise AttributeError(name)
        return self.get("AQ_" + name)


class _MacroScope(dict):
    def __init__(self, header, local=None):
        super().__init__(local or {})
        self.header = header

    def __missing__(self, key):
        return self.header.get(key)


PKG = package_constants()
HDR = Header()


# Windows and their results

@dataclass
class Window:
    qubit: int
    first: int
    length: int
    drawn: int
    herald: bool = False
    reset_first: bool = False
    lru: bool = False
    deplete: bool = False
    shelved: bool = False
    decided: int = -1
    setup: object = None
    abandoned: bool = False
    i: int = 0
    q: int = 0
    state: int = 0
    adc_fault: bool = False
    i_double: float = 0.0
    q_double: float = 0.0
    margin: float = math.inf
    double_state: int = 0
    shot: int = 0
    tracked_move: bool = False
    capture: bool = False
    trace_bin: int = 0

    @property
    def last(self):
        return self.first + self.length - 1

    @property
    def reported(self):
        """Class after the discriminator's map, which everything but the tracker sees."""
        return self.setup.shelve_map[self.decided] if self.shelved else self.decided

    @property
    def reported_double(self):
        return self.setup.shelve_map[self.double_state] if self.shelved else self.double_state


@dataclass
class QubitSetup:
    index: int
    feedline: int
    freq: int
    phase: int
    shift: int
    coef_a: tuple
    coef_b: tuple
    coef_c: tuple
    threshold_shift: int
    kernel_i: np.ndarray
    kernel_q: np.ndarray
    kernel_words: int
    tone: sig.ReadoutTone
    pi_pulse: int
    identity_pulse: int
    lru_pulse: int
    ff_pulses: tuple
    pulse_slot: int
    settle: int
    herald_length: int
    retry_limit: int
    herald_enable: bool
    group: int
    track: track.TrackSettings = track.TrackSettings()
    track_written: bool = False
    drift: tuple = ()
    drift_from: int = 0
    depletion_pulse: int = 0
    depletion_delay: int = 0
    depletion_written: bool = False
    shelve_pulse: int = 0
    shelved_pi_pulse: int = 0
    shelve_lead: int = 1
    shelve_map: tuple = (0, 1, 1, 3)
    shelve_written: bool = False

    def active_set(self):
        return track.ActiveSet(track=self.track,
                               coefficients=(tuple(self.coef_a), tuple(self.coef_b),
                                             tuple(self.coef_c)),
                               threshold_shift=self.threshold_shift)

    def offsets(self, shot):
        """Where the drift has moved each point of the tone by `shot`."""
        steps = max(0, shot - self.drift_from)
        return tuple(rate * steps for rate in self.drift)

    def signal_config(self):
        return sig.QubitConfig(freq=self.freq, phase=self.phase, kernel_i=self.kernel_i,
                               kernel_q=self.kernel_q, shift=self.shift, coef_a=self.coef_a,
                               coef_b=self.coef_b, coef_c=self.coef_c,
                               threshold_shift=self.threshold_shift)


def synthesize_traces(case, qubits, windows, length, rng, faults):
    """Port words of both feedlines carrying every window's drawn state, and the window results."""
    trace_cfg = case.get("trace", {})
    feedlines = case["feedlines"]
    traces = []
    for feedline in range(feedlines):
        members = [w for w in windows if qubits[w.qubit].feedline == feedline]
        tones = [w.setup.tone for w in members]
        rotation = int(trace_cfg.get("rotation", [0] * feedlines)[feedline])
        measurements = [sig.Measurement(qubit=n, first=w.first, length=w.length, state=w.drawn,
                                        offsets=w.setup.offsets(w.shot))
                        for n, w in enumerate(members)]
        invalid = [c for f, c in faults["invalid"] if f == feedline]
        trace = sig.make_feedline_trace(length, tones, measurements, rotation=rotation,
                                        noise=float(trace_cfg.get("noise", 3.0)), rng=rng,
                                        invalid_words=invalid)
        for f, cycle, sample in faults["overrange"]:
            if f == feedline:
                trace.overrange[cycle, sample] = True
        aligned, fault = sig.align(trace.raw, rotation, trace.valid, trace.overrange)
        for w in members:
            setup = w.setup
            result = sig.measure(aligned, fault, w.first, w.length, setup.signal_config())
            w.i, w.q, w.state, w.adc_fault = result.i, result.q, result.state, result.adc_fault
            i18, q18 = sig.ddc_ideal(aligned[w.first:w.first + w.length], setup.freq, setup.phase)
            w.i_double, w.q_double = sig.integrate_ideal(i18, q18, setup.kernel_i, setup.kernel_q,
                                                         setup.shift)
            w.margin = decision_margin(w.i_double, w.q_double, setup)
            w.double_state = sig.discriminate(float(w.i_double), float(w.q_double), setup.coef_a,
                                              setup.coef_b, setup.coef_c, setup.threshold_shift)
        traces.append(trace)
    return traces


def decision_margin(i, q, setup):
    return coefficient_margin(i, q, setup.coef_a, setup.coef_b, setup.coef_c, setup.threshold_shift)


def coefficient_margin(i, q, coef_a, coef_b, coef_c, threshold_shift):
    """Distance in LSB to the nearest boundary whose vote would change the decision."""
    votes = sig.votes(i, q, coef_a, coef_b, coef_c, threshold_shift)
    state = sig.decide(*votes)
    distance = sig.boundary_distance(i, q, coef_a, coef_b, coef_c, threshold_shift)
    margin = math.inf
    for k in range(3):
        flipped = list(votes)
        flipped[k] = not flipped[k]
        if sig.decide(*flipped) != state:
            margin = min(margin, float(distance[k]))
    return margin


def check_windows(windows):
    """Every decision must be the drawn state, and I/Q within 1 LSB of the double model."""
    problems = []
    for w in windows:
        if w.abandoned:
            continue
        if w.state != w.decided:
            problems.append(f"qubit {w.qubit} window at {w.first}: drawn {w.drawn}, decided {w.state}"
                            f" (I {w.i}, Q {w.q})")
        if abs(w.i - w.i_double) > 1 or abs(w.q - w.q_double) > 1:
            print(f"note: qubit {w.qubit} window at {w.first}: I/Q {w.i}/{w.q} against double"
                  f" {w.i_double:.2f}/{w.q_double:.2f}, more than 1 LSB apart")
    return problems


# Programs

OPCODES = {"wait": 0, "play": 1, "measure": 2, "branch": 3, "count": 4, "barrier": 5, "stop": 0,
           "advance": 6, "advance_table": 6, "feedforward": 7}
OPCODE_NAMES = {0: "wait", 1: "play", 2: "measure", 3: "branch", 4: "count", 5: "barrier",
                6: "advance", 7: "feedforward"}
INSTR_DEPTH = PKG["INSTR_DEPTH"]
MEASURE_SOURCES = PKG["MAX_QUBITS"]
INDEX_NONE = 2 ** PKG["MEAS_INDEX_WIDTH"] - 1
RECORD_FIFO_DEPTH = PKG["RECORD_FIFO_DEPTH"]
RESUME_MARGIN = 300
STAGING_DEPTH = 2
LRU_BIT = PKG["MEASURE_LRU_BIT"]
DEPLETE_BIT = PKG["MEASURE_DEPLETE_BIT"]
SHELVE_BIT = PKG["MEASURE_SHELVE_BIT"]
CAPTURE_BIT = PKG["MEASURE_CAPTURE_BIT"]
BIN_BIT = PKG["MEASURE_BIN_BIT"]
TABLE_BIT = PKG["ADVANCE_TABLE_BIT"]
SUBOP_LSB = PKG["EXT_SUBOP_LSB"]
SUBOP_MASK = (1 << PKG["EXT_SUBOP_WIDTH"]) - 1
SUBOP_FEEDFORWARD = 0
FF_TABLES = PKG["FF_TABLES"]
FF_TABLE_MASK = (1 << PKG["FF_TABLE_WIDTH"]) - 1
FF_CODE_MASK = (1 << PKG["FF_CODE_WIDTH"]) - 1
# The table form of ADVANCE and FEEDFORWARD have reserved bits of their own
MEASURE_FLAGS = (1 << LRU_BIT) | (1 << SHELVE_BIT) | (1 << DEPLETE_BIT) | (1 << CAPTURE_BIT) \
    | (1 << BIN_BIT)
RESERVED_OPERANDS = {0: 0x1FFFFE, 1: 0x1FFE00, 2: 0x1FF000 & ~MEASURE_FLAGS,
                     3: 0, 4: 0, 5: 0x1FFFFF, 6: 0x1FE000}
RESERVED_TABLE_FORM = 0x1FE00C
RESERVED_FEEDFORWARD = 0x3FF0C


@dataclass
class Instruction:
    op: str
    ts: int
    pulse: int = 0
    phase_reset: int = 0
    length: int = 0
    reset: int = 0
    lru: int = 0
    shelve: int = 0
    deplete: int = 0
    capture: int = 0
    bin: int = 0
    source: int = 0
    index: int = 0
    states: int = 0
    target: int = 0
    counter: int = 0
    iterations: int = 0
    stop: int = 0
    count: int = 0
    table: int = 0
    word: int | None = None
    halt_cause: int = 0

    def encode(self):
        if self.word is not None:
            return self.word
        if self.op in ("wait", "stop"):
            operands = self.stop
        elif self.op == "play":
            operands = (self.pulse & 0xFF) | (self.phase_reset << 8)
        elif self.op == "measure":
            operands = (self.length & 0x7FF) | (self.reset << 11) | (self.lru << LRU_BIT) \
                | (self.shelve << SHELVE_BIT) | (self.deplete << DEPLETE_BIT) \
                | (self.capture << CAPTURE_BIT) | (self.bin << BIN_BIT)
        elif self.op == "branch":
            operands = self.source | (self.index << 4) | (self.states << 8) | (self.target << 12)
        elif self.op == "count":
            operands = self.counter | (self.iterations << 2) | (self.target << 12)
        elif self.op == "advance":
            operands = (self.source & 0xF) | ((self.count & 0xFF) << 4)
        elif self.op == "advance_table":
            operands = (self.table & FF_TABLE_MASK) | ((self.count & 0xFF) << 4) | (1 << TABLE_BIT)
        elif self.op == "feedforward":
            operands = (SUBOP_FEEDFORWARD << SUBOP_LSB) | (self.table & FF_TABLE_MASK) \
                | ((self.index & 0xF) << 4)
        else:
            operands = 0
        return (OPCODES[self.op] << 45) | ((self.ts & 0xFFFFFF) << 21) | operands


def decode(word):
    """An instruction word as the lane acts it, with the halt cause of an illegal one."""
    opcode = (word >> 45) & 0x7
    ts = (word >> 21) & 0xFFFFFF
    operands = word & 0x1FFFFF
    instruction = Instruction(op=OPCODE_NAMES.get(opcode, "illegal"), ts=ts, word=word)
    target = (operands >> 12) & 0x1FF
    if opcode == 0:
        instruction.stop = operands & 1
    elif opcode == 1:
        instruction.pulse, instruction.phase_reset = operands & 0xFF, (operands >> 8) & 1
    elif opcode == 2:
        instruction.length, instruction.reset = operands & 0x7FF, (operands >> 11) & 1
        instruction.lru = (operands >> LRU_BIT) & 1
        instruction.shelve = (operands >> SHELVE_BIT) & 1
        instruction.deplete = (operands >> DEPLETE_BIT) & 1
        instruction.capture = (operands >> CAPTURE_BIT) & 1
        instruction.bin = (operands >> BIN_BIT) & 1
    elif opcode == 3:
        instruction.source, instruction.index = operands & 0xF, (operands >> 4) & 0xF
        instruction.states, instruction.target = (operands >> 8) & 0xF, target
    elif opcode == 4:
        instruction.counter, instruction.iterations = operands & 0x3, (operands >> 2) & 0x3FF
        instruction.target = target
    elif opcode == 6:
        instruction.source, instruction.count = operands & 0xF, (operands >> 4) & 0xFF
        if (operands >> TABLE_BIT) & 1:
            instruction.op = "advance_table"
            instruction.table = operands & FF_TABLE_MASK
    elif opcode == 7:
        instruction.table, instruction.index = operands & FF_TABLE_MASK, (operands >> 4) & 0xF

    # Checks in the order of the specification, the first that fails gives the cause
    if instruction.op == "advance_table":
        reserved = RESERVED_TABLE_FORM
    elif opcode == 7:
        reserved = RESERVED_FEEDFORWARD
    else:
        reserved = RESERVED_OPERANDS[opcode]
    if opcode == 7 and (operands >> SUBOP_LSB) & SUBOP_MASK != SUBOP_FEEDFORWARD:
        instruction.halt_cause = HDR.HALT_OPCODE
    elif operands & reserved or (opcode == 4 and instruction.iterations == 0):
        instruction.halt_cause = HDR.HALT_RESERVED
    elif opcode == 2 and not 4 <= instruction.length <= 1024:
        instruction.halt_cause = HDR.HALT_WINDOW
    elif opcode in (3, 4) and target >= INSTR_DEPTH:
        instruction.halt_cause = HDR.HALT_TARGET
    if instruction.halt_cause:
        instruction.op = "illegal"
    return instruction


def state_set(value):
    if isinstance(value, int):
        return value
    names = [value] if isinstance(value, str) else value
    return sum(1 << (STATES[name] if isinstance(name, str) else int(name)) for name in names)


def parse_instruction(entry):
    """[ts, op, operands...] from the case file, as the lane decodes its word."""
    return decode(parse_fields(entry).encode())


def parse_fields(entry):
    ts, op, *args = entry
    if op == "illegal":
        # Opcode 7 with an undefined sub-opcode, or any other opcode with its operands 0
        opcode = int(args[0]) if args else 7
        operands = 1 << SUBOP_LSB if opcode == 7 else 0
        return decode((opcode << 45) | ((ts & 0xFFFFFF) << 21) | operands)
    if op == "raw":
        # [ts, raw, opcode, operands]: any word, legal or not
        return decode((int(args[0]) << 45) | ((ts & 0xFFFFFF) << 21) | (int(args[1]) & 0x1FFFFF))
    if op == "advance":
        return Instruction(op="advance", ts=ts, source=int(args[0]), count=int(args[1]))
    if op == "advance_table":
        return Instruction(op="advance_table", ts=ts, table=int(args[0]), count=int(args[1]))
    if op == "feedforward":
        return Instruction(op="feedforward", ts=ts, table=int(args[0]), index=int(args[1]))
    if op == "wait":
        return Instruction(op="wait", ts=ts)
    if op == "stop":
        return Instruction(op="wait", ts=ts, stop=1)
    if op == "play":
        return Instruction(op="play", ts=ts, pulse=int(args[0]),
                           phase_reset=int(len(args) > 1 and args[1] in ("phase", 1, True)))
    if op == "measure":
        # [ts, measure, length, plain or reset, lru, shelve, deplete, capture, bin], where the
        # mode and the flags may be left out. bin picks trace bin 1
        flags = set(args[1:])
        known = {"plain", "reset", "lru", "shelve", "deplete", "capture", "bin"}
        if not flags <= known or {"plain", "reset"} <= flags:
            raise ModelError(f"unknown measure flags in {entry}")
        return Instruction(op="measure", ts=ts, length=int(args[0]), reset=int("reset" in flags),
                           lru=int("lru" in flags), shelve=int("shelve" in flags),
                           deplete=int("deplete" in flags), capture=int("capture" in flags),
                           bin=int("bin" in flags))
    if op == "branch":
        return Instruction(op="branch", ts=ts, source=int(args[0]), index=int(args[1]),
                           states=state_set(args[2]), target=int(args[3]))
    if op == "count":
        return Instruction(op="count", ts=ts, counter=int(args[0]), iterations=int(args[1]),
                           target=int(args[2]))
    if op == "barrier":
        return Instruction(op="barrier", ts=ts)
    raise ModelError(f"unknown instruction {entry}")


# Feedforward tables

FF_MAX_SOURCES = PKG["FF_MAX_SOURCES"]
FF_REGISTERS = ("FF_CTRL", "FF_MASK", "FF_STATES", "FF_STATUS", "FF_ENTRY")


class FfTable:
    """Settings and entries of one table, each kept as the values it took and the first cycle
    each one held."""

    def __init__(self, number):
        self.number = number
        self.settings = {"enable": [(-(1 << 60), 0)], "mask": [(-(1 << 60), 0)],
                         "states": [(-(1 << 60), 0)]}
        self.entries = {}

    def value(self, name, cycle):
        return next(v for start, v in reversed(self.settings[name]) if start <= cycle)

    def entry(self, index, cycle):
        """The entry's word, or None before the host first wrote it, since the RAM is not reset."""
        return next((v for start, v in reversed(self.entries.get(index, [])) if start <= cycle), None)

    def set(self, name, cycle, value):
        self.settings[name].append((cycle, value))

    def set_entry(self, index, cycle, value):
        self.entries.setdefault(index, []).append((cycle, value & 0xFFFFFFFF))


# Register fields of the table settings, by the header's names
FF_FIELDS = {"FF_CTRL": "AQ_FF_CTRL_ENABLE", "FF_MASK": "AQ_FF_MASK_SOURCES",
             "FF_STATES": "AQ_FF_STATES_SET", "FF_STATUS": "AQ_FF_STATUS_OPEN"}


def ff_unpack(name, value):
    field = FF_FIELDS[name]
    return (int(value) & HDR.get(field + "_MASK")) >> HDR.get(field + "_SHIFT")


def ff_pack(name, value):
    field = FF_FIELDS[name]
    return (int(value) << HDR.get(field + "_SHIFT")) & HDR.get(field + "_MASK")


def mask_bits(mask):
    return int(mask) if isinstance(mask, int) else sum(1 << int(q) for q in mask)


def sources_of(mask):
    return [q for q in range(MEASURE_SOURCES) if (mask >> q) & 1]


def repetition_decoder(ancillas, data, code, mask):
    """Entries of a minimum-weight decoder of the repetition code in which ancilla j compares
    data qubits j and j + 1. A syndrome leaves two error patterns, one the complement of the
    other, and the entry flips the data qubits of the lighter one with the given code. When both
    are equally heavy, the pattern that leaves the first data qubit alone is played."""
    if len(data) != len(ancillas) + 1:
        raise ModelError("a repetition code has one data qubit more than it has ancillas")
    if mask != mask_bits(ancillas):
        raise ModelError("the decoder's table must have exactly its ancillas as sources")
    position = {q: bit for bit, q in enumerate(sources_of(mask))}
    entries = {}
    for syndrome in range(1 << len(ancillas)):
        flips = [0]
        for j in range(len(ancillas)):
            flips.append(flips[-1] ^ ((syndrome >> j) & 1))
        if sum(flips) > len(flips) - sum(flips):
            flips = [1 - f for f in flips]
        address = sum(((syndrome >> j) & 1) << position[q] for j, q in enumerate(ancillas))
        entries[address] = sum((int(code) & FF_CODE_MASK) << (PKG["FF_CODE_WIDTH"] * q)
                               for q, flip in zip(data, flips) if flip)
    return entries


def table_setups(case):
    """Settings and entries of every table, as set-up writes them."""
    setups = []
    for spec in case.get("feedforward", []):
        number = int(spec["table"])
        if not 0 <= number < FF_TABLES:
            raise ModelError(f"no feedforward table {number}")
        decoder = spec.get("decoder")
        mask = mask_bits(spec.get("mask", decoder["ancillas"] if decoder else []))
        if bin(mask).count("1") > FF_MAX_SOURCES:
            raise ModelError(f"table {number}: set-up cannot write a mask of more than"
                             f" {FF_MAX_SOURCES} sources")
        # Every syndrome the mask can form gets a word, 0 where the case gives none
        entries = dict.fromkeys(range(1 << bin(mask).count("1")), 0)
        entries.update((int(k), int(v) & 0xFFFFFFFF) for k, v in (spec.get("entries") or {}).items())
        if decoder:
            if decoder.get("kind", "repetition") != "repetition":
                raise ModelError(f"table {number}: unknown decoder {decoder['kind']}")
            entries.update(repetition_decoder([int(q) for q in decoder["ancillas"]],
                                              [int(q) for q in decoder["data"]],
                                              int(decoder.get("code", 1)), mask))
        for index in entries:
            if not 0 <= index < PKG["FF_TABLE_DEPTH"]:
                raise ModelError(f"table {number}: no entry {index}")
        setups.append({"table": number, "mask": mask, "states": state_set(spec.get("states", [])),
                       "entries": entries, "enable": int(bool(spec.get("enable", True)))})
    return setups


@dataclass
class Lookup:
    qubit: int
    shot: int
    act: int
    port: int
    table: int
    index: int
    miss: str | None
    syndrome: int
    word: int
    code: int
    pulse: int
    adc: bool
    deadline: bool
    last_end: int
    absent: bool
    cancelled: int | None = None
    cause: tuple | None = None

    @property
    def hit(self):
        return self.miss is None


@dataclass
class FfAccess:
    op: str
    name: str
    table: int
    element: int
    value: int | None
    mask: int
    resp: int | None
    start: int
    timed: bool
    seen_resp: int = 0
    seen_value: int = 0

    def line(self):
        if self.op == "wr":
            return (f"wr {self.name} {self.table} {self.element} {self.value & 0xFFFFFFFF:08x} "
                    f"{self.seen_resp}")
        return (f"rd {self.name} {self.table} {self.element} {self.seen_value & 0xFFFFFFFF:08x} "
                f"{self.mask & 0xFFFFFFFF:08x} {self.seen_resp}")


class Deferred:
    """A script line whose response the model knows only once it has run."""

    def __init__(self, render):
        self.render = render

    def startswith(self, prefix):
        return False

    def __str__(self):
        return self.render()


# Block model, stepped cycle by cycle

KIND_MEASURE, KIND_RESET, KIND_SHOT_ERROR, KIND_HALT = range(4)
# Record causes follow cause_t, bit 0 upward. The sticky ERROR bits are placed by the header.
CAUSE = {name: 1 << bit for bit, name in enumerate(CAUSE_BITS)}
SHOT_ERRORS = CAUSE["adc"] | CAUSE["timeout"] | CAUSE["channel"] | CAUSE["late"]
COUNTER_NAMES = ("attempts", "herald_fail", "leakage", "discard", "lru")
COUNTER_MAX = 0xFFFFFFFF


def sticky_bits(causes):
    bits = 0
    for name, mask in CAUSE.items():
        if causes & mask:
            macro = f"AQ_CAUSE_{name.upper()}_MASK"
            if macro not in HDR.macros:
                raise ModelError(f"the register header has no sticky bit {macro}")
            bits |= HDR.get(macro)
    return bits


@dataclass
class Record:
    cycle: int
    kind: int
    qubit: int
    shot: int
    timestamp: int
    state: int = 0
    herald_state: int = 0
    attempts: int = 0
    leakage_seen: int = 0
    heralded: int = 0
    causes: int = 0
    discard: int = 0
    lru_count: int = 0
    window: Window | None = None
    delivered: bool = True
    must_drop: bool = False
    cut: bool = False
    epoch: int = 0
    alarm: int = 0

    @property
    def i(self):
        return self.window.i if self.window and self.kind <= KIND_RESET else 0

    @property
    def q(self):
        return self.window.q if self.window and self.kind <= KIND_RESET else 0

    @property
    def shelved(self):
        return int(bool(self.window and self.kind <= KIND_RESET and self.window.shelved))


@dataclass
class Trigger:
    port: int
    qubit: int
    pulse: int
    phase_reset: int
    conditional: int
    drawn: int = -1
    lru: bool = False
    dropped: bool = False
    lookup: object = None
    unreported: bool = False
    # "shelve" for a shelve trigger, "shelved_pi" for the pi of a shelved window
    mark: str | None = None


@dataclass
class Depletion:
    """A depletion trigger on the readout port of its qubit in `port`. `taken` is the ready of
    that cycle, and `unreported` marks a trigger that a flush met in its port cycle."""
    port: int
    qubit: int
    pulse: int
    request: int
    window: Window
    taken: bool = True
    unreported: bool = False


# A measure request accepted in c has its window's first word at the port in c + 5
WINDOW_START = PKG["ENGINE_REQ_DEPTH"] + PKG["WINDOW_LEAD"]


class Engine:
    def __init__(self, model, qubit):
        self.model = model
        self.qubit = qubit
        self.last_end = -(1 << 40)
        self.inflight = []
        self.busy_spans = []
        self.reset_span = None
        self.causes = []
        self.shot_begin = -(1 << 40)
        self.reported = 0
        self.shot = 0
        self.arrive_from = None
        self.halted_at = None
        self.epoch = 0
        self.epoch_log = []
        self.window_count = 0
        self.last_record = -(1 << 40)
        self.counter_start = dict.fromkeys(COUNTER_NAMES, 0)
        self.counter_events = {name: [] for name in COUNTER_NAMES}

    # Causes found in cycle x are carried by records from x + 1 on
    def add_cause(self, cycle, name):
        if not self.flushed(cycle):
            self.causes.append((cycle, CAUSE[name]))

    def add_fault(self, cycle):
        # A channel's fault report in the flush cycle itself belongs to a port cycle before the
        # flush, so it counts and the halt record carries it
        if self.halted_at is None or cycle <= self.halted_at:
            self.causes.append((cycle, CAUSE["channel"]))

    def flushed(self, cycle):
        return self.halted_at is not None and cycle >= self.halted_at

    # Work scheduled before a flush never happens, even after a restart. A record or counter strobe
    # in the flush cycle itself was registered before the flush and is kept.
    def later(self, cycle, priority, action, record=False):
        epoch = self.epoch

        def guarded():
            changes = self.epoch_log[epoch:]
            if record:
                if all(c == cycle for c in changes) and not self.flushed(cycle - 1):
                    action()
            elif not changes and not self.flushed(cycle):
                action()
        self.model.at(cycle, priority, guarded)

    def new_epoch(self, cycle):
        self.epoch += 1
        self.epoch_log.append(cycle)

    def halt(self, cycle):
        """Group halt in `cycle`: everything in flight goes, and a halt record follows."""
        model = self.model
        model.decoder.halt(cycle, self)
        model.trace.flush(self.qubit, cycle)
        for w in model.windows:
            if w.qubit == self.qubit and w.last + PKG["RESULT_LATENCY"] >= cycle:
                w.abandoned = True
        model.triggers = [t for t in model.triggers
                          if t.qubit != self.qubit or t.port <= cycle]
        for t in model.triggers:
            if t.qubit == self.qubit and t.port == cycle:
                t.unreported = True
        model.flush_readout(self.qubit, cycle)
        for lookup in model.lookups:
            if lookup.qubit == self.qubit and lookup.port >= cycle and lookup.cancelled is None:
                lookup.cancelled = cycle
                if lookup.cause in self.causes:
                    self.causes.remove(lookup.cause)
        model.clear_entry(self.qubit, "flushed")
        self.halted_at = cycle
        self.new_epoch(cycle)
        self.busy_spans = [(start, min(end, cycle)) for start, end in self.busy_spans]
        self.inflight = [(start, min(end, cycle)) for start, end in self.inflight]
        self.reset_span = None
        self.last_end = min(self.last_end, cycle)
        self.last_record = min(self.last_record, cycle)
        shot = self.shot

        # The causes are taken once the records of the halt cycle are out
        def record():
            causes = (self.accumulated(cycle + 1) & ~self.reported) | CAUSE["halt"]
            self.causes.append((cycle + 1, CAUSE["halt"]))
            self.reported |= causes
            model.at(cycle + 1, 1, lambda: self.emit(Record(
                cycle=cycle + 1, kind=KIND_HALT, qubit=self.qubit, shot=shot,
                timestamp=model.now_of(cycle), causes=causes, discard=1)))
        model.at(cycle, 8, record)

    def restart(self, cycle):
        """Back to the start state from cycle + 1, ready again in the cycle after the restart."""
        def clear():
            self.halted_at = None
            self.new_epoch(cycle)
            self.shot_begin = cycle + 2
            self.reported = 0
            self.shot = 0
            self.arrive_from = None
            self.reset_span = None
        self.model.at(cycle, 9, clear)

    def accumulated(self, before):
        value = 0
        for cycle, bit in self.causes:
            if self.shot_begin <= cycle < before:
                value |= bit
        return value

    def shot_start(self, cycle, number):
        self.shot_begin = cycle
        self.reported = 0
        self.shot = number

    def busy(self, now):
        # Spans that have ended are dropped, since the model asks in rising cycle order
        self.busy_spans = [(start, end) for start, end in self.busy_spans if end > now]
        return any(start <= now for start, _ in self.busy_spans)

    def ready(self, cycle):
        if self.flushed(cycle):
            return False
        if cycle + WINDOW_START <= self.last_end:
            return False
        if sum(1 for start, end in self.inflight if start <= cycle <= end) >= PKG["MEAS_INFLIGHT"]:
            return False
        if self.reset_span and self.reset_span[0] <= cycle <= self.reset_span[1]:
            return False
        return True

    def open_window(self, first, length, shot, herald=False, reset_first=False, lru=False,
                    deplete=False, shelved=False, capture=False, trace_bin=0):
        drawn = self.model.draw_outcome(self.qubit, first)
        ordinal = self.window_count
        self.window_count += 1
        window = Window(qubit=self.qubit, first=first, length=length, drawn=drawn, herald=herald,
                        reset_first=reset_first, lru=bool(lru), deplete=bool(deplete),
                        shelved=bool(shelved),
                        decided=self.model.overrides.get((self.qubit, ordinal), drawn),
                        setup=self.model.setup_for(self.qubit, shot), shot=shot)
        window.adc_fault = self.model.predicted_fault(self.qubit, first, length)
        window.capture, window.trace_bin = bool(capture) and not herald, int(trace_bin)
        self.model.windows.append(window)
        self.model.trace.opened(window)
        self.model.note_leakage(window)
        self.last_end = window.last
        if deplete:
            self.model.depletion(window)
        return window

    # Counter events are kept by the cycle of their strobe, so host writes can be replayed
    def count(self, name, cycle):
        self.counter_events[name].append(cycle)

    def counter_value(self, name, writes, sample=None):
        """Counter as a read sampled in `sample` returns it, or at the end without a sample.
        An event strobed in c acts at the end of c + 1, on top of a write executed then."""
        steps = [(cycle + 1, 1, None) for cycle in self.counter_events[name]]
        steps += [(cycle, 0, value) for cycle, qubit, counter, value in writes
                  if qubit in (None, self.qubit) and counter in (None, name)]
        value = self.counter_start[name]
        for cycle, _, load in sorted(steps, key=lambda s: s[:2]):
            if sample is not None and cycle >= sample:
                break
            value = load if load is not None else min(value + 1, COUNTER_MAX)
        return value

    def emit(self, record):
        if record.discard:
            self.count("discard", record.cycle)
        self.model.records.append(record)

    def result_arrives(self, window, shot, index):
        cycle = window.last + PKG["RESULT_LATENCY"]
        self.model.decoder.result(cycle, window, shot, index, self.accumulated(cycle))
        if not window.herald:
            self.model.feedback[self.qubit] = {"state": window.reported, "shot": shot & 0xFFFFFFFF,
                                               "index": index, "adc": window.adc_fault,
                                               "cycle": cycle}
            self.model.cleared.pop(self.qubit, None)
        if window.adc_fault:
            self.add_cause(cycle, "adc")
        if window.reported >= STATES["leakage"]:
            self.add_cause(cycle, "state")
            self.count("leakage", cycle + 1)
        return cycle

    def accept(self, cycle, length, reset, index, shot, lru=0, deplete=0, shelve=0, capture=0,
               trace_bin=0):
        # A shelved window waits out the lead after the shelve's port cycle c + 5
        first = cycle + WINDOW_START
        if shelve:
            first += self.model.setup_for(self.qubit, shot).shelve_lead
        window = self.open_window(first, length, shot, reset_first=bool(reset), lru=lru,
                                  deplete=deplete, shelved=shelve, capture=capture,
                                  trace_bin=trace_bin)
        window.index = index
        window.accepted = cycle
        arrival = window.last + PKG["RESULT_LATENCY"]
        self.inflight.append((cycle, arrival))
        timestamp = self.model.now_of(first)
        if reset:
            self.run_reset(cycle, window, shot, index, timestamp)
            return

        lru_count = 0
        if lru:
            record_cycle, lru_count = self.lru_slot(window, shot)
            if record_cycle <= self.last_record:
                raise ModelError(f"qubit {self.qubit}: LRU record in {record_cycle} behind the"
                                 f" record in {self.last_record}")
        else:
            # Records leave in window order, so a record due behind a pending LRU record follows it
            record_cycle = max(arrival + 1, self.last_record + 1)
        self.last_record = record_cycle

        def finish():
            self.result_arrives(window, shot, index)
            self.later(record_cycle, 1, lambda: self.measure_record(record_cycle, window, shot,
                                                                    timestamp, lru_count),
                       record=True)
        self.later(arrival, 0, finish)
        self.busy_spans.append((cycle, record_cycle))

    def lru_slot(self, window, shot):
        """Trigger of a plain measure with the LRU flag, in every case, and its record cycle."""
        setup = self.model.setup_for(self.qubit, shot)
        leaked = window.reported == STATES["leakage"]
        port = window.last + PKG["FEEDBACK_LATENCY"]
        pulse = setup.lru_pulse if leaked else setup.identity_pulse
        taken = self.model.trigger(self.qubit, port, pulse, 0, conditional=1, drawn=window.reported,
                                   lru=leaked)
        if leaked and taken:
            self.later(port + 2, 0, lambda: self.count("lru", port + 2), record=True)
        return port + 2, int(leaked and taken)

    def measure_record(self, cycle, window, shot, timestamp, lru_count=0):
        causes = self.accumulated(cycle)
        self.reported |= causes
        self.emit(Record(cycle=cycle, kind=KIND_MEASURE, qubit=self.qubit, shot=shot,
                         timestamp=timestamp, state=window.reported, causes=causes,
                         discard=int(causes != 0), lru_count=lru_count, window=window))

    def run_reset(self, accepted, first_window, shot, index, timestamp):
        """Rounds of a conditional reset, laid out in advance from the drawn outcomes."""
        model = self.model
        setup = model.setup_for(self.qubit, shot)
        latency = PKG["FEEDBACK_LATENCY"]
        gap = max(1, setup.pulse_slot + setup.settle)
        lru = first_window.lru
        shelved = first_window.shelved
        lead = setup.shelve_lead if shelved else 0
        end = first_window.last
        arrival = end + PKG["RESULT_LATENCY"]
        self.later(arrival, 0, lambda: self.result_arrives(first_window, shot, index))
        attempts = 0
        lru_count = 0
        heralded = 0
        herald_state = 0
        leakage_seen = int(first_window.reported >= STATES["leakage"])
        gave_up = False
        drive_faults = []

        # Shot errors (adc, timeout, channel, late) found from the acceptance on end the retries at
        # the next result the reset waits for, that result's own cycle included. Drive faults come
        # from plays and from the LRU slots of earlier measures
        errors = [c for c, bit in self.causes if bit & SHOT_ERRORS and c >= accepted]
        errors += [port + 1 for port in {t.port for t in model.triggers if t.qubit == self.qubit}
                   if port + 1 >= accepted and model.port_fault(self.qubit, port)]
        errors += [w.last + PKG["RESULT_LATENCY"] for w in model.windows
                   if w.qubit == self.qubit and w is not first_window and not w.herald and w.adc_fault
                   and w.last + PKG["RESULT_LATENCY"] >= accepted]

        # Readout faults come from the depletion triggers of earlier windows and of the reset's
        # own windows, which are laid out as the rounds go
        def shot_error_by(cycle):
            readout = [t.port + 1 for t in model.depletions if t.qubit == self.qubit and not t.taken]
            return any(accepted <= c <= cycle for c in errors + drive_faults + readout)

        # With the LRU flag a leakage result plays the lru pulse and goes on, and only ambiguous
        # ends the attempts by its state
        def ends_by_state(window):
            if lru:
                return window.reported == STATES["ambiguous"]
            return window.reported >= STATES["leakage"]

        result = first_window
        if result.adc_fault or ends_by_state(result) or shot_error_by(arrival):
            gave_up = True
        else:
            rounds = 0
            while True:
                mark = None
                if result.reported == STATES["excited"]:
                    pulse = setup.shelved_pi_pulse if result.shelved else setup.pi_pulse
                    mark = "shelved_pi" if result.shelved else None
                elif result.reported == STATES["leakage"]:
                    pulse = setup.lru_pulse
                else:
                    pulse = setup.identity_pulse
                leaked = result.reported == STATES["leakage"]
                port = end + latency
                attempts += 1
                self.later(port - 2, 0, lambda c=port - 2: self.count("attempts", c), record=True)
                if model.trigger(self.qubit, port, pulse, 0, conditional=1, drawn=result.reported,
                                 lru=leaked, mark=mark):
                    if leaked:
                        lru_count += 1
                        self.later(port + 2, 0, lambda c=port + 2: self.count("lru", c), record=True)
                else:
                    drive_faults.append(port + 1)
                rounds += 1
                if not setup.herald_enable:
                    break
                heralded = 1
                herald_first = end + latency + gap + 1
                if shelved:
                    # The shelve takes the herald window's place, which follows a lead later. It is
                    # withheld after a shot error found from the acceptance up to the cycle before
                    # its port cycle
                    if not shot_error_by(herald_first - 1):
                        if not model.trigger(self.qubit, herald_first, setup.shelve_pulse, 0,
                                             conditional=1, mark="shelve"):
                            drive_faults.append(herald_first + 1)
                    else:
                        model.withheld.append((self.qubit, shot, herald_first))
                    herald_first += lead
                herald = self.open_window(herald_first, setup.herald_length, shot, herald=True,
                                          lru=lru, deplete=first_window.deplete, shelved=shelved)
                herald.index = index
                herald.scheduled = end + PKG["RESULT_LATENCY"]
                end = herald.last
                arrival = end + PKG["RESULT_LATENCY"]
                self.later(arrival, 0, lambda w=herald: self.result_arrives(w, shot, index))
                herald_state = herald.reported
                if herald.reported >= STATES["leakage"]:
                    leakage_seen = 1
                if herald.reported != STATES["ground"] or herald.adc_fault:
                    self.later(arrival + 1, 0, lambda c=arrival + 1: self.count("herald_fail", c),
                               record=True)
                if herald.adc_fault or ends_by_state(herald):
                    gave_up = True
                    break
                if shot_error_by(arrival):
                    gave_up = True
                    break
                if herald.reported == STATES["ground"]:
                    break
                if rounds >= setup.retry_limit + 1:
                    gave_up = True
                    self.later(arrival, 0, lambda c=arrival: self.add_cause(c, "exhausted"))
                    break
                result = herald

        member = end + PKG["RESULT_LATENCY"] + PKG["ENGINE_LATENCY"]
        rounds_cycles = latency + gap + setup.herald_length + lead if setup.herald_enable else 0
        model.resets.append((self.qubit, shot, first_window.last, end, setup.retry_limit,
                             rounds_cycles))
        record_cycle = end + latency + 2
        if record_cycle <= self.last_record:
            raise ModelError(f"qubit {self.qubit}: reset record in {record_cycle} behind the"
                             f" record in {self.last_record}")
        self.last_record = record_cycle
        self.reset_span = (accepted, record_cycle)
        self.busy_spans.append((accepted, record_cycle))
        self.inflight.append((accepted, end + PKG["RESULT_LATENCY"]))
        self.later(member, 0, lambda: self.arrive(member))

        def record():
            causes = self.accumulated(record_cycle)
            self.reported |= causes
            self.emit(Record(cycle=record_cycle, kind=KIND_RESET, qubit=self.qubit, shot=shot,
                             timestamp=timestamp, state=first_window.reported,
                             herald_state=herald_state, attempts=attempts,
                             leakage_seen=leakage_seen, heralded=heralded, causes=causes,
                             discard=int(gave_up or causes != 0), lru_count=lru_count,
                             window=first_window))
        self.later(record_cycle, 1, record, record=True)

    def arrive(self, cycle):
        self.arrive_from = cycle

    def shot_end(self, cycle):
        def record():
            causes = self.accumulated(cycle + 1) & ~self.reported
            if causes:
                self.reported |= causes
                self.emit(Record(cycle=cycle + 1, kind=KIND_SHOT_ERROR, qubit=self.qubit,
                                 shot=self.shot, timestamp=self.model.now_of(cycle),
                                 causes=causes, discard=1))
            # Nothing is carried past the end of a shot, since a run after a stop has no shot start
            self.shot_begin = cycle + 1
            self.reported = 0
        self.later(cycle + 1, 1, record, record=True)


STOPPED, RUNNING, DRAINING, WAITING, BARRIER, RESET_WAIT, HALT_REQUESTED, HALTED = range(8)


class Lane:
    def __init__(self, model, qubit, program):
        self.model = model
        self.qubit = qubit
        self.program = program
        self.state = STOPPED
        self.pc = 0
        self.t0 = 0
        self.earliest = 0
        self.measures = 0
        self.bases = [0] * MEASURE_SOURCES
        self.counters = [0] * PKG["NUM_LOOP_COUNTERS"]
        self.shot = 0
        self.last_pc = 0
        self.held = None
        self.lost = False
        self.pending = None
        self.wait_act = None
        self.wait_stops = False
        self.stop_requested = False
        self.waiting_from = None
        self.arrive_from = None
        self.stopped_from = -1
        self.run_at = None

    @property
    def engine(self):
        return self.model.engines[self.qubit]

    @property
    def running(self):
        return self.state not in (STOPPED, HALTED)

    def running_in(self, cycle):
        """A WAIT that stops leaves the lane running up to the cycle of its shot end."""
        return self.running or self.state == STOPPED and cycle < self.stopped_from

    def arrived(self, now):
        if not self.running:
            return True
        return self.state == BARRIER and self.arrive_from is not None and now >= self.arrive_from

    def late(self, cycle):
        self.engine.add_cause(cycle, "late")

    # Group commands
    def run(self, cycle):
        if self.state != STOPPED or cycle < self.stopped_from:
            return
        self.state = RUNNING
        self.run_at = cycle
        self.pc = 0
        self.t0 = cycle
        self.earliest = cycle + 5
        self.held = None
        self.lost = False
        self.stop_requested = False
        self.shot = 0
        self.last_pc = 0
        self.measures = 0
        self.bases = [0] * MEASURE_SOURCES
        self.counters = [0] * len(self.counters)
        self.engine.shot_start(cycle, 0)

    def stop(self, cycle):
        # A waiting lane stops at once and takes no strobe of this cycle. A draining lane is at
        # the end of its shot, so its WAIT stops
        if self.state == WAITING:
            self.state = STOPPED
            self.held = None
            self.clear_entry_at(cycle)
        elif self.state == DRAINING:
            self.wait_stops = True
        elif self.running:
            self.stop_requested = True

    # Strobes
    def begin_cycle(self, now):
        if self.state == WAITING and self.held is not None and now == self.waiting_from:
            arrival, number = self.held
            self.held = None
            self.take(now, arrival, number)

    def strobe(self, cycle, number, lose):
        """`lose`: some member of the group held a strobe at the start of this cycle."""
        # The lane is still stopped in the cycle of its run_i, so a strobe then is ignored
        if not self.running or cycle == self.run_at:
            return
        if lose:
            self.lost = True
        elif self.state == WAITING and cycle >= self.waiting_from:
            self.take(cycle, cycle, number)
        else:
            self.held = (cycle, number)

    def clear_entry_at(self, last):
        # The source's entry is empty from the cycle after the lane's last cycle before it is
        # stopped, so a lookup acting in that last cycle already misses it
        self.model.at(last, -2, lambda: self.model.clear_entry(self.qubit, "cleared"))

    def take(self, cycle, arrival, number):
        # Empty from k + 1, so a lookup acting in the take cycle k already misses it
        self.model.clear_entry(self.qubit, "cleared")
        self.model.shot_started(self.qubit, cycle, number)
        self.state = RUNNING
        self.t0 = arrival
        self.earliest = cycle + PKG["STROBE_GAP"]
        self.shot = number
        self.measures = 0
        self.bases = [0] * MEASURE_SOURCES
        self.counters = [0] * len(self.counters)
        self.engine.shot_start(cycle, number)
        if self.lost:
            self.lost = False
            self.late(cycle + 1)

    def halt(self):
        self.model.decoder.lane_halted(self)
        self.state = HALTED
        self.pending = None
        self.held = None

    def restart(self):
        self.state = STOPPED
        self.pending = None
        self.held = None
        self.lost = False
        self.pc = 0
        self.last_pc = 0
        self.measures = 0
        self.bases = [0] * MEASURE_SOURCES
        self.counters = [0] * len(self.counters)
        self.arrive_from = None

    def release(self, cycle):
        if self.state == BARRIER or (self.state == RESET_WAIT and self.pending is None):
            self.state = RUNNING
            self.t0 = cycle
            self.earliest = cycle + PKG["RELEASE_GAP"]
            self.arrive_from = None

    # One cycle
    def step(self, now):
        if not self.running:
            return
        if self.pending is not None and now >= self.pending["present"]:
            if self.engine.ready(now):
                request = self.pending
                self.pending = None
                # Only a shelved request accepted in A + 1 takes its drive slot, like a PLAY of
                # the act cycle. A late one plays no shelve
                if request["shelve"] and now == request["present"]:
                    setup = self.model.setup_for(self.qubit, self.shot)
                    self.model.trigger(self.qubit, now - PKG["LANE_ISSUE_DEPTH"] + PKG["PLAY_LATENCY"],
                                       setup.shelve_pulse, 0, conditional=0, busy_from=now,
                                       mark="shelve")
                self.engine.accept(now, request["length"], request["reset"], request["index"],
                                   self.shot, request["lru"], request["deplete"], request["shelve"],
                                   request["capture"], request["bin"])
                self.earliest = max(self.earliest, now)
            elif now == self.pending["present"]:
                self.late(now + 1)
                if self.pending["shelve"]:
                    self.model.late_shelves.append((self.qubit, self.shot, now))

        if self.state == DRAINING:
            if (now >= self.wait_act + 2 and not self.engine.busy(now)
                    and not self.model.drive_busy(self.qubit, now) and self.pending is None):
                self.model.at(now + 1, 1, lambda: self.engine.shot_end(now + 1))
                self.model.shot_ends.append((self.qubit, now + 1))
                self.model.shot_end_of.setdefault((self.qubit, self.shot), []).append(now + 1)
                if self.wait_stops:
                    self.state = STOPPED
                    self.stopped_from = now + 2
                    self.clear_entry_at(now + 1)
                else:
                    self.state = WAITING
                    self.waiting_from = now + 2
            return

        if self.state != RUNNING:
            return
        if self.pc >= INSTR_DEPTH:
            # Run-off: no timestamp, never late
            if now >= self.earliest:
                self.request_halt(now, INSTR_DEPTH - 1, HDR.HALT_RUNOFF)
            return
        if self.pc >= len(self.program) or self.program[self.pc] is None:
            raise ModelError(f"lane {self.qubit} reached PC {self.pc}, which the case does not write")
        instruction = self.program[self.pc]
        if instruction.op == "measure" and self.pending is not None:
            return
        planned = self.t0 + instruction.ts
        if now < max(planned, self.earliest):
            return
        self.act(now, instruction, now > planned and instruction.op != "wait")

    def act(self, now, instruction, late):
        if late:
            self.late(now + 1)
        op = instruction.op
        self.earliest = now + 1
        self.last_pc = self.pc
        self.pc += 1
        if op == "wait":
            self.state = DRAINING
            self.wait_act = now
            self.wait_stops = bool(instruction.stop) or self.stop_requested
        elif op == "play":
            self.model.trigger(self.qubit, now + PKG["PLAY_LATENCY"], instruction.pulse,
                               instruction.phase_reset, conditional=0, busy_from=now + 1)
        elif op == "feedforward":
            self.model.feedforward(self, now, instruction)
        elif op == "measure":
            index = min(self.measures, INDEX_NONE)
            self.measures = min(self.measures + 1, INDEX_NONE)
            self.pending = {"present": now + PKG["LANE_ISSUE_DEPTH"], "length": instruction.length,
                            "reset": instruction.reset, "lru": instruction.lru,
                            "deplete": instruction.deplete, "shelve": instruction.shelve,
                            "capture": instruction.capture, "bin": instruction.bin,
                            "index": index}
            if instruction.reset:
                self.state = RESET_WAIT
        elif op == "branch":
            index = min(self.bases[instruction.source] + instruction.index, INDEX_NONE)
            entry = self.model.feedback.get(instruction.source)
            hit = (entry is not None and entry["shot"] == (self.shot & 0xFFFFFFFF)
                   and entry["index"] == index and index != INDEX_NONE)
            self.model.branches.append((self.qubit, self.shot, now, index, hit))
            if hit and entry["cycle"] == now:
                self.model.deadline_hits += 1
            if hit and entry["adc"]:
                self.engine.add_cause(now + 3, "adc")
            if hit and entry["state"] >= STATES["leakage"]:
                self.engine.add_cause(now + 3, "state")
            if hit and (instruction.states >> entry["state"]) & 1:
                self.jump(now, instruction)
            else:
                self.earliest = now + 3
                if not hit:
                    self.engine.add_cause(now + 3, "timeout")
        elif op == "advance":
            self.bases[instruction.source] = min(self.bases[instruction.source] + instruction.count,
                                                 INDEX_NONE)
        elif op == "advance_table":
            mask = self.model.tables[instruction.table].value("mask", now)
            for source in range(MEASURE_SOURCES):
                if (mask >> source) & 1:
                    self.bases[source] = min(self.bases[source] + instruction.count, INDEX_NONE)
        elif op == "count":
            counter = instruction.counter
            if self.counters[counter] + 1 < instruction.iterations:
                self.counters[counter] += 1
                self.jump(now, instruction)
            else:
                self.counters[counter] = 0
        elif op == "barrier":
            self.state = BARRIER
            self.arrive_from = now + 1
        elif op == "illegal":
            self.request_halt(now, self.last_pc, instruction.halt_cause)

    def request_halt(self, now, pc, cause):
        # Halt request in now + 1, group halt in the cycle after
        self.state = HALT_REQUESTED
        self.last_pc = pc
        halt = now + 2
        group = self.model.group_of(self.qubit)
        group.halts_due.add(halt)
        self.model.at(halt, -1, lambda: group.halt(halt, self.qubit, pc, cause))

    def jump(self, now, instruction):
        if instruction.target >= len(self.program) or self.program[instruction.target] is None:
            raise ModelError(f"lane {self.qubit} jumps to PC {instruction.target}, which the case"
                             " does not write")
        target = self.program[instruction.target]
        gap = PKG["REFETCH_GAP"]
        if target.ts <= instruction.ts:
            self.t0 = now + gap - target.ts
        self.earliest = now + gap
        self.pc = instruction.target


class Group:
    def __init__(self, model, members, watchdog=0):
        self.model = model
        self.members = members
        self.quiet_until = -1
        self.watchdog = watchdog
        self.waited_from = None
        self.halted_at = None
        self.status = None
        # Keep every halt cycle, so that a member's later request cannot hide an earlier one from a
        # restart
        self.halts_due = set()
        self.flushed_at = None
        self.changes = [(-(1 << 60), None)]

    def holds_strobe(self):
        return any(self.model.lanes[q].held is not None for q in self.members)

    def evaluate(self, now):
        if self.halted_at is not None:
            return
        self.watch(now)
        if now <= self.quiet_until:
            return
        states = [self.member_state(now, q) for q in self.members]
        if all(a for a, _ in states) and any(w for _, w in states):
            release = now + PKG["BARRIER_LATENCY"]
            self.quiet_until = now + 2
            self.model.at(release, 2, lambda: self.release(release))

    def release(self, cycle):
        if self.halted_at is not None:
            return
        for q in self.members:
            self.model.lanes[q].release(cycle)
            self.model.engines[q].arrive_from = None

    def member_state(self, now, q):
        lane = self.model.lanes[q]
        engine = self.model.engines[q]
        engine_arrived = engine.arrive_from is not None and now >= engine.arrive_from
        lane_arrived = lane.arrived(now)
        waits = engine_arrived or (lane.running and lane.state == BARRIER and lane_arrived)
        return lane_arrived or engine_arrived, waits

    def watch(self, now):
        """Barrier watchdog: waited in every cycle from a to a + L - 1 halts in a + L + 1."""
        states = [self.member_state(now, q) for q in self.members]
        if not (any(w for _, w in states) and not all(a for a, _ in states)):
            self.waited_from = None
            return
        if self.waited_from is None:
            self.waited_from = now
        if self.watchdog and now - self.waited_from + 1 == self.watchdog:
            lane = min(q for q, (a, _) in zip(self.members, states) if not a)
            pc = self.model.lanes[lane].last_pc
            self.halts_due.add(now + 2)
            self.model.at(now + 2, -1, lambda: self.halt(now + 2, lane, pc, HDR.HALT_WATCHDOG))

    def halt(self, cycle, lane, pc, cause):
        # A request made in the flush cycle of a restart came from before the flush
        if self.flushed_at is not None and cycle == self.flushed_at + 1:
            return
        if self.halted_at is not None:
            # Requests of one cycle: the lowest-numbered member is recorded
            if cycle == self.halted_at and lane < self.status[0]:
                self.status = (lane, pc, cause)
                self.model.halts[-1] = (cycle, lane, pc, cause)
                self.note(cycle)
            return
        self.halted_at = cycle
        self.status = (lane, pc, cause)
        self.note(cycle)
        self.quiet_until = 1 << 60
        self.model.halts.append((cycle, lane, pc, cause))
        for q in self.members:
            self.model.lanes[q].halt()
            self.model.engines[q].halt(cycle)

    def restart(self, cycle):
        """A running group is flushed like a halt first, with halt records, then restarted."""
        # A halt request or watchdog trip in the command's cycle wins, whether the group is running
        # or already halted
        if cycle in self.halts_due:
            return
        # Members as they were in the command's own cycle, one before they see it
        running = any(self.model.lanes[q].running_in(cycle - 1) for q in self.members)
        if self.halted_at is None and running:
            self.flushed_at = cycle
            self.model.restart_flushes.append((cycle, tuple(self.members)))
            for q in self.members:
                self.model.lanes[q].halt()
                self.model.engines[q].halt(cycle)
        self.halted_at = None
        self.status = None
        self.note(cycle)
        self.quiet_until = -1
        self.waited_from = None
        for q in self.members:
            self.model.lanes[q].restart()
            self.model.engines[q].restart(cycle)

    def note(self, cycle):
        """Keeps the status, None or (lane, PC, cause), that the group holds from `cycle` on."""
        if self.changes[-1][0] == cycle:
            self.changes.pop()
        if self.changes[-1][1] != self.status:
            self.changes.append((cycle, self.status))

    def status_in(self, cycle):
        """The status held in `cycle` and the cycle it was set in."""
        return next((start, status) for start, status in reversed(self.changes) if start <= cycle)


# Qubit configuration

def qubit_setups(case):
    feedlines = case["feedlines"]
    per_feedline = case["qubits_per_feedline"]
    defaults = dict(case.get("qubits", {}).get("default", {}))
    setups = []
    for q in range(feedlines * per_feedline):
        cfg = dict(defaults)
        cfg.update(case.get("qubits", {}).get(q, {}))
        local = q % per_feedline
        spread = np.random.default_rng(int(case["seed"]) * 1000 + q)
        freq = int(cfg.get("freq", (2 * local + 3) << 26))
        freq = (freq + int(spread.integers(-1, 2) * int(cfg.get("freq_offset", 0)))) & 0xFFFFFFFF
        phase = int(cfg.get("phase", (q * 0x1357_9BDF) & 0xFFFFFFFF))
        tone_phase = int(cfg.get("tone_phase", phase))
        angles = cfg.get("angles", [0.0, 180.0, 90.0])
        amplitudes = cfg.get("amplitudes", [cfg.get("amplitude", 150.0)] * len(angles))
        points = [float(a) * complex(math.cos(math.radians(b)), math.sin(math.radians(b)))
                  for a, b in zip(amplitudes, angles)]
        for low, high in cfg.get("probes", []):
            points.append((points[STATES[low]] + points[STATES[high]]) / 2)
        # Without probes an ambiguous draw still needs a tone, so it sends the point halfway
        # between ground and excited. Only boundaries that vote cyclically there read it as
        # ambiguous
        if len(points) == 3:
            points.append((points[0] + points[1]) / 2)
        points = tuple(points)
        entries = per_qubit(case.get("programs"), q, [])
        if isinstance(entries, dict):
            entries = list(entries.values())
        lengths = [int(e[2]) for e in entries if e[1] == "measure" and 4 <= int(e[2]) <= 1024]
        if cfg.get("herald"):
            lengths.append(int(cfg.get("herald_length", 16)))
        kernel_words = int(cfg.get("kernel_words", max(lengths, default=4)))
        if lengths and max(lengths) > kernel_words:
            raise ModelError(f"qubit {q}: windows of {max(lengths)} words need as many weights")
        magnitude = float(cfg.get("kernel_magnitude", 16384))
        rotation = math.radians(float(cfg.get("kernel_rotation", 17.0 * q)))
        ripple = float(cfg.get("kernel_ripple", 0.0))
        profile = 1.0 + ripple * spread.uniform(-1.0, 1.0, kernel_words)
        kernel_i = np.zeros(sig.KERNEL_DEPTH, dtype=np.int64)
        kernel_q = np.zeros(sig.KERNEL_DEPTH, dtype=np.int64)
        kernel_i[:kernel_words] = np.clip(np.round(magnitude * math.cos(rotation) * profile),
                                          -32768, 32767)
        kernel_q[:kernel_words] = np.clip(np.round(magnitude * math.sin(rotation) * profile),
                                          -32768, 32767)
        shift = int(cfg.get("shift", 17))
        threshold_shift = cfg.get("threshold_shift")
        # Rows a, b and c of the three boundaries, where a null keeps the fitted coefficient
        rows = cfg.get("boundaries")
        if rows and None not in sum(rows, []):
            coef_a, coef_b, coef_c = (tuple(int(v) for v in row) for row in rows)
            threshold_shift = int(threshold_shift or 0)
        else:
            centres = calibrate(freq, phase, tone_phase, points[:3], kernel_i, kernel_q, shift,
                                int(cfg.get("calibrate_length", kernel_words)))
            fit = sig.fit_boundaries(centres, threshold_shift)
            coef_a, coef_b, coef_c = fit[:3]
            threshold_shift = int(fit[3]) if len(fit) > 3 else int(threshold_shift or 0)
            if rows:
                coef_a, coef_b, coef_c = (tuple(int(fitted) if given is None else int(given)
                                                for given, fitted in zip(row, fit[k]))
                                          for k, row in enumerate(rows))
        tracking = tracking_settings(cfg.get("track"), q, freq, phase, tone_phase, points,
                                     kernel_i, kernel_q, shift, kernel_words)
        drift = drift_rates(cfg.get("drift"), cfg.get("probes", []), len(points))
        depletion_pulse = int(cfg.get("depletion_pulse", 0))
        depletion_delay = int(cfg.get("depletion_delay", 0))
        if not 0 <= depletion_pulse < 1 << PKG["PULSE_ID_WIDTH"]:
            raise ModelError(f"qubit {q}: no pulse ID {depletion_pulse}")
        if not 0 <= depletion_delay <= PKG["DEPLETION_DELAY_MAX"]:
            raise ModelError(f"qubit {q}: depletion delay {depletion_delay} out of range")
        shelving = shelve_settings(cfg, q)
        setups.append(QubitSetup(
            index=q, feedline=q // per_feedline, freq=freq, phase=phase, shift=shift,
            coef_a=tuple(coef_a), coef_b=tuple(coef_b), coef_c=tuple(coef_c),
            threshold_shift=threshold_shift, kernel_i=kernel_i, kernel_q=kernel_q,
            kernel_words=kernel_words,
            tone=sig.ReadoutTone(freq=freq, points=points, phase=tone_phase),
            pi_pulse=int(cfg.get("pi_pulse", 0x80 + q)),
            identity_pulse=int(cfg.get("identity_pulse", 0x40 + q)),
            lru_pulse=int(cfg.get("lru_pulse", 0xC0 + q)),
            ff_pulses=tuple(int(v) for v in cfg.get("ff_pulses", (0x60 + q, 0xA0 + q, 0xE0 + q))),
            pulse_slot=int(cfg.get("pulse_slot", 8)), settle=int(cfg.get("settle", 4)),
            herald_length=int(cfg.get("herald_length", 16)),
            retry_limit=int(cfg.get("retry_limit", 0)),
            herald_enable=bool(cfg.get("herald", False)), group=int(cfg.get("group", q)),
            track=tracking or track.TrackSettings(), track_written=tracking is not None,
            drift=drift, drift_from=int((cfg.get("drift") or {}).get("from", 0)),
            depletion_pulse=depletion_pulse, depletion_delay=depletion_delay,
            depletion_written="depletion_pulse" in cfg or "depletion_delay" in cfg, **shelving))
    return setups


SHELVE_FIELDS = ("shelve_pulse", "shelved_pi_pulse", "shelve_lead", "shelve_map")
SHELVE_RESET = {"shelve_pulse": 0, "shelved_pi_pulse": 0, "shelve_lead": 1,
                "shelve_map": ("ground", "excited", "excited", "ambiguous")}


def shelve_settings(cfg, qubit):
    """Shelving fields of a qubit, at the SHELVE register's reset value where the case gives none.
    The map lists the reported class of ground, excited, leakage and ambiguous in that order."""
    fields = {name: cfg.get(name, SHELVE_RESET[name]) for name in SHELVE_FIELDS}
    for name in ("shelve_pulse", "shelved_pi_pulse"):
        if not 0 <= int(fields[name]) < 1 << PKG["PULSE_ID_WIDTH"]:
            raise ModelError(f"qubit {qubit}: no pulse ID {fields[name]}")
    lead = int(fields["shelve_lead"])
    if not PKG["SHELVE_LEAD_MIN"] <= lead < 1 << PKG["SHELVE_LEAD_WIDTH"]:
        raise ModelError(f"qubit {qubit}: shelve lead {lead} out of range")
    mapping = tuple(STATES[v] if isinstance(v, str) else int(v) for v in fields["shelve_map"])
    if len(mapping) != len(STATES) or not all(0 <= v < len(STATES) for v in mapping):
        raise ModelError(f"qubit {qubit}: a shelve map has one class for each of the four")
    return {"shelve_pulse": int(fields["shelve_pulse"]),
            "shelved_pi_pulse": int(fields["shelved_pi_pulse"]), "shelve_lead": lead,
            "shelve_map": mapping, "shelve_written": any(name in cfg for name in SHELVE_FIELDS)}


def tracking_settings(spec, qubit, freq, phase, tone_phase, points, kernel_i, kernel_q, shift,
                      kernel_words):
    """Tracking fields of a qubit's configuration, or None where the case leaves them at reset."""
    if spec is None:
        return None
    spec = dict(spec)
    unknown = set(spec) - {"enable", "k", "length", "limit", "margins", "references"}
    if unknown:
        raise ModelError(f"qubit {qubit}: unknown tracking settings {sorted(unknown)}")
    length = int(spec.get("length", kernel_words))
    references = spec.get("references", "calibrated")
    if references == "calibrated":
        centres = calibrate(freq, phase, tone_phase, points[:3], kernel_i, kernel_q, shift, length)
        references = [(int(c.real), int(c.imag)) for c in centres]
    limit = spec.get("limit", [0xFFFFFFFF, 0xFFFFFFFF])
    if not isinstance(limit, list):
        limit = [limit, limit]
    settings = track.TrackSettings(
        enable=bool(spec.get("enable", True)), shift=int(spec.get("k", 0)), length=length,
        limit_i=int(limit[0]), limit_q=int(limit[1]),
        margins=tuple(int(m) for m in spec.get("margins", [0, 0, 0])),
        references=tuple((int(i), int(q)) for i, q in references))
    try:
        settings.check()
    except track.TrackError as error:
        raise ModelError(f"qubit {qubit}: {error}") from error
    return settings


def drift_rates(spec, probes, count):
    """Move of every point of the tone per shot. A probe moves with the middle of its pair, and
    without probes the ambiguous point sits between ground and excited."""
    if not spec:
        return ()
    unknown = set(spec) - {"ground", "excited", "leakage", "from"}
    if unknown:
        raise ModelError(f"unknown drift settings {sorted(unknown)}")
    rates = [complex(*(float(v) for v in spec.get(name, [0.0, 0.0])))
             for name in ("ground", "excited", "leakage")]
    pairs = [(STATES[low], STATES[high]) for low, high in probes] or [(0, 1)]
    rates += [(rates[low] + rates[high]) / 2 for low, high in pairs]
    return tuple(rates[:count])


def calibrate(freq, phase, tone_phase, points, kernel_i, kernel_q, shift, length):
    """Integrated centre of every state, from noiseless windows through the integer model."""
    tone = sig.ReadoutTone(freq=freq, points=tuple(points), phase=tone_phase)
    centres = []
    for state in range(len(points)):
        trace = sig.make_feedline_trace(length + 2, [tone], [sig.Measurement(0, 1, length, state)],
                                        noise=0.0)
        aligned, fault = sig.align(trace.raw, 0, trace.valid, trace.overrange)
        config = sig.QubitConfig(freq=freq, phase=phase, kernel_i=kernel_i, kernel_q=kernel_q,
                                 shift=shift)
        result = sig.measure(aligned, fault, 1, length, config)
        centres.append(complex(result.i, result.q))
    return centres


def altered_setup(case, qubit, fields):
    """The qubit's configuration with some fields changed. A mapping such as track is merged
    with the one it changes."""
    altered = dict(case)
    tables = dict(case.get("qubits", {}))
    merged = dict(tables.get("default", {}))
    merged.update(tables.get(qubit, {}))
    for name, value in fields.items():
        if isinstance(value, dict) and isinstance(merged.get(name), dict):
            value = {**merged[name], **value}
        merged[name] = value
    tables[qubit] = merged
    altered["qubits"] = tables
    return qubit_setups(altered)[qubit]


def uses_tracking(case):
    """Cases with tracking settings, drifting responses or copies during the run."""
    qubits = case.get("qubits") or {}
    host = {str(entry[2]).rstrip("@") for entry in case.get("host", [])}
    return bool(case.get("apply")) or bool(host & {"snap", "track_status"}) or any(
        "track" in (cfg or {}) or "drift" in (cfg or {}) for cfg in qubits.values())


def per_qubit(table, qubit, fallback=None):
    """Entry of a table keyed by qubit number, or by 'default'."""
    if table is None:
        return fallback
    if qubit in table:
        return table[qubit]
    return table.get("default", fallback)


class Model:
    def __init__(self, case, rng):
        import heapq
        self.heapq = heapq
        self.case = case
        self.rng = rng
        self.qubits = qubit_setups(case)
        self.count = len(self.qubits)
        # Configurations copied during the run, by the shot whose start takes them
        self.changes = {q: [] for q in range(self.count)}
        self.copy_at_shot = {q: {} for q in range(self.count)}
        change = case.get("reconfigure")
        if change:
            qubit = int(change["qubit"])
            setup = altered_setup(case, qubit, change["fields"])
            self.changes[qubit].append((int(change["takes_effect"]), setup))
            self.copy_at_shot[qubit][int(change["takes_effect"])] = setup
        self.tracking = uses_tracking(case)
        self.shot_starts = []
        self.reloads = {q: [] for q in range(self.count)}
        self.exact_applies = []
        self.setup_applies = {}
        self.trackers = {}
        self.snap_requests = []
        self.status_reads = []
        self.now_offset = 0
        self.events = []
        self.serial = 0
        self.feedback = {}
        self.windows = []
        self.records = []
        self.triggers = []
        self.drive_spans = {q: [] for q in range(self.count)}
        self.depletions = []
        self.readout_spans = {q: [] for q in range(self.count)}
        self.readout_low = set()
        self.shot_ends = []
        self.shot_end_of = {}
        self.halts = []
        self.restart_flushes = []
        self.resets = []
        self.branches = []
        self.deadline_hits = 0
        self.cleared = {}
        self.lookups = []
        self.withheld = []
        self.late_shelves = []
        self.ff_accesses = []
        self.tables = [FfTable(n) for n in range(FF_TABLES)]
        for setup in table_setups(case):
            table = self.tables[setup["table"]]
            for name in ("enable", "mask", "states"):
                table.settings[name] = [(-(1 << 60), setup[name])]
            for index, word in setup["entries"].items():
                table.entries[index] = [(-(1 << 60), word)]
        self.strobes = {}
        self.commands = {}
        self.overrides = {}
        self.outcome_queue = {}
        for q in range(self.count):
            explicit = per_qubit(case.get("outcomes"), q, None)
            self.outcome_queue[q] = list(explicit) if isinstance(explicit, list) else []
        self.ready_low = set()
        self.leaked_after = {}
        self.counter_writes = []
        self.counter_reads = []
        self.loose_counter_accesses = []
        self.group_reads = []
        self.host_group_commands = []
        self.overrange = []
        self.invalid = []
        trace = case.get("trace", {})
        self.rotation = [int(r) for r in trace.get("rotation", [0] * case["feedlines"])]
        self.engines = [Engine(self, q) for q in range(self.count)]
        programs = case.get("programs", {})
        self.programs = []
        for q in range(self.count):
            entries = per_qubit(programs, q, [[0, "wait"], [0, "stop"]])
            if isinstance(entries, dict):
                # Sparse program by PC, the words between are never written
                words = [None] * (max(int(pc) for pc in entries) + 1)
                for pc, entry in entries.items():
                    words[int(pc)] = parse_instruction(entry)
                self.programs.append(words)
            else:
                self.programs.append([parse_instruction(entry) for entry in entries])
        self.lanes = [Lane(self, q, self.programs[q]) for q in range(self.count)]
        members = {}
        for q, setup in enumerate(self.qubits):
            members.setdefault(setup.group, []).append(q)
        watchdogs = case.get("watchdog", {})
        self.groups = {g: Group(self, m, int(watchdogs.get(g, 0))) for g, m in members.items()}
        self.decoder = aq_decoder.Decoder(self, case, HDR)
        self.trace = aq_trace.TraceUnit(self, case)

    def setup_for(self, qubit, shot):
        setup = self.qubits[qubit]
        for takes_effect, changed in sorted(self.changes[qubit], key=lambda c: c[0]):
            if shot >= takes_effect:
                setup = changed
        return setup

    # Copies of the shadows. A copy made at the end of cycle a reloads the tracking in a + 1

    def copy(self, qubit, made, setup):
        self.reloads[qubit].append((made + 1, setup.active_set()))

    def shot_started(self, qubit, cycle, number):
        """The lane takes a strobe in `cycle`. A copy that waits for it is made at the end of the
        next cycle."""
        self.shot_starts.append((qubit, cycle))
        setup = self.copy_at_shot[qubit].pop(number, None)
        if setup is not None:
            self.copy(qubit, cycle + 1, setup)
        for entry in list(self.exact_applies):
            apply_qubit, execute, setup, _ = entry
            if apply_qubit == qubit and execute <= cycle + 1:
                self.exact_applies.remove(entry)
                self.changes[qubit].append((number, setup))
                self.copy(qubit, cycle + 1, setup)

    def idle_copies(self, now):
        """Copies of APPLY writes that an idle qubit takes, decided on its idle flag of `now`."""
        for entry in list(self.exact_applies):
            qubit, execute, setup, _ = entry
            lane = self.lanes[qubit]
            if now + 1 < execute or lane.running_in(now):
                continue
            if self.engines[qubit].busy(now) or self.drive_busy(qubit, now):
                continue
            self.exact_applies.remove(entry)
            self.changes[qubit].append((lane.shot + 1, setup))
            self.copy(qubit, now + 1, setup)

    def group_of(self, qubit):
        return self.groups[self.qubits[qubit].group]

    def at(self, cycle, priority, action):
        self.serial += 1
        self.heapq.heappush(self.events, (cycle, priority, self.serial, action))

    def now_of(self, cycle):
        return cycle - self.now_offset

    def draw_outcome(self, qubit, first):
        # Leakage persists: after a window drawn as leakage every drawn window of the qubit reads
        # leakage, until an lru pulse is taken at its port before the window's first word. The
        # draw is made anyway to keep the random sequence, and explicit outcomes always win
        queue = self.outcome_queue[qubit]
        if queue:
            value = queue.pop(0)
            return STATES[value] if isinstance(value, str) else int(value)
        weights = per_qubit(self.case.get("draw"), qubit, {"ground": 0.5, "excited": 0.5})
        names = list(weights)
        chances = np.array([float(weights[n]) for n in names])
        drawn = STATES[names[self.rng.choice(len(names), p=chances / chances.sum())]]
        leaked_after = self.leaked_after.get(qubit)
        if leaked_after is not None:
            if any(t.qubit == qubit and t.lru and leaked_after < t.port < first
                   and (qubit, t.port) not in self.ready_low for t in self.triggers):
                del self.leaked_after[qubit]
            else:
                drawn = STATES["leakage"]
        return drawn

    def note_leakage(self, window):
        # By the drawn state, so that a second pass with the signal path's decisions keeps the draws
        if window.drawn == STATES["leakage"]:
            self.leaked_after[window.qubit] = window.last
        else:
            self.leaked_after.pop(window.qubit, None)

    def predicted_fault(self, qubit, first, length):
        feedline = self.qubits[qubit].feedline
        rotation = self.rotation[feedline]
        last = first + length - 1
        words = set()
        for f, cycle, sample in self.overrange:
            if f == feedline:
                words.add(cycle if sample < 4 - rotation else cycle + 1)
        for f, cycle in self.invalid:
            if f == feedline:
                words.add(cycle)
                if rotation:
                    words.add(cycle + 1)
        return any(first <= w <= last for w in words)

    def clear_entry(self, qubit, reason):
        """Source entry emptied by a flush, a shot strobe or a stop, seen by lookups from now on."""
        if self.feedback.pop(qubit, None) is not None:
            self.cleared[qubit] = reason

    def feedforward(self, lane, now, instruction):
        """Lookup of a FEEDFORWARD acting in `now`, on the entries a BRANCH would see, with the
        enable as the register holds it a cycle later."""
        table = self.tables[instruction.table]
        port = now + PKG["PLAY_LATENCY"]
        mask = table.value("mask", now)
        states = table.value("states", now)
        miss = None if table.value("enable", now + 1) else "disabled"
        syndrome = 0
        adc = False
        absent = False
        arrivals = []
        for bit, source in enumerate(sources_of(mask)):
            index = min(lane.bases[source] + instruction.index, INDEX_NONE)
            entry = self.feedback.get(source) if source < self.count else None
            if entry is None:
                kind = self.cleared.get(source, "absent") if source < self.count else "absent"
                absent = True
            elif entry["shot"] != lane.shot & 0xFFFFFFFF or entry["index"] != index \
                    or index == INDEX_NONE:
                kind = "stale"
            else:
                kind = None
                syndrome |= ((states >> entry["state"]) & 1) << bit
                adc = adc or entry["adc"]
                arrivals.append(entry["cycle"])
            miss = miss or kind
        word = table.entry(syndrome, now) if miss is None else 0
        if word is None:
            raise ModelError(f"lane {lane.qubit} in {now}: entry {syndrome} of table"
                             f" {instruction.table} was never written")
        code = (word >> (PKG["FF_CODE_WIDTH"] * lane.qubit)) & FF_CODE_MASK
        setup = self.setup_for(lane.qubit, lane.shot)
        pulse = setup.ff_pulses[code - 1] if code else setup.identity_pulse
        last = max(arrivals, default=None)
        lookup = Lookup(qubit=lane.qubit, shot=lane.shot, act=now, port=port,
                        table=instruction.table, index=instruction.index, miss=miss,
                        syndrome=syndrome, word=word, code=code, pulse=pulse, adc=adc,
                        deadline=miss is None and last == now,
                        last_end=-1 if last is None else last - PKG["RESULT_LATENCY"],
                        absent=absent)
        self.lookups.append(lookup)

        # The timeout or adc mark is reported with the slot's fault report in the cycle after the
        # port cycle. It is entered now, so that a reset accepted before the report counts it, and
        # a halt that cancels the lookup takes it back
        engine = lane.engine
        report = port + 1
        if miss is None:
            self.trigger(lane.qubit, port, pulse, 0, conditional=0, busy_from=now + 1,
                         lookup=lookup)
        else:
            self.drive_spans[lane.qubit].append((now + 1, report))
        if miss or adc:
            lookup.cause = (report, CAUSE["timeout" if miss else "adc"])
            engine.causes.append(lookup.cause)

    def in_flight(self, table, cycle):
        """Lookups of a table in flight in `cycle`, and whether that holds for certain. A lookup
        that a halt of its lane's group cancelled before `cycle` may or may not still count."""
        found = [k for k in self.lookups
                 if k.table == table and k.act + 1 <= cycle <= k.port]
        sure = [k for k in found if k.cancelled is None or k.cancelled > cycle]
        return bool(found), bool(sure) == bool(found)

    def ff_access(self, op, name, table, element, value, mask, resp, start, timed):
        """A host access of a table, offered in `start` (cycle 0 of the access)."""
        if name not in FF_REGISTERS:
            raise ModelError(f"no feedforward register {name}")
        if not 0 <= table < FF_TABLES:
            raise ModelError(f"no feedforward table {table}")
        access = FfAccess(op=op, name=name, table=table, element=element, value=value,
                          mask=mask, resp=resp, start=start, timed=timed)
        # An entry read whose cycle 1 meets the execute cycle of an FF_CTRL or entry write waits
        # a cycle, since both need the RAM ports
        if op == "rd" and name == "FF_ENTRY" and any(
                a.op == "wr" and a.name in ("FF_CTRL", "FF_ENTRY") and a.start + 2 == start + 1
                for a in self.ff_accesses):
            access.start = start = start + 1
        self.ff_accesses.append(access)
        self.at(start + 2, -3, lambda: self.ff_execute(access))
        return access

    def ff_open(self, table, cycle):
        """FF_STATUS.OPEN: the table is disabled and none of its lookups is in flight."""
        busy, sure = self.in_flight(table, cycle)
        if not sure:
            raise ModelError(f"table {table} in {cycle}: a lookup that a halt cancelled may or may"
                             " not still be in flight, which the specification leaves open")
        return not self.tables[table].value("enable", cycle) and not busy

    def ff_execute(self, access):
        """The access's check, write or sample. A write is checked and executed in cycle 2 and
        holds from cycle 3. A read samples in cycle 2, where a mask or state set is checked, and
        an entry read is checked in cycle 1, when it asks the RAM."""
        table = self.tables[access.table]
        start = access.start
        name = access.name
        check = start + (1 if access.op == "rd" and name == "FF_ENTRY" else 2)
        taken = name in ("FF_CTRL", "FF_STATUS") or self.ff_open(access.table, check)
        field = {"FF_CTRL": "enable", "FF_MASK": "mask", "FF_STATES": "states"}.get(name)
        if access.op == "wr":
            if name == "FF_MASK":
                taken = taken and bin(ff_unpack(name, access.value)).count("1") <= FF_MAX_SOURCES
            if taken and field:
                table.set(field, start + 3, ff_unpack(name, access.value))
            elif taken and name == "FF_ENTRY":
                table.set_entry(access.element, start + 3, access.value)
        elif name == "FF_STATUS":
            access.seen_value = ff_pack(name, int(self.ff_open(access.table, start + 2)))
        elif taken and field:
            access.seen_value = ff_pack(name, table.value(field, start + 2))
        elif taken:
            access.seen_value = table.entry(access.element, start + 2)
            if access.seen_value is None:
                raise ModelError(f"the read of entry {access.element} of table {access.table} in"
                                 f" {start} finds it never written")
        access.seen_resp = 0 if taken else HDR.RESP_SLVERR

    def trigger(self, qubit, port, pulse, phase_reset, conditional, drawn=-1, lru=False,
                busy_from=None, lookup=None, mark=None):
        """A trigger due at the drive port. Returns whether the port's ready takes it, which for
        an engine trigger is whether it was played. A lane trigger keeps its lane draining from
        `busy_from`, the cycle after its act."""
        ready = (qubit, port) not in self.ready_low
        trigger = Trigger(port=port, qubit=qubit, pulse=pulse, phase_reset=phase_reset,
                          conditional=conditional, drawn=drawn, lru=lru, lookup=lookup,
                          mark=mark)
        meeting = [t for t in self.triggers if t.qubit == qubit and t.port == port]
        if any(bool(t.conditional) == bool(conditional) for t in meeting):
            kind = "engine" if conditional else "lane"
            raise ModelError(f"qubit {qubit}: two {kind} triggers at the drive port in {port}")

        # The engine's trigger goes out and the lane's is dropped
        for t in meeting + [trigger]:
            t.dropped = bool(meeting) and not t.conditional
        if not meeting:
            self.at(port + 1, 0, lambda: self.report_fault(qubit, port))
        self.triggers.append(trigger)
        request = port - PKG["DRIVE_DEPTH"]
        self.drive_spans[qubit].append((request if busy_from is None else busy_from, port + 1))
        return ready

    def port_fault(self, qubit, port):
        """One fault report for a port cycle whose ready is low or whose lane trigger was dropped."""
        present = [t for t in self.triggers if t.qubit == qubit and t.port == port]
        if any(t.unreported for t in present):
            return False
        return bool(present) and ((qubit, port) in self.ready_low or any(t.dropped for t in present))

    def report_fault(self, qubit, port):
        if self.port_fault(qubit, port):
            self.engines[qubit].add_fault(port + 1)

    def drive_busy(self, qubit, now):
        return any(start <= now <= end for start, end in self.drive_spans[qubit]) or \
            any(start <= now <= end for start, end in self.readout_spans[qubit])

    # Readout channels

    def depletion(self, window):
        """The depletion trigger of a window with the flag, placed from its request. The channel is
        busy from the request through the fault report in the cycle after the port cycle."""
        setup = self.setup_for(window.qubit, window.shot)
        port = window.last + setup.depletion_delay
        request = window.first - PKG["WINDOW_LEAD"]
        if any(t.qubit == window.qubit and t.port == port for t in self.depletions):
            raise ModelError(f"qubit {window.qubit}: two depletion triggers in {port}")
        trigger = Depletion(port=port, qubit=window.qubit, pulse=setup.depletion_pulse,
                            request=request, window=window,
                            taken=(window.qubit, port) not in self.readout_low)
        self.depletions.append(trigger)
        self.readout_spans[window.qubit].append((request, port + 1))
        self.at(port + 1, 0, lambda: self.report_readout(trigger))

    def report_readout(self, trigger):
        if trigger in self.depletions and not trigger.taken and not trigger.unreported:
            self.engines[trigger.qubit].add_fault(trigger.port + 1)

    def flush_readout(self, qubit, cycle):
        """A halt or restart flush in `cycle`: later port cycles are cancelled, and a trigger on
        the port in `cycle` goes out with nothing reported."""
        kept = []
        for t in self.depletions:
            if t.qubit == qubit and t.port > cycle:
                continue
            if t.qubit == qubit and t.port == cycle:
                t.unreported = True
            kept.append(t)
        self.depletions = kept
        self.readout_spans[qubit] = [(start, min(end, cycle)) for start, end
                                     in self.readout_spans[qubit] if start <= cycle]

    def run(self, start, end):
        for now in range(start, end):
            # Held flags are registers, so a strobe taken from hold in this cycle still counts
            losing = {g for g, group in self.groups.items() if group.holds_strobe()}

            # A flush in this cycle goes first, so that a result arriving now is not handed on
            for kind, target in self.commands.get(now, []):
                if kind == "restart":
                    self.groups[target].restart(now)
                else:
                    for q in target:
                        getattr(self.lanes[q], kind)(now)
            while self.events and self.events[0][0] <= now:
                cycle, _, _, action = self.heapq.heappop(self.events)
                if cycle < now:
                    raise ModelError(f"event for cycle {cycle} ran late at {now}")
                action()
            for lane in self.lanes:
                lane.begin_cycle(now)
            if now in self.strobes:
                for q, lane in enumerate(self.lanes):
                    lane.strobe(now, self.strobes[now], self.qubits[q].group in losing)
            for lane in self.lanes:
                lane.step(now)
            for group in self.groups.values():
                group.evaluate(now)
            if self.exact_applies:
                self.idle_copies(now)


# Host script

# Bus time kept free before a timed access, for a consumer access already under way
TIMED_MARGIN = 24


class HostScript:
    """Register traffic of the host, by name, resolved through the header on both sides."""

    # Cycles one register write takes on the bus, with margin
    WRITE_COST = 8

    def __init__(self):
        self.lines = []
        self.cost = 0

    @staticmethod
    def copy(other):
        script = HostScript()
        if other is not None:
            script.lines = list(other.lines)
            script.cost = other.cost
        return script

    def at(self, cycle):
        self.lines.append(f"at {cycle}")
        self.cost = max(self.cost, cycle)

    def last_at(self):
        marks = [int(line.split()[1]) for line in self.lines if line.startswith("at ")]
        return max(marks, default=0)

    def truncate(self, cycle):
        for position, line in enumerate(self.lines):
            if line.startswith("at ") and int(line.split()[1]) >= cycle:
                del self.lines[position:]
                self.cost = min(self.cost, cycle)
                break

    def write(self, name, value, index=0, element=0, resp=0):
        self.lines.append(f"wr {name} {index} {element} {value & 0xFFFFFFFF:08x} {resp}")
        self.cost += self.WRITE_COST

    def read(self, name, value, mask=0xFFFFFFFF, index=0, element=0, resp=0):
        self.lines.append(f"rd {name} {index} {element} {value & 0xFFFFFFFF:08x} "
                          f"{mask & 0xFFFFFFFF:08x} {resp}")
        self.cost += self.WRITE_COST

    def command(self, text):
        self.lines.append(text)

    def text(self):
        return "\n".join(str(line) for line in self.lines + ["done"]) + "\n"


def pack(value, mask_name, shift_name=None):
    shift = HDR.get(shift_name) if shift_name else 0
    mask = HDR.get(mask_name)
    return (int(value) << shift) & mask


def uses_feedforward(case):
    """Cases without tables or ff pulses leave the feedforward registers at their reset values."""
    qubits = case.get("qubits") or {}
    return bool(case.get("feedforward")) or any("ff_pulses" in (cfg or {}) for cfg in qubits.values())


def qubit_config_writes(script, setup, feedforward):
    q = setup.index
    script.write("QCFG_NCO_FREQ", setup.freq, q)
    script.write("QCFG_NCO_PHASE", setup.phase, q)
    script.write("QCFG_SHIFT", pack(setup.shift, "AQ_SHIFT_INTEG_MASK", "AQ_SHIFT_INTEG_SHIFT")
                 | pack(setup.threshold_shift, "AQ_SHIFT_DISC_MASK", "AQ_SHIFT_DISC_SHIFT"), q)
    pulses = pack(setup.pi_pulse, "AQ_PULSE_PI_MASK", "AQ_PULSE_PI_SHIFT") \
        | pack(setup.identity_pulse, "AQ_PULSE_IDENTITY_MASK", "AQ_PULSE_IDENTITY_SHIFT") \
        | pack(setup.lru_pulse, "AQ_PULSE_LRU_MASK", "AQ_PULSE_LRU_SHIFT")
    if setup.depletion_pulse:
        pulses |= pack(setup.depletion_pulse, "AQ_PULSE_DEPLETION_MASK", "AQ_PULSE_DEPLETION_SHIFT")
    script.write("QCFG_PULSE", pulses, q)
    for k in range(3):
        script.write("QCFG_BOUNDARY_AB", pack(setup.coef_a[k] & 0xFFFF, "AQ_BOUNDARY_A_MASK",
                                               "AQ_BOUNDARY_A_SHIFT")
                     | pack(setup.coef_b[k] & 0xFFFF, "AQ_BOUNDARY_B_MASK", "AQ_BOUNDARY_B_SHIFT"),
                     q, k)
        script.write("QCFG_BOUNDARY_C", pack(setup.coef_c[k] & 0xFFFF, "AQ_BOUNDARY_C_MASK",
                                              "AQ_BOUNDARY_C_SHIFT"), q, k)
    script.write("QCFG_TIMING", pack(setup.pulse_slot, "AQ_TIMING_PULSE_SLOT_MASK",
                                      "AQ_TIMING_PULSE_SLOT_SHIFT")
                 | pack(setup.settle, "AQ_TIMING_SETTLE_MASK", "AQ_TIMING_SETTLE_SHIFT"), q)
    script.write("QCFG_HERALD", pack(setup.herald_length, "AQ_HERALD_LENGTH_MASK",
                                      "AQ_HERALD_LENGTH_SHIFT")
                 | pack(int(setup.herald_enable), "AQ_HERALD_ENABLE_MASK", "AQ_HERALD_ENABLE_SHIFT"), q)
    script.write("QCFG_RETRY", pack(setup.retry_limit, "AQ_RETRY_LIMIT_MASK", "AQ_RETRY_LIMIT_SHIFT"), q)
    if feedforward:
        script.write("QCFG_FF_PULSE", sum(pack(pulse, f"AQ_FF_PULSE_FF{n + 1}_MASK",
                                               f"AQ_FF_PULSE_FF{n + 1}_SHIFT")
                                          for n, pulse in enumerate(setup.ff_pulses)), q)
    script.write("QCFG_GROUP", pack(setup.group, "AQ_GROUP_ID_MASK", "AQ_GROUP_ID_SHIFT"), q)
    if setup.depletion_written:
        script.write("QCFG_DEPLETION", pack(setup.depletion_delay, "AQ_DEPLETION_DELAY_MASK",
                                            "AQ_DEPLETION_DELAY_SHIFT"), q)
    if setup.shelve_written:
        script.write("QCFG_SHELVE", shelve_word(setup), q)
    if setup.track_written:
        tracking_writes(script, setup)


def shelve_word(setup):
    mapping = sum((reported << HDR.SHELVE_MAP_ENTRY_SHIFT(physical)) & HDR.SHELVE_MAP_ENTRY_MASK(physical)
                  for physical, reported in enumerate(setup.shelve_map))
    return (pack(setup.shelve_pulse, "AQ_SHELVE_PULSE_MASK", "AQ_SHELVE_PULSE_SHIFT")
            | pack(setup.shelved_pi_pulse, "AQ_SHELVE_PI_MASK", "AQ_SHELVE_PI_SHIFT")
            | pack(setup.shelve_lead, "AQ_SHELVE_LEAD_MASK", "AQ_SHELVE_LEAD_SHIFT") | mapping)


def tracking_writes(script, setup):
    q = setup.index
    settings = setup.track
    script.write("QCFG_TRACK_CTRL", pack(int(settings.enable), "AQ_TRACK_CTRL_ENABLE_MASK",
                                         "AQ_TRACK_CTRL_ENABLE_SHIFT")
                 | pack(settings.shift, "AQ_TRACK_CTRL_SHIFT_MASK", "AQ_TRACK_CTRL_SHIFT_SHIFT")
                 | pack(settings.length, "AQ_TRACK_CTRL_LENGTH_MASK", "AQ_TRACK_CTRL_LENGTH_SHIFT"), q)
    script.write("QCFG_TRACK_LIMIT_I", settings.limit_i, q)
    script.write("QCFG_TRACK_LIMIT_Q", settings.limit_q, q)
    margins = [m & 0xFFFF for m in settings.margins]
    script.write("QCFG_TRACK_MARGIN01", pack(margins[0], "AQ_TRACK_MARGIN_EVEN_MASK",
                                             "AQ_TRACK_MARGIN_EVEN_SHIFT")
                 | pack(margins[1], "AQ_TRACK_MARGIN_ODD_MASK", "AQ_TRACK_MARGIN_ODD_SHIFT"), q)
    script.write("QCFG_TRACK_MARGIN2", pack(margins[2], "AQ_TRACK_MARGIN_EVEN_MASK",
                                            "AQ_TRACK_MARGIN_EVEN_SHIFT"), q)
    for j, (i, q_value) in enumerate(settings.references):
        script.write("QCFG_REF_I", i, q, j)
        script.write("QCFG_REF_Q", q_value, q, j)


def kernel_writes(script, setup):
    for n in range(setup.kernel_words):
        word = ((int(setup.kernel_i[n]) & 0xFFFF) << HDR.KERNEL_I_SHIFT) | \
               ((int(setup.kernel_q[n]) & 0xFFFF) << HDR.KERNEL_Q_SHIFT)
        script.write("KERNEL", word, setup.index, n)


def program_writes(script, qubit, program):
    for pc, instruction in enumerate(program):
        if instruction is None:
            continue
        word = instruction.encode()
        script.write("INSTR_LO", word & 0xFFFFFFFF, qubit, pc)
        script.write("INSTR_HI", (word >> 32) & HDR.INSTR_HI_MASK, qubit, pc)


# Files for the testbench

def hex_word(value, digits):
    return f"{value & ((1 << (4 * digits)) - 1):0{digits}x}"


def write_adc(path, trace, marks, length, count):
    """Entries {window end marks, valid, overrange[3:0], samples[47:0]}, one a cycle from 0."""
    digits = (count + 1 + 4 + 48 + 3) // 4
    lines = []
    for cycle in range(length):
        samples = 0
        for k in range(4):
            samples |= (int(trace.raw[cycle, k]) & 0xFFF) << (12 * k)
        overrange = sum(1 << k for k in range(4) if trace.overrange[cycle, k])
        entry = (marks.get(cycle, 0) << 53) | (int(trace.valid[cycle]) << 52) | (overrange << 48) \
            | samples
        lines.append(hex_word(entry, digits))
    path.write_text("\n".join(lines) + "\n")


def write_stimulus(path, length, count, trig_cycles, ready):
    digits = (count + 1 + 3) // 4
    lines = []
    for cycle in range(length):
        entry = (int(cycle in trig_cycles) << count) | int(ready[cycle])
        lines.append(hex_word(entry, digits))
    path.write_text("\n".join(lines) + "\n")


# Case to files

def load_case(path):
    case = yaml.safe_load(pathlib.Path(path).read_text())
    # A build of feedlines x qubits per feedline, such as 1x4
    if "build" in case:
        feedlines, per_feedline = (int(v) for v in str(case["build"]).split("x"))
        case["feedlines"], case["qubits_per_feedline"] = feedlines, per_feedline
    case.setdefault("feedlines", 2)
    case.setdefault("qubits_per_feedline", 8)
    case.setdefault("seed", 1)
    for table in ("qubits", "programs", "outcomes", "draw"):
        if isinstance(case.get(table), dict):
            case[table] = {(int(k) if str(k).isdigit() else k): v for k, v in case[table].items()}
    return case


def full_mode(case):
    return case.get("stream", {}).get("mode", "full") == "full"


def ring_base(case):
    return int(case.get("stream", {}).get("base", 0x40_0000_0000))


def setup_script(model, case, script):
    stream = case.get("stream", {})
    script.write("REG_RING_BASE_LO", ring_base(case) & 0xFFFFFFFF)
    script.write("REG_RING_BASE_HI", ring_base(case) >> 32)
    script.write("REG_RING_SIZE", int(stream.get("size_log2", 12)))
    rotation = sum(r << HDR.ROTATION_SHIFT(f) for f, r in enumerate(model.rotation))
    if rotation:
        script.write("REG_ROTATION", rotation)
    for setup in model.qubits:
        qubit_config_writes(script, setup, uses_feedforward(case))
        script.write("QCFG_APPLY", HDR.APPLY_MASK, setup.index)
        # The write is out by the cost so far, executes two cycles later and an idle qubit takes
        # the copy at the end of that cycle
        model.setup_applies[setup.index] = script.cost + 2
        kernel_writes(script, setup)
        program_writes(script, setup.index, model.programs[setup.index])
    for table in table_setups(case):
        number = table["table"]
        script.write("FF_STATES", ff_pack("FF_STATES", table["states"]), number)
        script.write("FF_MASK", ff_pack("FF_MASK", table["mask"]), number)
        for index, word in sorted(table["entries"].items()):
            script.write("FF_ENTRY", word, number, index)
        if table["enable"]:
            script.write("FF_CTRL", ff_pack("FF_CTRL", 1), number)
    aq_decoder.setup_writes(model.decoder, script)
    mode = HDR.STREAM_CTRL_ENABLE_MASK
    if full_mode(case):
        mode |= HDR.STREAM_CTRL_FULL_MODE_MASK
    script.write("REG_STREAM_TAIL", 0)
    script.write("REG_STREAM_CTRL", mode)
    script.command(f"ring {ring_base(case):x} {int(stream.get('size_log2', 12))} "
                   f"{int(full_mode(case))} {int(bool(stream.get('drops', False)))}")


# Cycles a host access planned in cycle p may take to go out when the bus is shared
LOOSE_SPAN = 200


def counter_access(model, case, op, name, index, value, resp, cycle, timed, mask):
    """Counter loads, COUNTER_CLEAR and counter reads of the case, for the model's counters. A
    timed access is taken in its cycle, so a write executes two cycles later and a read samples
    then. Any other access needs its counters quiet for a while."""
    if resp != 0:
        return
    if name == "REG_CMD" and op == "wr" and value & HDR.CMD_COUNTER_CLEAR_MASK:
        stream = case.get("stream", {})
        if stream.get("drops") or stream.get("overload"):
            raise ModelError("COUNTER_CLEAR also clears DROP_COUNT, which the case checks at its end")
        if model.decoder.used and not timed:
            raise ModelError("COUNTER_CLEAR also clears DEC_DROP_COUNT, so it must be timed")
        model.decoder.counter_clear(cycle)
        target = (None, None)
        value = 0
    elif name.startswith("COUNTER_") and name[8:].lower() in COUNTER_NAMES:
        target = (index, name[8:].lower())
    else:
        return
    if not timed:
        model.loose_counter_accesses.append((cycle, *target))
    if op == "wr":
        model.counter_writes.append((cycle + 2 if timed else cycle, *target, value & COUNTER_MAX))
    else:
        model.counter_reads.append((cycle + 2 if timed else cycle, *target, value, mask))


def counter_problems(model):
    problems = []
    for cycle, qubit, counter in model.loose_counter_accesses:
        for engine in model.engines if qubit is None else [model.engines[qubit]]:
            for name in COUNTER_NAMES if counter is None else [counter]:
                near = [c for c in engine.counter_events[name] if cycle - 2 <= c <= cycle + LOOSE_SPAN]
                if near:
                    problems.append(f"{name} counter of qubit {engine.qubit} counts in {near[0]}, too"
                                    f" close to the host access planned for {cycle}")
    for cycle, qubit, counter, value, mask in model.counter_reads:
        seen = model.engines[qubit].counter_value(counter, model.counter_writes, cycle)
        if (seen ^ value) & mask:
            problems.append(f"the {counter} counter of qubit {qubit} read in {cycle} holds {seen:#x},"
                            f" the case expects {value:#x}")
    return problems


GROUP_REGISTERS = ("GROUP_STATUS", "REG_GROUP_HALTED")


def group_word(status):
    if status is None:
        return 0
    lane, pc, cause = status
    return HDR.GROUP_STATUS_HALTED_MASK | (cause << HDR.GROUP_STATUS_CAUSE_SHIFT) \
        | (lane << HDR.GROUP_STATUS_LANE_SHIFT) | (pc << HDR.GROUP_STATUS_PC_SHIFT)


def group_value(model, name, index, cycle):
    """GROUP_STATUS or GROUP_HALTED as a read whose cycle 2 is `cycle` sees it. GROUP_HALTED is a
    registered copy and shows a change a cycle late. GROUP_STATUS shows halted in the halt cycle
    and the cause, lane and PC a cycle later, so we give no value (None) for a read in the very
    cycle in which the status changes."""
    if name == "REG_GROUP_HALTED":
        return sum(1 << g for g, group in model.groups.items() if group.status_in(cycle - 1)[1])
    group = model.groups.get(index)
    if group is None:
        return 0
    start, status = group.status_in(cycle)
    return None if start == cycle else group_word(status)


def group_read(model, name, index, element, mask, resp, cycle, timed):
    """A read of GROUP_STATUS or GROUP_HALTED that the model answers. The status must hold still
    over every cycle in which the read may sample. Only group commands of the case reach the
    model, so a case that writes GROUP_CMD itself gives its own values."""
    read = {"name": name, "index": index, "mask": mask, "first": cycle + 2,
            "last": cycle + 2 if timed else cycle + 2 + LOOSE_SPAN}
    model.group_reads.append(read)

    def line():
        seen = group_seen(model, read)
        value = seen.pop() if len(seen) == 1 and None not in seen and resp == 0 else 0
        return f"rd {name} {index} {element} {value:08x} {mask:08x} {resp}"
    return Deferred(line)


def group_seen(model, read):
    return {group_value(model, read["name"], read["index"], cycle)
            for cycle in range(read["first"], read["last"] + 1)}


def group_problems(model):
    problems = []
    if model.group_reads and model.host_group_commands:
        problems.append(f"GROUP_CMD written by the host in {model.host_group_commands[0]}, which the"
                        " model does not follow, so it cannot answer GROUP_STATUS or GROUP_HALTED")
    for read in model.group_reads:
        where = f"{read['name']} read of group {read['index']} sampling in {read['first']}"
        seen = group_seen(model, read)
        if None in seen or len(seen) > 1:
            problems.append(f"{where}: the status changes where the read may sample, so it must move"
                            " or be timed")
    return problems


def host_actions(model, case, script, strobe_cycles):
    """Register accesses placed relative to the strobes, in time order."""
    actions = []

    def place(shot, offset, lines):
        actions.append((strobe_cycles[int(shot)] + int(offset), len(actions), lines))

    def resolve(value, index, element):
        # The words the setup wrote can be named instead of spelled out
        if value == "kernel":
            setup = model.qubits[int(index)]
            return ((int(setup.kernel_i[element]) & 0xFFFF) << HDR.KERNEL_I_SHIFT) | \
                   ((int(setup.kernel_q[element]) & 0xFFFF) << HDR.KERNEL_Q_SHIFT)
        if value in ("instr_lo", "instr_hi"):
            word = model.programs[int(index)][int(element)].encode()
            return word & 0xFFFFFFFF if value == "instr_lo" else (word >> 32) & HDR.INSTR_HI_MASK
        return int(value)

    # Writes whose cycle matters go out with the consumer off the bus
    timed_cycles = []

    def exact(cycle, line, command=None):
        actions.append((cycle, len(actions), [line], "exact"))
        timed_cycles.append(cycle)
        if command:
            # Command pulse in cycle 3 of the write, at the group's members a cycle later
            model.commands.setdefault(cycle + 4, []).append(command)

    commands = {"run": HDR.GROUP_CMD_RUN_MASK, "stop": HDR.GROUP_CMD_STOP_MASK,
                "restart": HDR.GROUP_CMD_RESTART_MASK}
    for shot, offset, group, name in case.get("group_commands", []):
        group = int(group)
        target = group if name == "restart" else model.groups[group].members
        exact(strobe_cycles[int(shot)] + int(offset),
              f"wr GROUP_CMD {group} 0 {commands[name]:08x} 0", (name, target))

    # A soft shot written in p pulses in p + 3, and the strobe follows a cycle later
    if case.get("shots", {}).get("source") == "software":
        for cycle in strobe_cycles:
            exact(cycle - 4, f"wr REG_TB_CMD 0 0 {HDR.TB_CMD_SOFT_SHOT_MASK:08x} 0")

    for shot, offset, op, *args in case.get("host", []):
        try:
            if track_timed.host_action(model, strobe_cycles, shot, offset, op, args, exact, place,
                                       HDR, Deferred):
                continue
        except track_timed.TimedError as error:
            raise ModelError(str(error)) from error
        try:
            if aq_trace.host_action(model, strobe_cycles, shot, offset, op, args, exact, place,
                                    Deferred):
                continue
        except aq_trace.TraceError as error:
            raise ModelError(str(error)) from error
        timed = op.endswith("@")
        op = op.rstrip("@")
        if op == "snap":
            # The snapshot is taken in the cycle after the write executes, so the write is timed,
            # and the reads follow it as soon as the bus lets them
            if not timed:
                raise ModelError("a snapshot holds the state of its own cycle, so it needs snap@")
            # The bits above the qubit field are reserved, so only the field names the qubit
            value = int(args[0]) & 0xFFFFFFFF
            qubit = (value & HDR.TRACK_SNAP_QUBIT_MASK) >> HDR.TRACK_SNAP_QUBIT_SHIFT
            cycle = strobe_cycles[int(shot)] + int(offset)
            request = {"qubit": qubit, "execute": cycle + 2, "taken": qubit < model.count}
            model.snap_requests.append(request)
            resp = 0 if request["taken"] else HDR.RESP_SLVERR
            exact(cycle, f"wr TRACK_SNAP 0 0 {value:08x} {resp}")
            place(shot, int(offset) + 1, snapshot_reads(model, request))
            continue
        if op == "track_status":
            qubit = int(args[0])
            cycle = strobe_cycles[int(shot)] + int(offset)
            # A read offered in p samples in p + 2, or later when the bus is shared
            read = {"qubit": qubit, "first": cycle + 2,
                    "last": cycle + 2 if timed else cycle + 2 + LOOSE_SPAN}
            model.status_reads.append(read)
            line = Deferred(lambda read=read: status_line(model, read))
            if timed:
                exact(cycle, line)
            else:
                place(shot, offset, [line])
            continue
        if op in ("wr", "rd") and args[0] in aq_decoder.REGISTERS:
            cycle = strobe_cycles[int(shot)] + int(offset)
            try:
                line = decoder_line(model, op, args, cycle, timed)
            except aq_decoder.DecoderError as error:
                raise ModelError(str(error)) from error
            if timed:
                exact(cycle, line)
            else:
                place(shot, offset, [line])
            continue
        if op in ("wr", "rd") and args[0] in FF_REGISTERS:
            # The model answers these itself. A response or read value that the case gives is
            # checked against the model's
            name, index, element, value = args[:4]
            mask = int(args[4]) if op == "rd" else 0
            resp = args[-1]
            cycle = strobe_cycles[int(shot)] + int(offset)
            access = model.ff_access(op, name, int(index), int(element),
                                     None if value == "auto" else int(value), mask,
                                     None if resp == "auto" else int(resp), cycle, timed)
            if op == "wr" and access.value is None:
                raise ModelError(f"a write of {name} needs its value")
            line = Deferred(access.line)
            if timed:
                exact(cycle, line)
            else:
                place(shot, offset, [line])
            continue
        if op == "rd" and args[0] in GROUP_REGISTERS and args[3] == "auto":
            name, index, element, _, mask, resp = args
            cycle = strobe_cycles[int(shot)] + int(offset)
            line = group_read(model, name, int(index), int(element), int(mask), int(resp), cycle,
                              timed)
            if timed:
                exact(cycle, line)
            else:
                place(shot, offset, [line])
            continue
        if op == "wr":
            name, index, element, value, resp = args
            value = resolve(value, index, element)
            if name == "GROUP_CMD":
                model.host_group_commands.append(strobe_cycles[int(shot)] + int(offset))
            line = f"wr {name} {index} {element} {value & 0xFFFFFFFF:08x} {resp}"
        elif op == "rd":
            name, index, element, value, mask, resp = args
            value = resolve(value, index, element)
            line = f"rd {name} {index} {element} {value & 0xFFFFFFFF:08x} {int(mask):08x} {resp}"
        elif op == "irq":
            line = f"irq {int(args[0])}"
        elif op == "race" and timed:
            # A write and a read offered at once, the write's address, data and the read's address
            # each some cycles after the given one. A group command of the write acts as usual
            # from the later of its two handshakes
            (name, index, element, value, resp), (read_name, read_index, read_element, read_value,
                                                  mask, read_resp), (aw, w, ar) = args
            value = resolve(value, index, element)
            read_value = resolve(read_value, read_index, read_element)
            line = (f"race {name} {index} {element} {value & 0xFFFFFFFF:08x} {resp} {read_name} "
                    f"{read_index} {read_element} {read_value & 0xFFFFFFFF:08x} {int(mask):08x} "
                    f"{read_resp} {int(aw)} {int(w)} {int(ar)}")
            start = strobe_cycles[int(shot)] + int(offset)
            exact(start, line)
            if name == "GROUP_CMD" and int(resp) == 0:
                for command, bit in commands.items():
                    if int(value) & bit:
                        target = int(index) if command == "restart" else model.groups[int(index)].members
                        model.commands.setdefault(start + max(int(aw), int(w)) + 4, []).append(
                            (command, target))
            continue
        else:
            raise ModelError(f"unknown host action {op}")
        if op in ("wr", "rd"):
            counter_access(model, case, op, name, int(index), value, int(resp),
                           strobe_cycles[int(shot)] + int(offset), timed,
                           int(mask) if op == "rd" else 0)
        if timed:
            # Offered on the bus in exactly this cycle
            exact(strobe_cycles[int(shot)] + int(offset), line)
        else:
            place(shot, offset, [line])

    # New instruction words written while a lane is stopped or halted, for its next run
    for shot, offset, qubit, pc, entry in case.get("patches", []):
        instruction = parse_instruction(entry)
        word = instruction.encode()
        place(shot, offset, [f"wr INSTR_LO {int(qubit)} {int(pc)} {word & 0xFFFFFFFF:08x} 0",
                             f"wr INSTR_HI {int(qubit)} {int(pc)} "
                             f"{(word >> 32) & HDR.INSTR_HI_MASK:08x} 0"])

        def patch(program=model.programs[int(qubit)], pc=int(pc), instruction=instruction):
            program[pc] = instruction
        model.at(strobe_cycles[int(shot)] + int(offset), 0, patch)

    # Copies during the run. A busy qubit takes one at its next shot start, and an APPLY write
    # offered in an exact cycle is taken as the register rule gives
    for entry in case.get("apply", []):
        qubit = int(entry["qubit"])
        setup = altered_setup(case, qubit, entry.get("fields", {}))
        staged = HostScript()
        qubit_config_writes(staged, setup, uses_feedforward(case))
        if not setup.track_written and model.qubits[qubit].track_written:
            tracking_writes(staged, setup)
        shot, offset = (int(v) for v in entry["at"])
        cycle = strobe_cycles[shot] + offset
        span = len(staged.lines) * 2 * HostScript.WRITE_COST
        apply_line = f"wr QCFG_APPLY {qubit} 0 {HDR.APPLY_MASK:08x} 0"
        if entry.get("exact"):
            place(shot, offset - span - TIMED_MARGIN - 120, staged.lines)
            exact(cycle, apply_line)
            model.exact_applies.append((qubit, cycle + 2, setup, entry))
            continue
        place(shot, offset, staged.lines + [apply_line])
        following = [n for n, strobe in enumerate(strobe_cycles) if strobe > cycle]
        if not following or strobe_cycles[following[0]] <= cycle + span + LOOSE_SPAN:
            raise ModelError(f"the copy for qubit {qubit} written at {cycle} may miss the next shot")
        model.changes[qubit].append((following[0], setup))
        model.copy_at_shot[qubit][following[0]] = setup

    # A new configuration written around a strobe and applied while the qubit is busy
    change = case.get("reconfigure")
    if change:
        qubit = int(change["qubit"])
        staged = HostScript()
        qubit_config_writes(staged, model.changes[qubit][0][1], uses_feedforward(case))
        split = int(change["split"])
        place(*change["before"], staged.lines[:split])
        place(*change["after"], staged.lines[split:])
        place(*change["apply"], [f"wr QCFG_APPLY {qubit} 0 {HDR.APPLY_MASK:08x} 0"])
        place(*change["refused"], [f"wr QCFG_NCO_PHASE {qubit} 0 00000000 {HDR.RESP_SLVERR}"])
        place(*change["check"], [f"poll QCFG_APPLY {qubit} 0 00000000 {HDR.APPLY_MASK:08x} 2000",
                                 f"rd QCFG_APPLIED_SHOT {qubit} 0 {int(change['applied_shot']):08x}"
                                 " ffffffff 0"])

    # Recovery from a failed write response, as software does it
    recovery = case.get("stream", {}).get("recover")
    if recovery:
        full = HDR.STREAM_CTRL_FULL_MODE_MASK if full_mode(case) else 0
        enable = HDR.STREAM_CTRL_ENABLE_MASK
        error = HDR.STREAM_STATUS_ERROR_MASK
        busy = HDR.STREAM_STATUS_BUSY_MASK
        raised = HDR.INT_STREAM_ERROR_MASK
        place(*recovery, [f"poll REG_STREAM_STATUS 0 0 {error:08x} {error:08x} 2000",
                          "consume 0",
                          f"rd REG_INT_STATUS 0 0 {raised:08x} {raised:08x} 0",
                          f"wr REG_STREAM_CTRL 0 0 {full:08x} 0",
                          f"poll REG_STREAM_STATUS 0 0 00000000 {busy:08x} 2000",
                          "drain",
                          "rewind",
                          "wr REG_STREAM_TAIL 0 0 00000000 0",
                          f"wr REG_STREAM_CTRL 0 0 {full | enable:08x} 0",
                          f"rd REG_STREAM_STATUS 0 0 00000000 {error:08x} 0",
                          "consume 1"])

    # The consumer keeps off the bus from a while before each timed access to just after it
    if not case.get("stream", {}).get("pause"):
        spans = []
        for cycle in sorted(timed_cycles):
            if spans and cycle - 120 <= spans[-1][1]:
                spans[-1][1] = cycle + 1
            else:
                spans.append([cycle - 120, cycle + 1])
        for start, end in spans:
            actions.append((start, len(actions), ["consume 0"], "consume"))
            actions.append((end, len(actions), ["consume 1"], "consume"))

    # Accesses planned closer together than the bus can serve follow one another
    loose_end = 0
    for cycle, _, lines, *flags in sorted(actions, key=lambda a: a[:2]):
        if flags == ["consume"]:
            if cycle >= script.cost:
                script.lines.append(f"at {cycle}")
            script.lines.extend(lines)
            continue
        if flags and max(script.cost, loose_end + TIMED_MARGIN) > cycle:
            raise ModelError(f"the write planned for cycle {cycle} cannot go out on time")
        if cycle >= script.cost:
            script.at(cycle)
        for line in lines:
            # A line that the trace unit answers learns when it goes out at the earliest
            if hasattr(line, "planned"):
                line.planned = script.cost
            script.command(line)
            # The consumer shares the bus, so allow two accesses of time for each, but it is
            # off the bus around a timed access
            script.cost += HostScript.WRITE_COST * (1 if flags else 2)
        if not flags:
            loose_end = script.cost


def decoder_line(model, op, args, cycle, timed):
    """A DEC register access. A read whose value is 'auto' expects the port's state of its
    sample cycle, which is known once the run is over."""
    name, index, element, value = args[:4]
    read = model.decoder.host_access(op, name, value, cycle, timed)
    if op == "wr":
        return f"wr {name} {index} {element} {int(value) & 0xFFFFFFFF:08x} {args[4]}"
    mask, resp = int(args[4]), args[5]
    if read is None:
        return f"rd {name} {index} {element} {int(value) & 0xFFFFFFFF:08x} {mask:08x} {resp}"
    return Deferred(lambda: f"rd {name} {index} {element} {read['value']:08x} {mask:08x} {resp}")


def status_word(status):
    kinds = dict(zip(track.ALARM_KINDS, status.kinds))
    return (pack(int(status.running), "AQ_TRACK_RUNNING_MASK", "AQ_TRACK_RUNNING_SHIFT")
            | pack(int(status.alarm), "AQ_TRACK_ALARM_MASK", "AQ_TRACK_ALARM_SHIFT")
            | pack(int(kinds["drift_i"]), "AQ_TRACK_DRIFT_I_MASK",
                   "AQ_TRACK_DRIFT_I_SHIFT")
            | pack(int(kinds["drift_q"]), "AQ_TRACK_DRIFT_Q_MASK",
                   "AQ_TRACK_DRIFT_Q_SHIFT")
            | pack(int(kinds["saturated"]), "AQ_TRACK_SATURATE_MASK",
                   "AQ_TRACK_SATURATE_SHIFT")
            | pack(status.epoch, "AQ_TRACK_EPOCH_MASK", "AQ_TRACK_EPOCH_SHIFT")
            | pack(status.generation, "AQ_TRACK_GENERATION_MASK",
                   "AQ_TRACK_GENERATION_SHIFT"))


def status_line(model, read):
    tracker = model.trackers[read["qubit"]]
    if not tracker.stable(read["first"], read["last"]):
        raise ModelError(f"the tracking status of qubit {read['qubit']} changes between"
                         f" {read['first']} and {read['last']}, so its read must be timed")
    value = status_word(tracker.status(read["first"]))
    return f"rd QSTATUS_TRACK {read['qubit']} 0 {value:08x} ffffffff 0"


def held_snapshot(model, request):
    """The snapshot that the registers hold after `request`: its own, or the last one taken."""
    taken = [r for r in model.snap_requests if r["taken"] and r["execute"] <= request["execute"]]
    if not taken:
        return None, None
    latest = max(taken, key=lambda r: r["execute"])
    tracker = model.trackers[latest["qubit"]]
    cycle = latest["execute"] + track.SNAP_DELAY
    return latest["qubit"], next(s for s in tracker.snapshots if s.cycle == cycle)


def snapshot_reads(model, request):
    """Reads of every snapshot register, with the values the model finds once it has run."""
    def value(name, element):
        qubit, snapshot = held_snapshot(model, request)
        if snapshot is None:
            return 0
        a, b, c = snapshot.coefficients
        return {"TRACK_SNAP": pack(qubit, "AQ_TRACK_SNAP_QUBIT_MASK", "AQ_TRACK_SNAP_QUBIT_SHIFT"),
                "SNAP_STATUS": status_word(snapshot.status),
                "SNAP_TIME": snapshot.now,
                "SNAP_CENTROID_I": snapshot.centroids[element][0] & 0xFFFFFFFF,
                "SNAP_CENTROID_Q": snapshot.centroids[element][1] & 0xFFFFFFFF,
                "SNAP_BOUNDARY_AB": pack(a[element] & 0xFFFF, "AQ_BOUNDARY_A_MASK", "AQ_BOUNDARY_A_SHIFT")
                | pack(b[element] & 0xFFFF, "AQ_BOUNDARY_B_MASK", "AQ_BOUNDARY_B_SHIFT"),
                "SNAP_BOUNDARY_C": pack(c[element] & 0xFFFF, "AQ_BOUNDARY_C_MASK",
                                        "AQ_BOUNDARY_C_SHIFT")}[name]

    registers = [("TRACK_SNAP", 0), ("SNAP_STATUS", 0), ("SNAP_TIME", 0)]
    registers += [(name, j) for j in range(track.CLASSES)
                  for name in ("SNAP_CENTROID_I", "SNAP_CENTROID_Q")]
    registers += [(name, k) for k in range(track.BOUNDARIES)
                  for name in ("SNAP_BOUNDARY_AB", "SNAP_BOUNDARY_C")]
    return [Deferred(lambda name=name, element=element:
                     f"rd {name} 0 {element} {value(name, element):08x} ffffffff 0")
            for name, element in registers]


def simulate(case, overrides, origin=0, script=None):
    """Control model of one run from cycle `origin` (NOW 0), with window decisions taken from
    `overrides` where given."""
    rng = np.random.default_rng(int(case["seed"]))
    model = Model(case, rng)
    model.overrides = dict(overrides)
    model.now_offset = origin
    model.origin = origin

    # Setup, then run, then the shots
    if script is None:
        script = HostScript()
        script.at(origin)
    script.cost = max(script.cost, origin)
    setup_script(model, case, script)
    for group, limit in case.get("watchdog", {}).items():
        script.write("GROUP_WATCHDOG", int(limit), int(group))
    for q, values in case.get("preload", {}).items():
        for name, value in values.items():
            if name not in COUNTER_NAMES:
                raise ModelError(f"no counter {name} to preload")
            script.write("COUNTER_" + name.upper(), int(value), int(q))
            model.engines[int(q)].counter_start[name] = int(value) & COUNTER_MAX
    shots = case.get("shots", {"offsets": [0]})
    periodic = shots.get("source") == "periodic"
    software = shots.get("source") == "software"
    if periodic:
        script.write("REG_TB_SOURCE", HDR.TB_SOURCE_PERIODIC)
        script.write("REG_TB_PERIOD", int(shots["period"]))
        script.write("REG_TB_REPEAT", int(shots["count"]))
    else:
        script.write("REG_TB_SOURCE", HDR.TB_SOURCE_SOFTWARE if software else HDR.TB_SOURCE_EXTERNAL)
        script.write("REG_TB_CMD", HDR.TB_CMD_START_MASK)

    # With the bus otherwise quiet, a write offered in cycle p is taken in p, its command pulses in
    # p + 3 and the next write is offered in p + 4. A group command reaches the lanes a cycle later.
    run_at = (script.cost // 100 + 2) * 100
    # Set-up copies are made when the bus lets them out, so a tracked qubit gets a whole period
    # and a set's latency after its copy, and the set pending at the first shot is the same
    # whichever slot read it
    tracked = [made for q, made in model.setup_applies.items() if model.qubits[q].track.enable]
    if tracked:
        ready = max(tracked) + 1 + track.PERIOD + track.SET_LATENCY + 1 + track.APPLY_DELAY
        run_at = max(run_at, (ready - 200) // 100 * 100 + 100)
    for q, made in model.setup_applies.items():
        model.copy(q, made, model.qubits[q])
    script.at(run_at)
    for position, group in enumerate(sorted(model.groups)):
        script.write("GROUP_CMD", HDR.GROUP_CMD_RUN_MASK, group)
        model.commands.setdefault(run_at + 4 * position + 4, []).append(
            ("run", model.groups[group].members))
    base = track_timed.aligned_base(case, run_at + 200, origin)
    model.base = base
    if periodic:
        script.at(base - 4)
        script.write("REG_TB_CMD", HDR.TB_CMD_START_MASK)
        offsets = [int(shots["period"]) * n for n in range(int(shots["count"]))]
    else:
        offsets = shots.get("offsets") or [shots.get("period", 1000) * n
                                           for n in range(shots.get("count", 1))]
    if not case.get("stream", {}).get("pause"):
        script.command("consume 1")
    strobe_cycles = [base + int(o) for o in offsets]
    # trig_i high in two cycles in a row is one rising edge and one strobe
    if not periodic and not software:
        for earlier, later in zip(strobe_cycles, strobe_cycles[1:]):
            if later - earlier < 2:
                raise ModelError(f"trigger edges at {earlier} and {later} make one strobe")
    host_actions(model, case, script, strobe_cycles)
    model.strobe_cycles = strobe_cycles
    model.strobes = {cycle: number for number, cycle in enumerate(strobe_cycles)}

    # Scripted faults, placed relative to the strobe of a shot
    trace = case.get("trace", {})
    model.overrange = [(int(f), strobe_cycles[s] + int(o), int(k))
                       for f, s, o, k in trace.get("overrange", [])]
    model.invalid = [(int(f), strobe_cycles[s] + int(o)) for f, s, o in trace.get("invalid", [])]
    model.ready_low = {(int(q), strobe_cycles[s] + int(o))
                       for q, s, o in case.get("drive", {}).get("low", [])}
    model.readout_low = readout_lows(case, strobe_cycles)
    model.trig_cycles = set() if periodic or software else {
        cycle - PKG["TRIG_CAPTURE_LATENCY"] for cycle in strobe_cycles}
    model.script = script

    horizon = strobe_cycles[-1] + int(case.get("shot_cycles", 2000))
    model.run(origin, horizon)
    # Expectations end at the horizon, so a lane still in a shot there would lose its tail
    for lane in model.lanes:
        if lane.state in (RUNNING, DRAINING):
            raise ModelError(f"lane {lane.qubit} still runs shot {lane.shot} at the end, cycle {horizon}")
    # The trace carries every scripted fault, also one that comes after the last activity
    quiet = max([t.port for t in model.triggers] + [t.port + 2 for t in model.depletions]
                + [w.last + 40 for w in model.windows]
                + [r.cycle for r in model.records] + [e for _, e in model.shot_ends] + [base]
                + [c + 2 for _, c, _ in model.overrange] + [c + 2 for _, c in model.invalid])
    model.length = quiet + 200
    if model.length > 1 << 19:
        raise ModelError(f"case needs {model.length} cycles of trace")
    model.traces = synthesize_traces(case, model.qubits, model.windows, model.length, rng,
                                     {"overrange": model.overrange, "invalid": model.invalid})
    try:
        model.trace.finish()
    except aq_trace.TraceError as error:
        raise ModelError(str(error)) from error
    if model.tracking:
        run_trackers(model)
    return model


def readout_lows(case, strobe_cycles):
    """Cycles of low readout ready: [qubit, shot, cycle after the strobe] for one cycle, or with a
    fourth entry for that many cycles from there."""
    low = set()
    for entry in case.get("readout", {}).get("low", []):
        qubit, shot, offset, *span = (int(v) for v in entry)
        first = strobe_cycles[shot] + offset
        low.update((qubit, cycle) for cycle in range(first, first + (span[0] if span else 1)))
    return low


# Active set of a qubit out of reset: tracking off, references and coefficients 0
RESET_SET = track.ActiveSet(track.TrackSettings(), ((0,) * 3,) * 3, 0)


def run_trackers(model):
    """Tracking of every qubit over the run. Each result is decided with the coefficients in force
    when it is taken, which gives the window its state, and records take the epoch and alarm."""
    # The boundary unit keeps reading sets after the trace ends, so we run the trackers up to the
    # last cycle the host looks at them. A set read there can still raise a pending alarm, which
    # stops the tracking and shows in a later snapshot or status read.
    horizon = max([model.length]
                  + [r["execute"] + track.SNAP_DELAY + 1 for r in model.snap_requests]
                  + [read["last"] + 1 for read in model.status_reads])
    for q in range(model.count):
        tracker = track.Tracker(q, RESET_SET, now_offset=model.now_offset)
        for made, active in model.reloads[q]:
            tracker.reload(made, active)
        for w in model.windows:
            if w.qubit == q and not w.abandoned:
                tracker.result(track.Result(taken=w.last + PKG["RESULT_LATENCY"], i=w.i, q=w.q,
                                            length=w.length, adc_fault=w.adc_fault, owner=w))
        for qubit, cycle in model.shot_starts:
            if qubit == q:
                tracker.shot_start(cycle)
        for request in model.snap_requests:
            if request["qubit"] == q:
                tracker.snap(request["execute"])
        try:
            tracker.run(horizon)
        except track.TrackError as error:
            raise ModelError(str(error)) from error
        model.trackers[q] = tracker
        for result in tracker.results:
            w = result.owner
            a, b, c = result.coefficients
            shift = result.threshold_shift
            w.state = result.state
            w.tracked_move = result.moved
            w.double_state = sig.discriminate(float(w.i_double), float(w.q_double), a, b, c, shift)
            w.margin = coefficient_margin(w.i_double, w.q_double, a, b, c, shift)
        for r in model.records:
            if r.qubit == q:
                r.epoch = tracker.epoch_at(r.cycle)
                r.alarm = int(tracker.alarm_at(r.cycle))


def simulate_checked(case, origin=0, script=None):
    model = simulate(case, {}, origin, HostScript.copy(script))
    # Tracked coefficients and drifting responses decide as the signal path does
    if case.get("decisions") == "free" or model.tracking:
        # Second pass with the decisions the signal path really makes
        overrides = {}
        for q in range(model.count):
            own = [w for w in model.windows if w.qubit == q]
            for ordinal, w in enumerate(own):
                overrides[(q, ordinal)] = w.state
        first_pass = [(w.qubit, w.first, w.length, w.drawn, w.i, w.q) for w in model.windows]
        model = simulate(case, overrides, origin, HostScript.copy(script))
        if first_pass != [(w.qubit, w.first, w.length, w.drawn, w.i, w.q) for w in model.windows]:
            raise ModelError("decisions changed the timeline, so the second pass does not hold")

    problems = check_windows(model.windows) + feedforward_problems(model)
    for w in model.windows:
        predicted = model.predicted_fault(w.qubit, w.first, w.length)
        if w.adc_fault != predicted:
            problems.append(f"qubit {w.qubit} window at {w.first}: ADC fault {w.adc_fault},"
                            f" predicted {predicted}")
    problems += check_expectations(case, model) + tracking_expectations(case, model)
    problems += depletion_expectations(case, model) + shelve_expectations(case, model)
    problems += aq_trace.expectations(case, model)
    try:
        ready = aq_decoder.ready_pattern(case, [model], model.length)
        model.decoder.run(ready, model.origin, model.length)
        problems += aq_decoder.expectations(case, model, model.decoder)
    except aq_decoder.DecoderError as error:
        problems.append(str(error))
    try:
        problems += track_timed.expectations(case, model)
    except track_timed.TimedError as error:
        problems.append(str(error))
    if problems:
        raise ModelError("case does not hold together:\n  " + "\n  ".join(problems))
    return model


def feedforward_problems(model):
    """Table accesses whose outcome the case gets wrong, and accesses whose outcome depends on
    when the bus lets them out."""
    problems = []
    for access in model.ff_accesses:
        where = f"{access.op} {access.name} of table {access.table} planned for {access.start}"
        if access.resp is not None and access.resp != access.seen_resp:
            problems.append(f"{where}: the case expects response {access.resp}, the specification"
                            f" gives {access.seen_resp}")
        if access.op == "rd" and access.value is not None and \
                (access.value ^ access.seen_value) & access.mask:
            problems.append(f"{where}: the case expects {access.value:#x}, the table holds"
                            f" {access.seen_value:#x}")
        if not access.timed:
            near = [k.act for k in model.lookups if k.table == access.table
                    and access.start - PKG["PLAY_LATENCY"] - 2 <= k.act <= access.start + LOOSE_SPAN + 3]
            if near:
                problems.append(f"{where}: a lookup of the table acts in {near[0]}, so the access must"
                                " be timed")

    return problems


def feedforward_expectations(case, model):
    problems = []
    for want in case.get("expect_ff", []):
        if "table" in want:
            # Every syndrome of the mask that set-up wrote, or the ones the case names
            table = int(want["table"])
            seen = {k.syndrome for k in model.lookups if k.table == table and k.hit}
            if want.get("syndromes") == "all":
                sources = bin(model.tables[table].settings["mask"][0][1]).count("1")
                missing = set(range(1 << sources)) - seen
                if missing:
                    problems.append(f"table {table}: {len(missing)} syndromes never looked up,"
                                    f" {sorted(missing)[0]} among them")
            elif "syndromes" in want and sorted(seen) != sorted(int(v) for v in want["syndromes"]):
                problems.append(f"table {table}: syndromes {sorted(seen)} looked up, the case says"
                                f" {want['syndromes']}")
            continue
        qubit = int(want["qubit"])
        own = [k for k in model.lookups if k.qubit == qubit and k.cancelled is None]
        for name, value in (("hits", True), ("misses", False)):
            shots = sorted({k.shot for k in own if k.hit == value})
            if name in want and shots != sorted(int(v) for v in want[name]):
                problems.append(f"lookups of lane {qubit}: {name} in shots {shots}, the case says"
                                f" {want[name]}")
        if "miss" in want:
            kinds = sorted({k.miss for k in own if not k.hit})
            if kinds != sorted([want["miss"]] if isinstance(want["miss"], str) else want["miss"]):
                problems.append(f"lookups of lane {qubit} miss by {kinds}, the case says {want['miss']}")
        for name, count in (("count", len(own)), ("deadline", sum(k.deadline for k in own)),
                            ("cancelled", sum(1 for k in model.lookups
                                              if k.qubit == qubit and k.cancelled is not None))):
            if name in want and count != int(want[name]):
                problems.append(f"lookups of lane {qubit}: {name} {count}, the case says {want[name]}")
        if "codes" in want:
            codes = sorted({k.code for k in own if k.hit})
            if codes != sorted(int(v) for v in want["codes"]):
                problems.append(f"lookups of lane {qubit}: codes {codes}, the case says {want['codes']}")
    return problems


KIND_NAMES = {"measure": KIND_MEASURE, "reset": KIND_RESET, "shot_error": KIND_SHOT_ERROR,
              "halt": KIND_HALT}


def check_expectations(case, model):
    """What the case says it shows, checked on the model's own results before any simulation."""
    problems = counter_problems(model) + group_problems(model) + feedforward_expectations(case, model)
    for want in case.get("expect", []):
        found = [r for r in model.records
                 if r.qubit == int(want["qubit"])
                 and ("shot" not in want or r.shot == int(want["shot"]))
                 and ("kind" not in want or r.kind == KIND_NAMES[want["kind"]])]
        if "count" in want and len(found) != int(want["count"]):
            problems.append(f"expected {want['count']} records for {want}, the model has {len(found)}")
        if not found and want.get("count", 1):
            problems.append(f"no record for {want}")
        for r in found:
            if "causes" in want:
                causes = sum(CAUSE[name] for name in want["causes"])
                if r.causes != causes:
                    problems.append(f"{want}: record at {r.cycle} has causes {r.causes:#x}")
            for name in ("discard", "attempts", "herald_state", "heralded", "leakage_seen",
                         "state", "lru_count", "shelved"):
                if name in want and getattr(r, name) != want[name]:
                    problems.append(f"{want}: record at {r.cycle} has {name} {getattr(r, name)}")
        # The states of the records found, in the order they come
        if "states" in want:
            states = [r.state for r in sorted(found, key=lambda r: r.cycle)]
            if states != [STATES[name] for name in want["states"]]:
                problems.append(f"{want}: records have states {states}")
    for want in case.get("expect_branches", []):
        qubit = int(want["qubit"])
        for name, value in (("hits", True), ("misses", False)):
            shots = sorted({shot for q, shot, _, _, hit in model.branches if q == qubit and hit == value})
            if name in want and shots != sorted(int(s) for s in want[name]):
                problems.append(f"branches of lane {qubit}: {name} in shots {shots}, the case says"
                                f" {want[name]}")
        shots = {shot for q, shot, _, _, _ in model.branches if q == qubit}
        for shot in want.get("shots", []):
            if int(shot) not in shots:
                problems.append(f"lane {qubit} never branches in shot {shot}")
    return problems


def depletion_expectations(case, model):
    """Depletion triggers and shot ends that a case gives by hand, in cycles after the strobe of
    its shot: `ports` lists the port cycles of the qubit's triggers from that shot's windows,
    `dropped` those of them that meet a low ready, `pulses` their pulse IDs, `shot_end` the cycle
    of the lane's shot end and `pending` the most triggers of the qubit between their window's
    last word and their port cycle at once."""
    problems = []
    for want in case.get("expect_depletion", []):
        qubit = int(want["qubit"])
        shot = int(want.get("shot", 0))
        strobe = model.strobe_cycles[shot]
        own = sorted((t for t in model.depletions if t.qubit == qubit and t.window.shot == shot),
                     key=lambda t: t.port)
        where = f"depletion triggers of qubit {qubit} in shot {shot}"
        if "ports" in want:
            ports = [t.port - strobe for t in own]
            if ports != [int(v) for v in want["ports"]]:
                problems.append(f"{where}: ports {ports}, the case says {want['ports']}")
        if "dropped" in want:
            dropped = [t.port - strobe for t in own if not t.taken]
            if dropped != [int(v) for v in want["dropped"]]:
                problems.append(f"{where}: dropped {dropped}, the case says {want['dropped']}")
        if "pulses" in want:
            pulses = sorted({t.pulse for t in own})
            if pulses != sorted(int(v) for v in want["pulses"]):
                problems.append(f"{where}: pulses {pulses}, the case says {want['pulses']}")
        if "pending" in want:
            most = max((sum(1 for t in own if t.window.last < cycle <= t.port)
                        for cycle in {t.port for t in own}), default=0)
            if most != int(want["pending"]):
                problems.append(f"{where}: at most {most} pending, the case says {want['pending']}")
        if "shot_end" in want:
            # A run starts with a shot end of its own, before the first strobe
            end = min((c for c in model.shot_end_of.get((qubit, shot), []) if c > strobe),
                      default=None)
            if end is None or end - strobe != int(want["shot_end"]):
                seen = None if end is None else end - strobe
                problems.append(f"qubit {qubit}: shot {shot} ends at {seen}, the case says"
                                f" {want['shot_end']}")
    return problems


def shelve_expectations(case, model):
    """Drive triggers and windows of a qubit in one shot as a case gives them by hand, in cycles
    after the shot's strobe: `drive` lists [port cycle, pulse] of every trigger on the port,
    `dropped` the port cycles of those that the channel drops, `withheld` the port cycles of herald
    shelves the engine kept back, `windows` [first word, last word] of every window, and `late`
    whether a shelved request found the engine not ready."""
    problems = []
    for want in case.get("expect_shelve", []):
        qubit = int(want["qubit"])
        shot = int(want.get("shot", 0))
        strobe = model.strobe_cycles[shot]
        following = [c for c in model.strobe_cycles if c > strobe]
        end = following[0] if following else 1 << 60
        where = f"qubit {qubit} in shot {shot}"
        own = sorted((t for t in model.triggers if t.qubit == qubit and strobe <= t.port < end),
                     key=lambda t: t.port)
        seen = {
            "drive": [[t.port - strobe, t.pulse] for t in own],
            "dropped": [t.port - strobe for t in own
                        if t.dropped or (qubit, t.port) in model.ready_low],
            "withheld": [c - strobe for q, n, c in model.withheld if q == qubit and n == shot],
            "windows": [[w.first - strobe, w.last - strobe] for w in model.windows
                        if w.qubit == qubit and w.shot == shot and not w.abandoned],
            "late": any(q == qubit and n == shot for q, n, _ in model.late_shelves),
        }
        for name, value in seen.items():
            if name in want and value != want[name]:
                problems.append(f"{where}: {name} {value}, the case says {want[name]}")
    return problems


def tracking_expectations(case, model):
    """What a case says its tracking shows, as counts or [least, most] per qubit."""
    problems = []
    for want in case.get("expect_track", []):
        qubit = int(want["qubit"])
        tracker = model.trackers.get(qubit)
        if tracker is None:
            problems.append(f"qubit {qubit}: the case expects tracking but has none")
            continue
        own = [w for w in model.windows if w.qubit == qubit and not w.abandoned]
        if "shots" in want:
            first, last = (int(s) for s in want["shots"])
            own = [w for w in own if first <= w.shot <= last]
        if "drawn" in want:
            own = [w for w in own if w.drawn == STATES[want["drawn"]]]
        counts = {
            "windows": len(own),
            "spoiled": sum(1 for w in own if w.state != w.drawn),
            "ambiguous": sum(1 for w in own if w.state == STATES["ambiguous"]),
            "moved": sum(1 for w in own if w.tracked_move),
            "sets": len(tracker.sets),
            "applied": sum(1 for s in tracker.sets if s.outcome == "applied"),
            "dropped": sum(1 for s in tracker.sets if s.outcome in ("dropped", "host wins")),
        }
        for name, value in counts.items():
            if name not in want:
                continue
            bounds = want[name] if isinstance(want[name], list) else [want[name], want[name]]
            if not int(bounds[0]) <= value <= int(bounds[1]):
                problems.append(f"qubit {qubit}: {name} {value}, the case says {want[name]}")
        if "states" in want:
            states = sorted({w.state for w in own})
            if states != sorted(STATES[s] for s in want["states"]):
                problems.append(f"qubit {qubit}: decided states {states}, the case says"
                                f" {want['states']}")
        if "alarm" in want:
            kinds = sorted({name for _, s in tracker.alarms
                            for name, hit in zip(track.ALARM_KINDS, s.kinds) if hit})
            if kinds != sorted(want["alarm"]):
                problems.append(f"qubit {qubit}: alarms {kinds}, the case says {want['alarm']}")
    return problems


def generate(case_path, out_dir):
    case = load_case(case_path)
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)

    # A global reset cuts the first run short and a second run follows from scratch
    reset = case.get("reset")
    phases = [simulate_checked(case)]
    if reset:
        first = phases[0]
        cut = first.strobe_cycles[int(reset["shot"])] + int(reset["offset"])
        hold = int(reset.get("hold", 5))
        # Host traffic the first run planned from the cut on never goes out
        script = first.script
        script.truncate(cut)
        if script.last_at() > cut - 100:
            raise ModelError(f"host access at {script.last_at()} is too close to the reset at {cut}")
        script.at(cut - 100)
        script.command("consume 0")
        script.at(cut)
        if reset.get("early"):
            script.command(f"reset_early {hold}")
            aq_trace.early_accesses(case, script)
            aq_decoder.early_accesses(script, HDR)
        else:
            script.command(f"reset {hold}")
        script.read("REG_ID", HDR.REG_ID_RESET)
        script.write("REG_SCRATCH", 0x5A5A_A5A5)
        script.read("REG_SCRATCH", 0x5A5A_A5A5)
        script.read("REG_STREAM_HEAD", 0)
        origin = cut + hold + 2
        second = simulate_checked(case, origin, script)
        first.cut = cut
        phases = [first, second]
    for model in phases:
        if not hasattr(model, "cut"):
            model.cut = model.length
    model = phases[-1]
    script = model.script
    count = model.count
    length = model.length

    # Converter words, with the last word of every first reset window marked
    for f in range(case["feedlines"]):
        raw = np.zeros((length, 4), dtype=np.int64)
        overrange = np.zeros((length, 4), dtype=bool)
        valid = np.ones(length, dtype=bool)
        for phase in phases:
            low = getattr(phase, "origin", 0)
            high = min(phase.cut, phase.length)
            trace = phase.traces[f]
            raw[low:high] = trace.raw[low:high]
            overrange[low:high] = trace.overrange[low:high]
            valid[low:high] = trace.valid[low:high]
        marks = {}
        for phase in phases:
            for w in decided_windows(phase):
                if phase.qubits[w.qubit].feedline == f:
                    marks[w.last] = marks.get(w.last, 0) | (1 << w.qubit)
        write_adc(out / f"adc{f}.mem", sig.FeedlineTrace(raw=raw, overrange=overrange, valid=valid,
                                                        rotation=0, signal=None, decay=[],
                                                        final_state=[]), marks, length, count)
    # Kind of the window for the qubit check: 0 reset, 1 reset with LRU, 2 plain with LRU
    outcomes = []
    for phase in phases:
        for w in sorted(decided_windows(phase), key=lambda w: (w.last, w.qubit)):
            kind = 2 if not (w.reset_first or w.herald) else int(w.lru)
            pi = w.setup.shelved_pi_pulse if w.shelved else w.setup.pi_pulse
            outcomes.append(f"{w.qubit} {w.reported} {pi} {w.setup.identity_pulse} "
                            f"{w.setup.lru_pulse} {kind}")
    (out / "outcomes.txt").write_text("".join(line + "\n" for line in outcomes))

    # Drive channels and the trigger
    triggers = [t for phase in phases for t in phase.triggers if t.port < phase.cut]
    ready_low = set().union(*(phase.ready_low for phase in phases))
    trig_cycles = set().union(*({c for c in phase.trig_cycles if c < phase.cut} for phase in phases))
    ready_percent = int(case.get("drive", {}).get("ready_percent", 100))
    ready_rng = np.random.default_rng(int(case["seed"]) + 7)
    draws = ready_rng.integers(0, 100, size=(length, count)) < ready_percent
    ports = {(t.qubit, t.port) for t in triggers}
    ready = np.zeros(length, dtype=np.int64)
    for cycle in range(length):
        value = 0
        for q in range(count):
            high = (draws[cycle, q] or (q, cycle) in ports) and (q, cycle) not in ready_low
            value |= int(high) << q
        ready[cycle] = value
    write_stimulus(out / "stim.mem", length, count, trig_cycles, ready)
    write_groups(out / "groups.txt", phases, case)
    write_ff_marks(out / "ff_marks.txt", phases)
    (out / "drive.txt").write_text("".join(
        f"{t.port} {t.qubit} {t.pulse} {t.phase_reset} {t.conditional}\n"
        for t in sorted(triggers, key=lambda t: (t.port, t.qubit)) if not t.dropped))
    write_readout(out, phases, case, length, count)
    ready = aq_decoder.write_files(out, phases, case, length)
    try:
        for phase in phases:
            phase.decoder.run(ready, phase.origin, length,
                              cut=phase.cut if phase.cut < phase.length else None)
    except aq_decoder.DecoderError as error:
        raise ModelError(str(error)) from error
    problems = aq_decoder.reset_expectations(case, phases)
    if problems:
        raise ModelError("; ".join(problems))
    aq_decoder.write_beats(out, phases, case)

    # With the consumer paused, records past what the ring holds may drop. Records of bursts in
    # flight sit in the ring and the record FIFO at once, so the FIFO adds no sure room
    stream = case.get("stream", {})
    if stream.get("pause"):
        record_bytes = 32 if full_mode(case) else 16
        room = (1 << int(stream.get("size_log2", 12))) // record_bytes
        resume = model.strobe_cycles[int(stream["pause"][0])] + int(stream["pause"][1])
        ordered = sorted(model.records, key=lambda r: (r.cycle, r.qubit))
        # The ring has no room until the consumer has read it and moved the tail, so a record
        # that comes soon after the consumer resumes can still drop
        for rank, r in enumerate(ordered):
            r.delivered = rank < room - int(stream.get("margin", 16)) or r.cycle > resume + RESUME_MARGIN

        # Past the ring, the FIFO and every staging queue, a qubit whose queue has taken two
        # records since then drops the rest for sure, as long as the consumer stays paused
        if stream.get("sure_drops"):
            full = room + RECORD_FIFO_DEPTH + STAGING_DEPTH * model.count + int(stream.get("margin", 16))
            since = {}
            for rank, r in enumerate(ordered):
                if rank < full or r.cycle >= resume:
                    continue
                since[r.qubit] = since.get(r.qubit, 0) + 1
                r.must_drop = since[r.qubit] > STAGING_DEPTH

    # Past the stream's throughput any record may drop, and the gaps must account for every drop
    if stream.get("overload"):
        for r in model.records:
            r.delivered = False

    # Records: a run cut by reset delivers a prefix of its own
    for phase in phases[:-1]:
        for r in phase.records:
            r.cut = True
    records = [r for phase in phases for r in phase.records]
    finish_script(model, case, script, length)
    (out / "host.txt").write_text(script.text())
    memory = case.get("memory", {})
    settings = {
        "max_cycles": length + int(case.get("drain", 4000)) + 2000 + 20 * model.trace_reads,
        "drain_cycles": 50,
        "awready_percent": memory.get("awready_percent", 70),
        "wready_percent": memory.get("wready_percent", 70),
        "bdelay_max": memory.get("bdelay_max", 6),
        "error_burst": memory.get("error_burst", -1),
        "memory_seed": memory.get("seed", int(case["seed"])),
        "ring_base": ring_base(case),
        "ring_size": 1 << int(case.get("stream", {}).get("size_log2", 12)),
        "poll_gap_max": int(stream.get("poll_gap_max", 0)),
        "gap_check": int(bool(stream.get("gap_check", False))),
    }
    (out / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in settings.items()))
    write_records(out / "records.txt", records, full_mode(case))
    write_corners(out / "corners.txt", phases, records)
    aq_track_corners.append_tracking_corners(out / "corners.txt", phases)
    aq_depletion_corners.append_depletion_corners(out / "corners.txt", phases)
    aq_shelve_corners.append_shelve_corners(out / "corners.txt", phases)
    aq_decoder.append_corners(out / "corners.txt", phases)
    for number, phase in enumerate(phases):
        summary(phase, out, f" (run {number + 1} of {len(phases)})" if len(phases) > 1 else "")
    shelving = aq_shelve_corners.shelve_counts(phases, [phase.cut for phase in phases])
    if any(shelving.values()):
        print(f"{out} shelving: " + ", ".join(f"{k} {v}" for k, v in shelving.items()))
    try:
        aq_decoder.same_as(case, case_path, out, generate)
    except aq_decoder.DecoderError as error:
        raise ModelError(str(error)) from error
    try:
        aq_trace.same_as(case, case_path, out, generate)
    except aq_trace.TraceError as error:
        raise ModelError(str(error)) from error
    return phases


def write_readout(out, phases, case, length, count):
    """Readout ready of every cycle, and each depletion trigger on the port as its cycle, qubit,
    pulse and whether the ready of that cycle takes it."""
    depletions = sorted((t for phase in phases for t in phase.depletions if t.port < phase.cut),
                        key=lambda t: (t.port, t.qubit))
    low = set().union(*(phase.readout_low for phase in phases))
    percent = case.get("readout", {}).get("ready_percent", 100)
    ports = {(t.qubit, t.port) for t in depletions}
    draws = np.random.default_rng(int(case["seed"]) + 11).integers(0, 100, size=(length, count))
    lines = []
    for cycle in range(length):
        value = 0
        for q in range(count):
            chance = int(per_qubit(percent, q, 100) if isinstance(percent, dict) else percent)
            high = (draws[cycle, q] < chance or (q, cycle) in ports) and (q, cycle) not in low
            value |= int(high) << q
        lines.append(hex_word(value, (count + 3) // 4))
    (out / "readout.mem").write_text("\n".join(lines) + "\n")
    (out / "readout.txt").write_text("".join(f"{t.port} {t.qubit} {t.pulse} {int(t.taken)}\n"
                                             for t in depletions))


def decided_windows(phase):
    """Windows whose result decides an engine trigger at the fixed latency: first and herald
    windows of resets, and plain windows with the LRU flag. The qubit check takes the first trigger
    after a window's result, so a window is left out when some other trigger of its qubit reaches
    the port between its result and its own trigger, unless that is the trigger of an earlier
    window that the check holds."""
    latency = PKG["FEEDBACK_LATENCY"]
    ports = {}
    for t in phase.triggers:
        if t.port < phase.cut and not t.dropped:
            ports.setdefault(t.qubit, []).append(t)
    chosen = []
    held = set()
    for w in sorted(phase.windows, key=lambda w: (w.last, w.qubit)):
        if not (w.reset_first or w.herald or w.lru):
            continue
        own = [t for t in ports.get(w.qubit, []) if t.port == w.last + latency]
        if not own or not own[0].conditional or own[0].drawn < 0:
            continue
        if any(w.last + PKG["RESULT_LATENCY"] <= t.port < w.last + latency
               and (w.qubit, t.port) not in held for t in ports.get(w.qubit, [])):
            continue
        chosen.append(w)
        held.add((w.qubit, w.last + latency))
    return chosen


def finish_script(model, case, script, length):
    stream = case.get("stream", {})
    if stream.get("pause"):
        shot, offset = stream["pause"]
        script.at(model.strobe_cycles[int(shot)] + int(offset))
        script.command("consume 1")
    script.at(max(length, script.cost + 50))
    script.command(f"records {len(model.records)} 4000")
    script.command(f"drops {int(stream.get('min_drops', 0))}")
    for q, engine in enumerate(model.engines):
        for name in COUNTER_NAMES:
            script.read("COUNTER_" + name.upper(), engine.counter_value(name, model.counter_writes),
                        index=q)

    # Sticky error bits, less the overflow bit where drops are allowed. An applied alarm sets the
    # TRACK bit
    mask = (HDR.CAUSE_ALL_MASK | HDR.CAUSE_TRACK_MASK) \
        & ~(HDR.CAUSE_OVERFLOW_MASK if stream.get("drops") else 0)
    seen = 0
    for q, engine in enumerate(model.engines):
        bits = 0
        for _, bit in engine.causes:
            bits |= bit
        bits = sticky_bits(bits)
        tracker = model.trackers.get(q)
        if tracker is not None and tracker.alarms:
            bits |= HDR.CAUSE_TRACK_MASK
        seen |= bits
        script.read("QSTATUS_ERROR", bits, mask, index=q)
    script.read("REG_ERROR_CAUSE", seen, mask)
    try:
        aq_decoder.final_reads(model.decoder, script)
    except aq_decoder.DecoderError as error:
        raise ModelError(str(error)) from error
    model.trace_reads = aq_trace.final_reads(model, script)


def write_groups(path, phases, case):
    """Each group reset of the case: members, first window end, last window end, the bound
    ((limit + 1) rounds plus 32 cycles) and the play that every member issues after the release."""
    check = case.get("group_check")
    lines = []
    for phase in phases if check else []:
        events = {}
        for qubit, shot, first, last, limit, rounds in phase.resets:
            group = phase.qubits[qubit].group
            events.setdefault((group, shot), []).append((qubit, first, last, limit, rounds))
        for (group, shot), members in sorted(events.items(), key=lambda e: min(m[1] for m in e[1])):
            if len(members) != len(phase.groups[group].members):
                continue
            if "groups" in check and group not in check["groups"]:
                continue
            mask = sum(1 << q for q, *_ in members)
            # Latest first window end, largest limit, longest round
            bound = (max(m[1] for m in members) + (max(m[3] for m in members) + 1)
                     * max(m[4] for m in members) + 32)
            lines.append(f"{mask:x} {min(m[1] for m in members)} {max(m[2] for m in members)} "
                         f"{bound} {int(check['pulse'])} {int(check['ts'])}")
    path.write_text("".join(line + "\n" for line in lines))


def write_ff_marks(path, phases):
    """Last word of the last source window of every correction whose lookup acted at the earliest
    deadline, with its target qubit, for the latency measured at the ports. A correction is left
    out when another trigger of its qubit reaches the port after that word's result and before
    it, since the testbench takes the first trigger it sees."""
    lines = []
    for phase in phases:
        shown = [t for t in phase.triggers if t.port < phase.cut and not t.dropped]
        for t in sorted(shown, key=lambda t: (t.port, t.qubit)):
            if t.lookup is None or not t.lookup.deadline:
                continue
            result = t.lookup.last_end + PKG["RESULT_LATENCY"]
            if any(o.qubit == t.qubit and result <= o.port < t.port for o in shown):
                continue
            lines.append(f"{t.lookup.last_end} {t.qubit}")
    path.write_text("".join(line + "\n" for line in lines))


def write_corners(path, phases, records):
    """How often each corner case of the requirements came up in the case, for the functional
    coverage of the testbench. The retry limit of zero shows in the records themselves."""
    counts = dict.fromkeys(("deadline_cycle", "overrange_last_sample", "overlapping_windows",
                            "full_ring_discard", "restart_during_herald"), 0)
    for phase in phases:
        counts["deadline_cycle"] += phase.deadline_hits
        feedline = {q: setup.feedline for q, setup in enumerate(phase.qubits)}
        for w in phase.windows:
            rotation = phase.rotation[feedline[w.qubit]]
            counts["overrange_last_sample"] += sum(
                1 for f, cycle, sample in phase.overrange
                if f == feedline[w.qubit] and cycle == w.last and sample == 3 - rotation)
        # Windows of different lengths open at once on one feedline
        ordered = sorted(phase.windows, key=lambda w: w.first)
        for n, w in enumerate(ordered):
            for other in ordered[n + 1:]:
                if other.first > w.last:
                    break
                if feedline[other.qubit] == feedline[w.qubit] and other.length != w.length:
                    counts["overlapping_windows"] += 1
        for cycle, members in phase.restart_flushes:
            counts["restart_during_herald"] += sum(
                1 for w in phase.windows if w.herald and w.qubit in members and w.first <= cycle <= w.last)
    counts["full_ring_discard"] = sum(1 for r in records if r.discard and (r.must_drop or not r.delivered))

    # Lookups, written only where they came up. A miss of an enabled table is absent when some
    # source has no valid entry, and stale when every source has one but of another shot or index
    lookups = dict.fromkeys(("ff_miss_absent", "ff_miss_stale", "ff_miss_disabled",
                             "ff_deadline_cycle", "ff_target_halt_in_flight"), 0)
    for phase in phases:
        for k in phase.lookups:
            if k.cancelled is not None:
                lookups["ff_target_halt_in_flight"] += 1
            elif k.miss == "disabled":
                lookups["ff_miss_disabled"] += 1
            elif k.miss == "stale" and not k.absent:
                lookups["ff_miss_stale"] += 1
            elif k.miss:
                lookups["ff_miss_absent"] += 1
            elif k.deadline:
                lookups["ff_deadline_cycle"] += 1
    counts.update((name, count) for name, count in lookups.items() if count)
    path.write_text("".join(f"{name} {count}\n" for name, count in counts.items()))


def write_records(path, records, full):
    """Expected records of every qubit in emission order, with the double-model I/Q, the last
    window word of a measure record, the cycle of the descriptor and the fields of beat 1."""
    lines = []
    # A run cut by a reset comes first, so the consumer drops what is left of it at the reset
    for r in sorted(records, key=lambda r: (not r.cut, r.cycle, r.qubit)):
        w = r.window if r.kind <= KIND_RESET else None
        i, q = (r.i, r.q) if full else (0, 0)
        i_double, q_double = (w.i_double, w.q_double) if w and full else (0.0, 0.0)
        double_state, margin = (w.reported_double, min(w.margin, 1e9)) if w else (r.state, 1e9)
        last = w.last if w and r.kind == KIND_MEASURE else -1
        lines.append(f"{r.qubit} {r.kind} {r.shot} {r.timestamp} {r.state} {r.herald_state} "
                     f"{r.attempts} {r.leakage_seen} {r.heralded} {r.causes} {r.discard} "
                     f"{i} {q} {i_double:.4f} {q_double:.4f} {2 if r.cut else 3 if r.must_drop else int(not r.delivered)} "
                     f"{double_state} {margin:.3f} {last} {r.cycle} {r.lru_count if full else 0} "
                     f"{r.epoch if full else 0} {r.alarm if full else 0} {r.shelved if full else 0}")
    path.write_text("".join(line + "\n" for line in lines))


def summary(model, out, label=""):
    kinds = ["measure", "reset", "shot error", "halt"]
    counts = {k: sum(1 for r in model.records if r.kind == n) for n, k in enumerate(kinds)}
    if model.depletions:
        counts["depletion"] = len(model.depletions)
    lookups = [k for k in model.lookups if k.cancelled is None]
    if lookups:
        counts["lookup hit"] = sum(k.hit for k in lookups)
        counts["lookup miss"] = len(lookups) - counts["lookup hit"]
    print(f"{out}{label}: {len(model.windows)} windows, {len(model.triggers)} triggers, "
          + ", ".join(f"{v} {k}" for k, v in counts.items() if v))
    if model.decoder.used:
        print(f"{out}{label}: {model.decoder.summary()}")
    if model.trace.used:
        print(f"{out}{label}: {model.trace.summary()}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case files (dv/tests/cases/*.yaml)")
    parser.add_argument("--out", default=str(ROOT / "build" / "top" / "cases"),
                        help="folder that gets one directory per case")
    args = parser.parse_args(argv)
    failed = False
    for case in args.cases:
        name = pathlib.Path(case).stem
        try:
            generate(case, pathlib.Path(args.out) / name)
        except ModelError as error:
            print(f"{name}: {error}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
