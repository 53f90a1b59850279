"""Decoder port of aq_qcu, cycle by cycle, fed by the result and halt events of the control model."""

from __future__ import annotations

import pathlib
import shutil
from dataclasses import dataclass

import numpy as np

from aq_track import package_constants

PKG = package_constants()
QUEUE_DEPTH = PKG["DECODER_QUEUE_DEPTH"]
FIFO_DEPTH = PKG["DECODER_FIFO_DEPTH"]
SEQ_MASK = (1 << PKG["DECODER_SEQ_WIDTH"]) - 1
COUNTER_MAX = 0xFFFFFFFF
HALT_CAUSE = 1 << 5
# A write offered in p holds from p + 3, and a read offered in p samples in p + 2
WRITE_HOLDS = 3
READ_SAMPLES = 2
# Cycles the final reads wait for the port to drain
DRAIN_LIMIT = 2000
REGISTERS = ("DEC_CTRL", "DEC_MASK", "DEC_HERALD", "DEC_DROP_COUNT", "DEC_SEQ", "DEC_STATUS")
KINDS = {"plain": 1, "first": 2, "herald": 3, "halt": 4}


class DecoderError(Exception):
    pass


@dataclass
class Beat:
    cycle: int
    qubit: int
    kind: str
    timestamp: int
    shot: int
    index: int
    state: int = 0
    adc_fault: int = 0
    herald: int = 0
    shelved: int = 0
    causes: int = 0
    halt: int = 0
    last: int = -1
    seq: int = -1
    written: int = -1
    port: int = -1
    dropped: bool = False
    cut: bool = False

    def word(self):
        return ((self.seq & SEQ_MASK) << 112 | self.halt << 104 | self.causes << 97
                | self.shelved << 96 | self.herald << 95 | self.adc_fault << 94
                | (self.state & 3) << 92 | (self.index & 0xFF) << 84 | (self.qubit & 0xF) << 80
                | (self.shot & 0xFFFFFFFF) << 48 | (self.timestamp & ((1 << 48) - 1)))


class Settings:
    """One port setting as the registers give it, by the cycle from which each value holds."""

    def __init__(self, value):
        self.steps = [(-(1 << 60), value)]

    def set(self, cycle, value):
        self.steps.append((cycle, value))
        self.steps.sort(key=lambda s: s[0])

    def at(self, cycle):
        value = self.steps[0][1]
        for start, step in self.steps:
            if start <= cycle:
                value = step
        return value


def ready_pattern(case, phases, length):
    """TREADY of every cycle: high, high on a random share of cycles, and low spans given as
    [shot, offset, cycles] after a strobe."""
    spec = (case.get("decoder") or {}).get("ready", "high")
    if spec == "high":
        spec = {}
    percent = int(spec.get("percent", 100))
    draws = np.random.default_rng(int(case["seed"]) + 13).integers(0, 100, size=length)
    ready = draws < percent
    for phase in phases:
        for shot, offset, span in spec.get("low", []):
            first = phase.strobe_cycles[int(shot)] + int(offset)
            ready[max(first, 0):max(first + int(span), 0)] = False
    return ready


class Decoder:
    def __init__(self, model, case, header):
        self.model = model
        self.header = header
        spec = case.get("decoder")
        self.used = spec is not None
        spec = spec or {}
        full = (1 << model.count) - 1
        # Bits of qubits beyond the build are written as the case gives them and read as 0
        self.written = (int(spec.get("enable", 1)), int(spec.get("mask", 0xFFFF)),
                        int(spec.get("herald", 0)))
        self.enable = Settings(self.written[0] & 1 if self.used else 0)
        self.mask = Settings(self.written[1] & full if self.used else 0)
        self.herald = Settings(self.written[2] & full if self.used else 0)
        self.full = full
        self.candidates = []
        self.withheld = {"herald_off": 0, "masked": 0, "disabled": 0}
        self.seq_loads = {}
        self.drop_loads = {}
        self.status_reads = []
        self.waiting = {}
        self.beats = []
        self.drops = []
        self.worst_fill = 0
        self.sixteen = 0
        self.queue_full = 0
        self.fifo_full = 0
        self.last_port = None
        self.end_state = None
        self.lost = {}

    # Events of the control model

    def judged(self, cycle, qubit, herald):
        if not self.enable.at(cycle):
            return "disabled"
        if not (self.mask.at(cycle) >> qubit) & 1:
            return "masked"
        if herald and not (self.herald.at(cycle) >> qubit) & 1:
            return "herald_off"
        return None

    def result(self, cycle, window, shot, index, causes):
        if not self.used:
            return
        kind = "herald" if window.herald else "first" if window.reset_first else "plain"
        refused = self.judged(cycle, window.qubit, window.herald)
        if refused:
            self.withheld[refused] += 1
            return
        self.candidates.append(Beat(
            cycle=cycle, qubit=window.qubit, kind=kind, timestamp=self.model.now_of(window.first),
            shot=shot & 0xFFFFFFFF, index=index, state=getattr(window, "reported", window.decided),
            adc_fault=int(window.adc_fault),
            herald=int(window.herald), shelved=int(bool(getattr(window, "shelved", False))),
            causes=causes, last=window.last))

    def lane_halted(self, lane):
        """The lane's measure request as it stands when a flush takes it, still waiting for the
        engine or None."""
        self.waiting[lane.qubit] = lane.pending

    def halt(self, cycle, engine):
        """A halt or restart flush of the engine's qubit in `cycle`, before the flush abandons
        anything. The halt beat belongs to cycle + 1 and names the oldest window outstanding in
        `cycle`. A result due in the flush cycle itself is dropped, so its window counts."""
        if not self.used:
            return
        qubit = engine.qubit
        beat_cycle = cycle + 1
        outstanding = []
        for w in self.model.windows:
            if w.qubit != qubit or w.abandoned:
                continue
            arrival = w.last + PKG["RESULT_LATENCY"]
            if w.herald:
                scheduled = getattr(w, "scheduled", None)
                if scheduled is None or not (self.herald.at(beat_cycle) >> qubit) & 1:
                    continue
                start = scheduled + 1
            else:
                start = getattr(w, "accepted", w.first - PKG["ENGINE_REQ_DEPTH"] - PKG["WINDOW_LEAD"])
            if start <= cycle <= arrival:
                outstanding.append(w)
        oldest = min(outstanding, key=lambda w: w.first, default=None)
        request = self.waiting.pop(qubit, None)
        if oldest is None and request is not None and request["present"] <= cycle:
            oldest = request
        if oldest is None:
            return
        refused = self.judged(beat_cycle, qubit, False)
        if refused:
            self.withheld[refused] += 1
            return
        if isinstance(oldest, dict):
            index, herald, shelved = oldest["index"], 0, oldest.get("shelve", 0)
        else:
            index, herald, shelved = oldest.index, oldest.herald, getattr(oldest, "shelved", False)
        self.candidates.append(Beat(
            cycle=beat_cycle, qubit=qubit, kind="halt", timestamp=self.model.now_of(cycle),
            shot=engine.shot & 0xFFFFFFFF, index=index, herald=int(herald),
            shelved=int(bool(shelved)), causes=engine.accumulated(cycle) | HALT_CAUSE, halt=1))

    def host_access(self, op, name, value, cycle, timed):
        """A host access of a DEC register in the case. Returns the line to send, which a read
        with the value 'auto' takes from the port's state after the run."""
        if name not in REGISTERS:
            raise DecoderError(f"no decoder register {name}")
        if not timed and name != "DEC_STATUS":
            raise DecoderError(f"{op} {name} at {cycle}: the port reads its settings by the cycle,"
                               " so the access must be timed")
        if op == "wr":
            value = int(value) & 0xFFFFFFFF
            holds = cycle + WRITE_HOLDS
            if name == "DEC_CTRL":
                self.enable.set(holds, value & 1)
            elif name == "DEC_MASK":
                self.mask.set(holds, value & self.full)
            elif name == "DEC_HERALD":
                self.herald.set(holds, value & self.full)
            elif name == "DEC_SEQ":
                self.seq_loads[holds] = value & SEQ_MASK
            elif name == "DEC_DROP_COUNT":
                self.drop_loads[holds - 1] = value
            return None
        if value == "auto":
            read = {"name": name, "cycle": cycle + READ_SAMPLES, "value": None}
            self.status_reads.append(read)
            return read
        return None

    def counter_clear(self, cycle):
        if self.used:
            self.drop_loads[cycle + WRITE_HOLDS - 1] = 0

    # The port

    def run(self, ready, start, end, cut=None):
        """Queues, arbiter, FIFO, register slice and counters from `start`, until the traffic has
        drained or the reset in `cut`. TREADY is high past the pattern.

        With a cut, rst_ni falls just after the rising edge that begins cycle `cut`, so the beats
        taken in cycles up to cut - 1 are delivered and every other beat is lost, wherever it is."""
        self.ready = ready
        self.drops = []
        self.worst_fill = self.sixteen = self.queue_full = self.fifo_full = 0
        for beat in self.candidates:
            beat.port, beat.seq, beat.written, beat.dropped, beat.cut = -1, -1, -1, False, False
        arrivals = {}
        for beat in sorted(self.candidates, key=lambda b: (b.cycle, b.qubit)):
            if beat.cycle in arrivals and beat.qubit in arrivals[beat.cycle]:
                raise DecoderError(f"two beats of qubit {beat.qubit} in {beat.cycle}")
            arrivals.setdefault(beat.cycle, {})[beat.qubit] = beat
        self.beats = sorted(self.candidates, key=lambda b: (b.cycle, b.qubit))
        queues = [[] for _ in range(self.model.count)]
        fifo = []
        main = None
        skid = None
        last_moved = self.model.count - 1
        counter = 0
        drop_count = 0
        counted_before = 0
        drops_at = {}
        reads = {r["cycle"]: r for r in self.status_reads}
        last_event = max([b.cycle for b in self.beats] + list(self.seq_loads) + list(self.drop_loads)
                         + list(reads) + [start])
        stop = cut if cut is not None else end + 100000
        cycle = start
        while cycle < stop:
            idle = main is None and skid is None and not fifo and not any(queues)
            if cycle > last_event + 2 and idle and not drops_at and not counted_before:
                break
            high = bool(ready[cycle]) if cycle < len(ready) else True
            if cycle in reads:
                reads[cycle]["value"] = {
                    "DEC_STATUS": (self.header.DEC_STATUS_WAITING_MASK if main is not None else 0)
                    | (self.header.DEC_STATUS_HELD_MASK
                       if fifo or any(queues) or skid is not None else 0),
                    "DEC_SEQ": counter,
                    "DEC_DROP_COUNT": drop_count}.get(reads[cycle]["name"])

            # Port and register slice. The slice takes from the FIFO only while its second
            # entry is free, so TREADY reaches no FIFO read in its own cycle
            taken = main is not None and high
            if taken:
                main.port = cycle
                self.last_port = cycle
            popped = fifo.pop(0) if fifo and skid is None else None
            if taken:
                main, skid = skid or popped, None
            elif main is None:
                main = popped
            elif popped is not None:
                skid = popped

            # Arbiter, held off by a full FIFO
            moved = None
            full_fifo = len(fifo) + int(popped is not None) >= FIFO_DEPTH
            if full_fifo:
                self.fifo_full += 1
            if not full_fifo:
                for step in range(1, self.model.count + 1):
                    q = (last_moved + step) % self.model.count
                    if queues[q]:
                        moved = q
                        break
            if cycle in self.seq_loads:
                counter = self.seq_loads[cycle]
            if moved is not None:
                beat = queues[moved].pop(0)
                beat.seq = counter
                beat.written = cycle
                fifo.append(beat)
                last_moved = moved
                counter = (counter + 1) & SEQ_MASK
            # Drops of t are counted in t + 2, and act on DEC_DROP_COUNT a cycle later
            counted = drops_at.pop(cycle - 2, 0)
            counter = (counter + counted) & SEQ_MASK
            if cycle in self.drop_loads:
                drop_count = self.drop_loads[cycle]
            drop_count = min(drop_count + counted_before, COUNTER_MAX)
            counted_before = counted
            self.worst_fill = max(self.worst_fill, len(fifo))

            # New beats of this cycle, into their queues or dropped at a full one
            new = arrivals.get(cycle, {})
            if sum(1 for beat in new.values() if not beat.halt) == 16:
                self.sixteen += 1
            for q, beat in new.items():
                if len(queues[q]) >= QUEUE_DEPTH:
                    beat.dropped = True
                    self.queue_full += 1
                    self.drops.append(beat)
                    drops_at[cycle] = drops_at.get(cycle, 0) + 1
                else:
                    queues[q].append(beat)
            cycle += 1
        if cut is None and cycle >= stop:
            raise DecoderError(f"decoder traffic has not drained by cycle {stop}")
        if cut is not None:
            for beat in self.beats:
                beat.cut = True
            self.lost = {"port": int(main is not None), "spare": int(skid is not None),
                         "fifo": len(fifo), "queues": sum(len(q) for q in queues),
                         "later": sum(1 for b in self.beats if b.cycle >= cut)}
        self.end_state = {"seq": counter, "drop_count": drop_count, "end": cycle}
        return self

    def sent(self):
        """Beats the port delivers. In a run cut by reset these are the ones taken before it."""
        return [b for b in self.beats if not b.dropped and (b.port >= 0 or not b.cut)]

    def corners(self):
        counts = {"decoder_queue_full": self.queue_full, "decoder_fifo_full": self.fifo_full,
                  "decoder_sixteen": self.sixteen, "decoder_herald_off": self.withheld["herald_off"]}
        return {name: count for name, count in counts.items() if count}

    def summary(self):
        kinds = {k: sum(1 for b in self.sent() if b.kind == k) for k in KINDS}
        text = (f"decoder: {len(self.beats)} results and halt beats, {len(self.sent())} beats sent "
                f"({', '.join(f'{v} {k}' for k, v in kinds.items() if v)}), {len(self.drops)} dropped,"
                f" worst FIFO fill {self.worst_fill}")
        if self.lost:
            lost = self.lost
            text += (f"; lost with the reset: {lost['port']} on the port, {lost['spare']} in the"
                     f" spare, {lost['fifo']} in the FIFO, {lost['queues']} in the queues,"
                     f" {lost['later']} results after it")
        return text


def expectations(case, model, decoder):
    """Beats and totals that a case gives by hand. Port cycles count from the strobe of the
    beat's shot."""
    problems = []
    beats = decoder.beats
    for want in case.get("expect_decoder", []):
        if "total" in want:
            sent = len(decoder.sent())
            for name, seen in (("beats", sent), ("drops", len(decoder.drops)),
                               ("halt", sum(1 for b in decoder.sent() if b.halt))):
                if name in want and int(want[name]) != seen:
                    problems.append(f"decoder: {seen} {name}, the case says {want[name]}")
            continue
        found = [b for b in beats if b.qubit == int(want["qubit"])
                 and ("shot" not in want or b.shot == int(want["shot"]))
                 and ("kind" not in want or b.kind == want["kind"])
                 and ("index" not in want or b.index == int(want["index"]))]
        if "count" in want and len(found) != int(want["count"]):
            problems.append(f"decoder: {len(found)} beats for {want}")
            continue
        if not found and want.get("count", 1):
            problems.append(f"decoder: no beat for {want}")
        for b in found:
            strobe = model.strobe_cycles[int(want.get("shot", 0))]
            if "causes" in want:
                causes = sum(1 << ("adc", "timeout", "state", "channel", "late", "halt",
                                   "exhausted").index(n) for n in want["causes"])
                if b.causes != causes:
                    problems.append(f"decoder: {want}: beat of {b.cycle} has causes {b.causes:#x}")
            if "arrival" in want and b.cycle - strobe != int(want["arrival"]):
                problems.append(f"decoder: {want}: beat arrives at {b.cycle - strobe}")
            if "port" in want and b.port - strobe != int(want["port"]):
                problems.append(f"decoder: {want}: beat on the port at {b.port - strobe}")
            if "dropped" in want and b.dropped != bool(want["dropped"]):
                problems.append(f"decoder: {want}: dropped is {b.dropped}")
            for name in ("herald", "halt", "state", "adc_fault", "shelved", "seq"):
                if name in want and getattr(b, name) != int(want[name]):
                    problems.append(f"decoder: {want}: beat has {name} {getattr(b, name)}")
    return problems


def reset_expectations(case, phases):
    """Beats that a global reset lets through and loses, as the case gives them by hand: the
    beats delivered before it, the port cycles of the last ones taken, counted from the strobe of
    the reset's shot, and where the lost ones stood."""
    reset = case.get("reset") or {}
    want = reset.get("decoder")
    if not want or len(phases) < 2:
        return []
    first = phases[0]
    decoder = first.decoder
    strobe = first.strobe_cycles[int(reset["shot"])]
    problems = []
    delivered = sorted(b.port for b in decoder.sent())
    if "delivered" in want and len(delivered) != int(want["delivered"]):
        problems.append(f"decoder: {len(delivered)} beats delivered before the reset, the case says"
                        f" {want['delivered']}")
    if "last_taken" in want:
        last = [port - strobe for port in delivered[-len(want["last_taken"]):]]
        if last != [int(c) for c in want["last_taken"]]:
            problems.append(f"decoder: last beats before the reset taken in {last}, the case says"
                            f" {want['last_taken']}")
    for name in ("port", "spare", "fifo", "queues"):
        if name in want and decoder.lost.get(name) != int(want[name]):
            problems.append(f"decoder: {decoder.lost.get(name)} beats lost in the {name} at the"
                            f" reset, the case says {want[name]}")
    return problems


def setup_writes(decoder, script):
    if not decoder.used:
        return
    enable, mask, herald = decoder.written
    script.write("DEC_MASK", mask)
    script.write("DEC_HERALD", herald)
    script.write("DEC_CTRL", enable)


def final_reads(decoder, script):
    """Counters, settings and status once every beat has left."""
    if not decoder.used:
        return
    # A low TREADY span near the end can hold beats past the other final reads, so the port is
    # polled until it is empty
    state = decoder.end_state
    header = decoder.header
    status = header.DEC_STATUS_WAITING_MASK | header.DEC_STATUS_HELD_MASK
    script.command(f"poll DEC_STATUS 0 0 00000000 {status:08x} {DRAIN_LIMIT}")
    script.read("DEC_DROP_COUNT", state["drop_count"])
    script.read("DEC_SEQ", state["seq"], header.DEC_SEQ_MASK)
    script.read("DEC_MASK", decoder.mask.at(1 << 59), header.DEC_MASK_MASK)
    script.read("DEC_HERALD", decoder.herald.at(1 << 59), header.DEC_HERALD_MASK)


def early_accesses(script, header):
    """Accesses offered from the first cycle out of reset: the port's registers hold their reset
    values, and an enable written then reads back."""
    enable = header.DEC_CTRL_ENABLE_MASK
    status = header.DEC_STATUS_WAITING_MASK | header.DEC_STATUS_HELD_MASK
    script.write("DEC_CTRL", enable)
    script.read("DEC_CTRL", enable, enable)
    script.read("DEC_SEQ", header.REG_DEC_SEQ_RESET, header.DEC_SEQ_MASK)
    script.read("DEC_DROP_COUNT", header.REG_DEC_DROP_COUNT_RESET)
    script.read("DEC_STATUS", 0, status)
    script.read("DEC_MASK", header.REG_DEC_MASK_RESET, header.DEC_MASK_MASK)


def same_as(case, case_path, out, generate):
    """A case that names another with `same_as` differs from it in the decoder's settings only, so
    both must expect the same records, triggers and converter words."""
    other = (case.get("decoder") or {}).get("same_as")
    if not other:
        return
    other_out = out.parent / f"{out.name}.same_as"
    generate(pathlib.Path(case_path).parent / f"{other}.yaml", other_out)
    names = ["records.txt", "drive.txt", "readout.txt", "outcomes.txt", "stim.mem"]
    names += sorted(path.name for path in out.glob("adc*.mem"))
    for name in names:
        if (out / name).read_bytes() != (other_out / name).read_bytes():
            raise DecoderError(f"{name} differs from that of {other}")
    shutil.rmtree(other_out)


def write_files(out, phases, case, length):
    """dec_ready.mem, the TREADY bit of every cycle from 0."""
    ready = ready_pattern(case, phases, length)
    (out / "dec_ready.mem").write_text("".join(f"{int(v)}\n" for v in ready))
    return ready


def write_beats(out, phases, case):
    """decoder.txt, every beat expected at the port in order, as the cycle that takes it, whether a
    reset cuts its run, its kind, the port cycle of its window's last converter word (-1 for a
    halt beat) and its word."""
    lines = []
    for phase in phases:
        for b in sorted(phase.decoder.sent(), key=lambda b: b.port):
            lines.append(f"{b.port} {int(b.cut)} {KINDS[b.kind]} {b.last} {b.word():032x}")
    (out / "decoder.txt").write_text("".join(line + "\n" for line in lines))


def append_corners(path, phases):
    counts = {}
    for phase in phases:
        for name, count in phase.decoder.corners().items():
            counts[name] = counts.get(name, 0) + count
    with open(path, "a") as corners:
        corners.writelines(f"{name} {count}\n" for name, count in counts.items())
