#!/usr/bin/env python3
"""Random top-level case of aq_qcu from a seed, written for the reference model."""

from __future__ import annotations

import argparse
import copy
import math
import pathlib
import random
import sys

import yaml

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import aq_tlm  # noqa: E402
import aq_trace  # noqa: E402
import aq_depletion_corners  # noqa: E402
import aq_shelve_corners  # noqa: E402
import aq_track  # noqa: E402
from aq_tlm import package_constants  # noqa: E402

# Timing constants, in cycles
PKG = package_constants()
MEAS_LEAD = PKG["MEAS_LEAD"]
RESULT_LATENCY = PKG["RESULT_LATENCY"]
FEEDBACK_LATENCY = PKG["FEEDBACK_LATENCY"]
ENGINE_LATENCY = PKG["ENGINE_LATENCY"]
PLAY_LATENCY = PKG["PLAY_LATENCY"]
REFETCH_GAP = PKG["REFETCH_GAP"]
STROBE_GAP = PKG["STROBE_GAP"]
RELEASE_GAP = PKG["RELEASE_GAP"]
BARRIER_LATENCY = PKG["BARRIER_LATENCY"]

# A lane that falls through a BRANCH acts again 3 cycles after it. The package has no name for it
BRANCH_FALL_GAP = 3

# A measure acting at A has its result at the feedback network in A + length + RESULT_ARRIVAL
RESULT_ARRIVAL = MEAS_LEAD - 1 + RESULT_LATENCY

STATES = ("ground", "excited", "leakage", "ambiguous")

# Measure indices stay below the value at which a lane stops counting
MAX_MEASURES = 14

# Margin between the last lane waiting for a strobe and the next strobe
STROBE_MARGIN = 40

# Instruction RAM words of the shipped builds
DEPTH = PKG["INSTR_DEPTH"]

# Time the software recovery of a failed stream burst may take after shot 0, kept free of timed writes
RECOVERY_SPAN = 3000

# Operand bits of each opcode that must be 0. The table form of ADVANCE and FEEDFORWARD have
# reserved bits of their own
MEASURE_BIN_BIT = PKG["MEASURE_BIN_BIT"]
RESERVED_BITS = {0: range(1, 21), 1: range(9, 21), 2: range(MEASURE_BIN_BIT + 1, 21),
                 5: range(0, 21), 6: range(13, 21)}
ADVANCE_TABLE_RESERVED = (2, 3)
FEEDFORWARD_RESERVED = (2, 3, *range(8, 18))
MEASURE_LRU_BIT = PKG["MEASURE_LRU_BIT"]
ADVANCE_TABLE_BIT = PKG["ADVANCE_TABLE_BIT"]
EXT_SUBOP_LSB = PKG["EXT_SUBOP_LSB"]
EXT_FEEDFORWARD = 0

# Act cycle of a measure to the port cycle of its LRU trigger
LRU_SLOT_DELAY = MEAS_LEAD - 1 + FEEDBACK_LATENCY

# Chances of the leakage-reduction draws
LRU_PLAIN_CHANCE = 0.3
LRU_RESET_CHANCE = 0.4
LRU_SLOT_PLAY_CHANCE = 0.3
LRU_READY_LOW_CHANCE = 0.15
BACK_TO_BACK_CHANCE = 0.06

FF_TABLES = PKG["FF_TABLES"]
FF_MAX_SOURCES = PKG["FF_MAX_SOURCES"]
MEASURE_LENGTHS = (8, 12, 16, 20, 24, 32, 48, 64)

# Chances of the feedforward draws. They come from a stream of their own, so a seed keeps the
# qubit settings and groups that it drew before
FF_DISABLED_CHANCE = 0.1
FF_SINGLE_CHANCE = 0.4
FF_ABSENT_SOURCE_CHANCE = 0.05
FF_ROUND_CHANCE = 0.85
FF_PLANNED_CHANCE = 0.8
FF_LOOKUP_CHANCE = 0.06
FF_HIT_CHANCE = 0.65
FF_LATE_CHANCE = 0.05
FF_PLAY_AFTER_CHANCE = 0.35
FF_TABLE_LOOP_CHANCE = 0.08
FF_LOOP_ADVANCE_CHANCE = 0.2
FF_HALT_CHANCE = 0.5
FF_SESSION_CHANCE = 0.5
FF_IN_FLIGHT_CHANCE = 0.5

# A planned round's sources keep their next result from the network until this long after the
# round's deadline, so a lookup in that span sees the round's results
FF_HIT_SPAN = 16

# Cycles between the timed register accesses of one table session
FF_ACCESS_GAP = 24

# Chances of the tracking draws, from a stream of their own like the feedforward draws
TRACK_CASE_CHANCE = 0.8
TRACK_QUBIT_CHANCE = 0.5
TRACK_ENABLE_CHANCE = 0.75
TRACK_OWN_LENGTH_CHANCE = 0.7
TRACK_SMALL_SHIFT_CHANCE = 0.15
TRACK_MARGIN_CHANCE = 0.4
TRACK_TIGHT_CHANCE = 0.4
TRACK_DRIFT_CHANCE = 0.75
UNTRACKED_DRIFT_CHANCE = 0.2
TRACK_APPLY_CHANCE = 0.7
TRACK_EXACT_CHANCE = 0.6
TRACK_NEAR_STROBE_CHANCE = 0.4
TRACK_ABSENT_SNAP_CHANCE = 0.1

# Drift per shot of each state's point, in ADC LSB of its amplitude of 150. Over five shots a point
# moves by a fifth of its distance to the nearest boundary at most, so drawn states still decide
# as drawn with or without tracking
DRIFT_RATE = 3.0
AMPLITUDE = 150.0

# Boundary moves by the margins and drift limits, as fractions of a centroid's distance from the
# origin and in ADC LSB of the amplitude
MARGIN_MOVE = 0.08
TIGHT_LIMIT = 6.0

# Cycles kept free on the bus around a timed access, and the time a snapshot's reads take
TIMED_GUARD = 60
SNAP_READS = 15

# Chances of the depletion draws, from a stream of their own like the tracking draws
DEPLETION_CASE_CHANCE = 0.85
DEPLETION_QUBIT_CHANCE = 0.6
DEPLETE_PLAIN_CHANCE = 0.5
DEPLETE_RESET_CHANCE = 0.6
DEPLETION_BURST_CHANCE = 0.35
DEPLETION_FULL_BURST_CHANCE = 0.5
DEPLETION_HALT_CHANCE = 0.6
DEPLETION_READY_LOW_CHANCE = 0.25

# Delays by kind: 0, 1, a few cycles, the longest and any
DEPLETION_DELAYS = (("zero", 0.15), ("one", 0.1), ("small", 0.2), ("longest", 0.2), ("any", 0.35))
DEPLETION_SMALL = (2, 12)

# Back-to-back windows of MIN_WINDOW words at the longest delay keep DEPLETION_PENDING triggers
# pending at once. A burst of a few more than that reaches the full count, the shorter ones less
MIN_WINDOW = PKG["MIN_WINDOW"]
DEPLETION_PENDING = PKG["DEPLETION_PENDING"]
DEPLETION_DELAY_MAX = PKG["DEPLETION_DELAY_MAX"]

# Chances of the shelving draws, from a stream of their own like the depletion draws
SHELVE_CASE_CHANCE = 0.7
SHELVE_QUBIT_CHANCE = 0.5
SHELVE_PLAIN_CHANCE = 0.4
SHELVE_RESET_CHANCE = 0.5
SHELVE_RESET_MAP_CHANCE = 0.35
SHELVE_READY_LOW_CHANCE = 0.15

# Leads by kind: the smallest, a few cycles and the longest or any, and the reset map
SHELVE_LEADS = (("least", 0.3), ("small", 0.4), ("longest", 0.1), ("any", 0.2))
SHELVE_SMALL = (2, 16)
SHELVE_LEAD_MIN = PKG["SHELVE_LEAD_MIN"]
SHELVE_LEAD_MAX = (1 << PKG["SHELVE_LEAD_WIDTH"]) - 1
RESET_MAP = ("ground", "excited", "excited", "ambiguous")

# Short windows at the end of a shot, from a stream of their own: a case draws a few LRU
# measures, each followed by a plain window of 4 or 5 words up to 3 cycles later
SHORT_CASE_CHANCE = 0.5
SHORT_PAIRS = (1, 3)
SHORT_LENGTHS = (MIN_WINDOW, MIN_WINDOW + 1)
SHORT_GAPS = (0, 0, 0, 1, 1, 2, 3)
SHORT_LRU_LENGTHS = (*SHORT_LENGTHS, 8, 12, 16, 24)
SHORT_SECOND_LRU_CHANCE = 0.25
SHORT_MORE_SLOTS_CHANCE = 0.3

# A window of 4 or 5 words misdecides where another tone of its feedline overlaps it, since the
# tones are not orthogonal over 16 or 20 samples. Such windows open this many cycles after the
# last word that any other lane of the feedline can still sample in that shot
QUIET_GUARD = 16

# Second halts, from a stream of their own: another member of the halted group meets an illegal
# word 0 to 2 cycles after the first, and a restart command pulses in h - 1, h or h + 1 for the
# first halt h. The first word acts late enough that the command keeps clear of a soft shot write
# before it, and the shot lasts long enough for the status reads after it
SECOND_HALT_CHANCE = 0.2
SECOND_HALT_GAPS = (1, 1, 1, 1, 0, 2)
SECOND_HALT_OFFSETS = (-1, 0, 0, 1)
SECOND_HALT_FROM = 64
SECOND_HALT_ROOM = 200
SECOND_HALT_KINDS = ("opcode", "opcode", "reserved", "window")

# Status reads after a restart
STATUS_READ_GAP = 10
GROUP_STATUS_FIELDS = aq_tlm.HDR.GROUP_STATUS_HALTED_MASK | aq_tlm.HDR.GROUP_STATUS_CAUSE_MASK \
    | aq_tlm.HDR.GROUP_STATUS_LANE_MASK | aq_tlm.HDR.GROUP_STATUS_PC_MASK

# Bus time of a patch's two loose writes, each of which the consumer may share
PATCH_SPAN = 4 * aq_tlm.HostScript.WRITE_COST

# Chances of the trace averaging draws, from a stream of their own. Every lane flags some of
# its measures, and the unit takes those of the selected qubit alone
TRACE_CASE_CHANCE = 0.65
TRACE_CAPTURE_CHANCE = 0.5
TRACE_BIN_CHANCE = 0.4
TRACE_RUNS = (1, 4)
TRACE_OTHER_QUBIT_CHANCE = 0.2
TRACE_TWO_BINS_CHANCE = 0.5
TRACE_SMALL_N_CHANCE = 0.7
TRACE_BAD_SETTINGS_CHANCE = 0.15
TRACE_DISARM_CHANCE = 0.8
TRACE_PROBES = (0, 3)
TRACE_STOPPED_CHANCE = 0.6
TRACE_OVERRANGE_CHANCE = 0.3
TRACE_SKIPS = (("reset", 0.25), ("state", 0.15), ("none", 0.3), ("any", 0.3))
TRACE_SKIP_RESET = aq_trace.RESET_SETTINGS.skip
TRACE_STATE_CAUSE = 1 << aq_trace.CAUSE_BITS.index("state")
TRACE_TAP = PKG["TRACE_TAP_LATENCY"]
TRACE_ADD_DEPTH = PKG["TRACE_ADD_DEPTH"]
TRACE_MAX_WINDOWS = PKG["TRACE_MAX_WINDOWS"]

# Cycles between the timed accesses of one cluster, since a timed line takes 8 cycles of the
# script, and the cycles kept free around a cluster. The spans of the other accesses hold
# their own guard already
TRACE_ACCESS_GAP = 10
TRACE_GUARD = 12

# Points of the qubit with mixed outcomes: three pairwise boundaries through the origin cut the
# plane into six sectors of 60 degrees, read as excited, ambiguous, ground, leakage, ambiguous and
# excited in turn. Ground, leakage and ambiguous sit in the middle of their sectors, 30 degrees
# from a boundary, so they are sent at 212 to keep the margin of a point at 150 that is 45 degrees
# from its boundaries
MIXED_ANGLES = (0.0, 210.0, 60.0, 120.0)
MIXED_AMPLITUDES = (212.0, 150.0, 212.0, 212.0)


class Qubit:
    """Fixed settings of one qubit for the whole case."""

    def __init__(self, rng, index, ff):
        self.index = index
        self.herald = rng.random() < 0.4
        self.retry_limit = rng.randint(0, 3)
        self.pulse_slot = rng.randint(0, 12)
        self.settle = rng.randint(0, 8)
        self.herald_length = rng.choice((8, 12, 16, 24))
        # Results stay below about 20,000, since I and Q near full scale meet the LO's own error,
        # which the accuracy cases cover
        self.shift = rng.randint(18, 20)
        self.group = index
        self.lru_pulse = None
        if rng.random() < 0.5:
            self.lru_pulse = rng.choice([p for p in range(256) if p not in (0x80 + index, 0x40 + index)])
        # The lru pulse of a reset plays in the pulse slot, so a heralded qubit without a slot
        # never asks for one
        self.lru_fits = not self.herald or self.pulse_slot > 0
        # The ff pulses differ from the engine's, so the port tells a lookup's trigger apart
        engine = {0x80 + index, 0x40 + index, 0xC0 + index, self.lru_pulse}
        self.ff_pulses = ff.sample([p for p in range(256) if p not in engine], 3)
        self.identity_pulse = 0x40 + index
        self.delay = None
        self.readout_pulse = None
        self.shelving = None

    @property
    def lead(self):
        """Shelve lead of the qubit, 0 without shelving settings."""
        return self.shelving["shelve_lead"] if self.shelving else 0

    def round_length(self, shelved=False):
        return FEEDBACK_LATENCY + max(1, self.pulse_slot + self.settle) + self.herald_length \
            + (self.lead if shelved else 0)

    def reset_span(self, length, shelved=False):
        """Longest time from a reset measure's act cycle to its member's arrival."""
        return self.last_window(length, shelved) + RESULT_LATENCY + ENGINE_LATENCY

    def last_window(self, length, shelved=False):
        """Longest time from a reset measure's act cycle to the last word of its last window.
        A shelved window opens the lead later, and so does every herald window."""
        last = MEAS_LEAD - 1 + length + (self.lead if shelved else 0)
        if self.herald:
            last += (self.retry_limit + 1) * self.round_length(shelved)
        return last

    def settings(self):
        fields = {"group": self.group, "shift": self.shift}
        if self.lru_pulse is not None:
            fields["lru_pulse"] = self.lru_pulse
        fields["ff_pulses"] = self.ff_pulses
        if self.herald:
            fields.update(herald=True, retry_limit=self.retry_limit, pulse_slot=self.pulse_slot,
                          settle=self.settle, herald_length=self.herald_length)
        if self.delay is not None:
            fields.update(depletion_pulse=self.readout_pulse, depletion_delay=self.delay)
        if self.shelving:
            fields.update(self.shelving)
        return fields


class LaneWriter:
    """Program of one lane, written one shot and one segment at a time.

    Timestamps count from the lane's T0, which the shot strobe, every barrier release and every
    jump back in a COUNT loop move. `earliest` is the first timestamp at which the next
    instruction can act on time, and `shift` collects the moves of T0 by loops within the
    current segment, so that `start + shift + ts` estimates an act cycle after the strobe."""

    def __init__(self, rng, qubit, ff, tables, dp, sh):
        self.rng = rng
        self.ff = ff
        self.dp = dp
        self.sh = sh
        self.tables = tables
        self.qubit = qubit
        self.words = []
        self.shot_measures = 0
        self.shot_advance = {}
        self.round = None
        self.lead = None
        self.planned = False
        self.depleted = None
        self.history = []

    # Shots and segments

    def begin_shot(self):
        self.shot_measures = 0
        self.shot_advance = {}
        self.anchored = True
        self.anchors = []
        self.plays = []
        self.shelve_ports = []
        self.lru_ports = []
        self.lookups = []
        self.deplete_spans = []
        self.quiet_low = []
        self.busy_until = 0
        self.windows_until = 0
        self.stop_from = 0
        self.begin_segment(0, STROBE_GAP)

    def begin_segment(self, start, gap, slack=0):
        """`slack` is how much earlier than `start` the segment may really begin, when a
        release comes before the latest arrival of its group."""
        self.start = start
        self.slack = slack
        self.shift = 0
        self.earliest = gap
        self.measure_free = 0
        self.slots = []

    def now(self, ts):
        return self.start + self.shift + ts

    def window_ends(self, act, length):
        self.windows_until = max(self.windows_until, self.now(act) + MEAS_LEAD - 1 + length)

    def emit(self, ts, *entry):
        self.words.append([ts, *entry])

    def stamp(self, slack=6):
        return self.earliest + self.rng.randint(0, slack)

    def ff_stamp(self, slack=6):
        return self.earliest + self.ff.randint(0, slack)

    def advance_bases(self, sources, count):
        for source in sources:
            self.shot_advance[source] = min(255, self.shot_advance.get(source, 0) + count)

    def deplete(self, reset=False):
        """Whether a measure of a qubit with depletion settings asks for its triggers."""
        if self.qubit.delay is None:
            return False
        return self.dp.random() < (DEPLETE_RESET_CHANCE if reset else DEPLETE_PLAIN_CHANCE)

    def shelve(self, reset=False):
        """Whether a measure of a qubit with shelving settings has the SHELVE flag."""
        if self.qubit.shelving is None:
            return False
        return self.sh.random() < (SHELVE_RESET_CHANCE if reset else SHELVE_PLAIN_CHANCE)

    def depletion_trigger(self, ts, last):
        """The trigger of a window whose last word comes `last` cycles after `ts` acts. The lane
        drains until its fault report, and while the lane is on the strobe's time the window's
        end and the port cycle are kept."""
        end = self.now(ts) + last
        port = end + self.qubit.delay
        self.busy_until = max(self.busy_until, port + 3)
        if self.anchored:
            self.deplete_spans.append((end, port))

    def emit_measure(self, ts, length, reset=False, lru=False, deplete=False, shelve=False):
        # The shelve flag goes before lru, which the leaky-qubit draw looks for last
        flags = ["reset" if reset else "plain"] if reset or lru or deplete or shelve else []
        flags += ["shelve"] * bool(shelve) + ["lru"] * bool(lru) + ["deplete"] * bool(deplete)
        self.emit(ts, "measure", length, *flags)
        if shelve:
            # The shelve is a lane trigger of the act cycle, kept apart from the plays so that
            # its ready draws come from the shelving stream
            if self.anchored:
                self.shelve_ports.append(self.now(ts) + PLAY_LATENCY)
            self.busy_until = max(self.busy_until, self.now(ts) + PLAY_LATENCY + 1)

    def lane_trigger(self, ts):
        if self.anchored:
            self.plays.append(self.now(ts) + PLAY_LATENCY)
        self.busy_until = max(self.busy_until, self.now(ts) + PLAY_LATENCY + 1)

    # Instructions

    def play(self, late=False):
        # Now and then the play lands in a pending LRU slot, where the engine's trigger wins
        reachable = [slot - PLAY_LATENCY for slot in self.slots if slot - PLAY_LATENCY >= self.earliest]
        if late and self.earliest > 0:
            ts = max(0, self.earliest - self.rng.randint(1, 4))
            act = self.earliest
        elif reachable and self.rng.random() < LRU_SLOT_PLAY_CHANCE:
            ts = self.rng.choice(reachable)
            act = ts
        else:
            ts = self.stamp()
            act = ts
        pulse = self.rng.randint(0, 255)
        if self.rng.random() < 0.2:
            self.emit(ts, "play", pulse, "phase")
        else:
            self.emit(ts, "play", pulse)
        self.earliest = act + 1
        if self.anchored and not late:
            self.plays.append(self.now(ts) + PLAY_LATENCY)
        self.busy_until = max(self.busy_until, self.now(act) + PLAY_LATENCY + 1)

    def measure_length(self):
        return self.rng.choice((8, 12, 16, 20, 24, 32, 48, 64))

    def measure(self, early=False, length=None, ts=None, lru=None, shelve=None):
        """Plain measure, or with `early` one that acts before the previous window is done, so
        its request waits for meas_ready and the shot is late. A given `ts` must be on time.
        Returns the timestamp and the window's length, which for a shelved measure includes the
        lead, so callers place what follows the window as for a longer one."""
        length = length or self.measure_length()
        if ts is not None:
            start = ts
        elif early and self.measure_free > self.earliest:
            ts = self.rng.randint(self.earliest, self.measure_free - 1)
            start = self.measure_free
        else:
            ts = max(self.stamp(), self.measure_free)
            start = ts
        if lru is None:
            lru = self.rng.random() < LRU_PLAIN_CHANCE
        deplete = self.deplete()
        if shelve is None:
            shelve = self.shelve()
        self.emit_measure(ts, length, lru=lru, deplete=deplete, shelve=shelve)
        if shelve:
            length += self.qubit.lead
        if deplete:
            self.depletion_trigger(start, MEAS_LEAD - 1 + length)
            self.depleted = (start, length)
        self.window_ends(start, length)
        if self.anchored and start == ts:
            self.anchors.append((self.qubit.index, self.shot_measures, ts, length))
        # The slot of a measure that waits for meas_ready is not known here
        if lru and start == ts:
            self.slots.append(ts + length + LRU_SLOT_DELAY)
            if self.anchored:
                self.lru_ports.append(self.now(ts) + length + LRU_SLOT_DELAY)
        self.shot_measures += 1
        self.earliest = ts + 1
        self.measure_free = max(self.measure_free, start + length + 4)
        self.busy_until = max(self.busy_until, self.now(start) + length + RESULT_ARRIVAL + 8)
        return ts, length

    def back_to_back(self):
        """An LRU measure with another one whose window starts right after it, up to 3 cycles
        later, so both slots or the slot and the plain record are pending together. Windows
        here stay at 8 words or more, because other lanes of the feedline may measure at the
        same time. Those of 4 and 5 words come at the end of a shot (short_pair)."""
        if self.shot_measures + 2 > MAX_MEASURES:
            return
        first_length = self.measure_length()
        ts = max(self.stamp(), self.measure_free)
        _, first_span = self.measure(length=first_length, ts=ts, lru=True)
        gap = self.rng.randint(0, 3)
        self.measure(ts=ts + first_span + gap, lru=self.rng.random() < 0.25)

    def quiet_start(self, quiet):
        """First timestamp at which a window of the lane opens QUIET_GUARD after the cycle
        `quiet`, even when the segment began as early as its slack allows."""
        return quiet + QUIET_GUARD + self.slack + 1 - MEAS_LEAD - self.start - self.shift

    def depletion_burst(self, count, quiet):
        """Back-to-back windows of MIN_WINDOW words with the flag. At the longest delay, 64 of
        them keep DEPLETION_PENDING triggers pending at once. The burst comes last in its shot,
        where no later draw of the lane depends on the measure count, and after `quiet`."""
        start = max(self.earliest + self.dp.randint(0, 6), self.measure_free, self.quiet_start(quiet))
        for number in range(count):
            ts = start + number * MIN_WINDOW
            self.emit_measure(ts, MIN_WINDOW, deplete=True)
            self.depletion_trigger(ts, MEAS_LEAD - 1 + MIN_WINDOW)
        self.window_ends(ts, MIN_WINDOW)
        self.shot_measures += count
        self.earliest = ts + 1
        self.measure_free = ts + MIN_WINDOW + 4
        self.busy_until = max(self.busy_until, self.now(ts) + MIN_WINDOW + RESULT_ARRIVAL + 8)

    def depletion_before_halt(self):
        """A measure with the flag right before an illegal word, so that the group halts after
        the window's last word and before its trigger."""
        length = self.dp.choice(MEASURE_LENGTHS[:3])
        ts = max(self.earliest, self.measure_free)
        self.emit_measure(ts, length, deplete=True)
        self.depletion_trigger(ts, MEAS_LEAD - 1 + length)
        self.window_ends(ts, length)
        self.shot_measures += 1
        self.measure_free = ts + length + 4
        self.earliest = ts + MEAS_LEAD + length
        self.busy_until = max(self.busy_until, self.now(ts) + length + RESULT_ARRIVAL + 8)

    def branch(self, sources):
        """Branch on a measure of another lane, on time, one cycle early, or well after."""
        if not self.anchored or not sources:
            return False
        source, index, measure_ts, length = self.rng.choice(sources)
        arrival = measure_ts + length + RESULT_ARRIVAL
        choice = self.rng.random()
        if choice < 0.2:
            ts = arrival - 1
        elif choice < 0.45:
            ts = arrival
        else:
            ts = arrival + self.rng.randint(1, 60)
        if ts < self.earliest:
            return False
        # Now and then the base of the source moves first, often to 255 or beyond, where every
        # branch on the source misses
        base = self.shot_advance.get(source, 0)
        if ts > self.earliest and self.rng.random() < 0.15:
            count = self.rng.choice((1, 2, self.rng.randint(200, 255)))
            self.emit(self.earliest, "advance", source, count)
            base = min(255, base + count)
            self.shot_advance[source] = base
        field = index - base
        if not 0 <= field <= 15:
            field = self.rng.randint(0, 15)
        states = self.rng.randint(1, 15)
        skipped = self.rng.randint(1, 2)
        target = len(self.words) + 1 + skipped
        self.emit(ts, "branch", source, field, states, target)
        # Plays that a taken branch skips, then the target on time either way
        self.earliest = ts + BRANCH_FALL_GAP
        for _ in range(skipped):
            ts_skip = self.stamp(3)
            self.emit(ts_skip, "play", self.rng.randint(0, 255))
            self.earliest = ts_skip + 1
        self.earliest = max(self.earliest, ts + REFETCH_GAP)
        self.busy_until = max(self.busy_until, self.now(self.earliest) + PLAY_LATENCY + 2)
        self.play()
        return True

    def loop(self):
        """COUNT loop of plays and at most one measure, run 1 to 5 times."""
        if self.shot_measures + 5 > MAX_MEASURES:
            return
        if self.planned:
            self.planned_lookup()
        iterations = self.rng.randint(1, 5)
        counter = self.rng.randint(0, 3)
        target = len(self.words)
        self.anchored = False
        self.depleted = None
        measures = 0
        length = 0
        for _ in range(self.rng.randint(1, 3)):
            if measures == 0 and self.rng.random() < 0.4:
                body, length = self.measure()
                measures += 1
                self.shot_measures -= 1
            else:
                self.play()
        # A lookup and the table form of ADVANCE end the body now and then
        advanced = None
        if self.ff.random() < FF_LOOP_ADVANCE_CHANCE:
            table = self.ff.randrange(FF_TABLES)
            self.feedforward(self.ff_stamp(3), table, self.ff.randint(0, 3))
            count = self.ff.choice((1, 1, 2, self.ff.randint(0, 255)))
            ts = self.ff_stamp(3)
            self.emit(ts, "advance_table", table, count)
            self.earliest = ts + 1
            advanced = (self.tables[table]["mask"], count)
        # T0 moves so that the target acts REFETCH_GAP after the COUNT, so a measure in the
        # body repeats once a period and must leave its window time
        first = self.words[target][0]
        ts = self.stamp(4)
        if measures:
            ts = max(ts, first + length + 4 - REFETCH_GAP)
        self.emit(ts, "count", counter, iterations, target)
        period = ts - first + REFETCH_GAP
        self.shot_measures += measures * iterations
        if advanced:
            self.advance_bases(advanced[0], advanced[1] * iterations)
        self.shift += (iterations - 1) * period
        if measures:
            self.window_ends(body, length)
        self.earliest = ts + 1
        self.slots = []
        self.last_pass_depletion()

    def last_pass_depletion(self):
        """A measure with the flag in a loop body drains the lane from its last pass on."""
        if self.depleted:
            start, length = self.depleted
            self.depletion_trigger(start, MEAS_LEAD - 1 + length)
        self.depleted = None

    def own_loop(self):
        """Measure, branch on that very measure, advance the base and count back, so every pass
        branches on its own result."""
        if self.shot_measures + 5 > MAX_MEASURES:
            return
        if self.planned:
            self.planned_lookup()
        iterations = self.rng.randint(2, 5)
        counter = self.rng.randint(0, 3)
        qubit = self.qubit.index
        field = self.shot_measures - self.shot_advance.get(qubit, 0)
        if self.rng.random() < 0.5 and field > 0:
            ts = self.stamp()
            self.emit(ts, "advance", qubit, field)
            self.shot_advance[qubit] = self.shot_advance.get(qubit, 0) + field
            self.earliest = ts + 1
            field = 0
        if not 0 <= field <= 15:
            return
        self.anchored = False
        self.depleted = None
        target = len(self.words)
        first, length = self.measure()
        self.shot_measures -= 1
        branch_ts = first + length + RESULT_ARRIVAL + self.rng.choice((0, 0, 1, 4, -1))
        branch_ts = max(branch_ts, self.earliest)
        states = self.rng.randint(1, 15)
        skip_target = len(self.words) + 2
        self.emit(branch_ts, "branch", qubit, field, states, skip_target)
        self.earliest = branch_ts + BRANCH_FALL_GAP
        self.play()
        self.earliest = max(self.earliest, branch_ts + REFETCH_GAP)
        ts = self.stamp(3)
        self.emit(ts, "advance", qubit, 1)
        self.earliest = ts + 1
        ts = self.stamp(3)
        self.emit(ts, "count", counter, iterations, target)
        period = ts - first + REFETCH_GAP
        self.shot_measures += iterations
        self.shot_advance[qubit] = min(255, self.shot_advance.get(qubit, 0) + iterations)
        self.shift += (iterations - 1) * period
        self.window_ends(first, length)
        self.earliest = ts + 1
        self.busy_until = max(self.busy_until, self.now(ts) + PLAY_LATENCY + 2)
        self.slots = []
        self.last_pass_depletion()

    def lead_measure(self):
        """The lane's measure of a planned round, at its planned timestamp. It holds the lane's
        next window back so that no newer result replaces it before the round's lookups."""
        ts, length = self.lead
        self.lead = None
        if not self.anchored:
            return
        self.measure(length=length, ts=max(ts, self.earliest, self.measure_free),
                     lru=self.ff.random() < 0.2, shelve=False)
        hold = self.round["deadline"] + FF_HIT_SPAN - min(MEASURE_LENGTHS) - RESULT_ARRIVAL
        self.measure_free = max(self.measure_free, hold)
        self.stop_from = self.round["deadline"] + FF_HIT_SPAN

    def planned_lookup(self):
        """FEEDFORWARD on the table of the shot's round, at the round's deadline or after it,
        where every lead result is in, or a little before it, where one is still missing, unless
        the lane is past that time or no longer on the strobe's time. It comes before the lane
        leaves the strobe's time in a loop or at a barrier."""
        ff = self.ff
        plan = self.round
        self.planned = False
        deadline = plan["deadline"]
        if ff.random() < FF_HIT_CHANCE:
            ts = deadline + ff.choice((0, 0, 1, ff.randint(2, FF_HIT_SPAN - 1)))
        else:
            ts = deadline - ff.choice((1, 1, 2, ff.randint(3, 12)))
        if ts < self.earliest <= deadline + FF_HIT_SPAN // 2:
            ts = self.earliest
        if not self.anchored or ts < self.earliest:
            return
        bases = {self.shot_advance.get(q, 0) for q in plan["sources"]}
        index = 0 if bases <= {0} else ff.randint(0, 15)
        self.feedforward(ts, plan["table"], index)

    def lookup(self):
        """FEEDFORWARD on a table and index drawn freely."""
        ff = self.ff
        table = ff.randrange(FF_TABLES)
        index = ff.choice((0, 0, 1, 2, ff.randint(0, 15)))
        if self.earliest > 0 and ff.random() < FF_LATE_CHANCE:
            # Late: it acts as soon as it can and marks the shot late
            act = self.earliest
            self.emit(max(0, act - ff.randint(1, 4)), "feedforward", table, index)
            self.earliest = act + 1
            self.busy_until = max(self.busy_until, self.now(act) + PLAY_LATENCY + 1)
            return
        self.feedforward(self.ff_stamp(), table, index)

    def feedforward(self, ts, table, index):
        """FEEDFORWARD acting on time in ts, now and then with a PLAY in one of the next cycles,
        most often the very next one."""
        self.emit(ts, "feedforward", table, index)
        self.earliest = ts + 1
        self.lane_trigger(ts)
        if self.anchored:
            self.lookups.append((self.now(ts), table))
        if self.ff.random() < FF_PLAY_AFTER_CHANCE:
            ts += self.ff.choice((1, 1, 1, self.ff.randint(2, PLAY_LATENCY + 2)))
            self.emit(ts, "play", self.ff.randint(0, 255))
            self.earliest = ts + 1
            self.lane_trigger(ts)

    def table_loop(self):
        """Measure, look up a table that has the lane's own qubit among its sources and advance
        the table's bases, in a COUNT loop, so that every pass looks up its own measure. With the
        qubit as the table's only source, a pass that looks up at the deadline or after it hits."""
        ff = self.ff
        qubit = self.qubit.index
        own = [t for t, table in enumerate(self.tables) if qubit in table["mask"]]
        if not own or self.shot_measures + 5 > MAX_MEASURES:
            return
        if self.planned:
            self.planned_lookup()
        single = [t for t in own if len(self.tables[t]["mask"]) == 1]
        table = ff.choice(single or own)
        mask = self.tables[table]["mask"]
        field = self.shot_measures - self.shot_advance.get(qubit, 0)
        if not 0 <= field <= 255:
            return
        if field > 15 or field > 0 and ff.random() < 0.5:
            ts = self.ff_stamp()
            if single and ff.random() < 0.5:
                self.emit(ts, "advance_table", table, field)
                self.advance_bases(mask, field)
            else:
                self.emit(ts, "advance", qubit, field)
                self.advance_bases([qubit], field)
            self.earliest = ts + 1
            field = self.shot_measures - self.shot_advance.get(qubit, 0)
            if not 0 <= field <= 15:
                return
        iterations = ff.randint(2, 5)
        counter = ff.randint(0, 3)
        self.anchored = False
        target = len(self.words)
        length = ff.choice(MEASURE_LENGTHS)
        first = max(self.ff_stamp(), self.measure_free)
        lru = ff.random() < 0.2
        deplete = self.deplete()
        self.emit_measure(first, length, lru=lru, deplete=deplete)
        self.depleted = (first, length) if deplete else None
        self.earliest = first + 1
        self.measure_free = max(self.measure_free, first + length + 4)
        lookup = max(first + length + RESULT_ARRIVAL + ff.choice((0, 0, 0, 1, 3, -1)), self.earliest)
        self.feedforward(lookup, table, field)
        ts = self.ff_stamp(3)
        self.emit(ts, "advance_table", table, 1)
        self.earliest = ts + 1
        ts = self.ff_stamp(3)
        self.emit(ts, "count", counter, iterations, target)
        period = ts - first + REFETCH_GAP
        self.shot_measures += iterations
        self.advance_bases(mask, iterations)
        self.shift += (iterations - 1) * period
        self.window_ends(first, length)
        self.earliest = ts + 1
        self.busy_until = max(self.busy_until, self.now(ts) + PLAY_LATENCY + 2)
        self.slots = []
        self.last_pass_depletion()

    def block(self, sources):
        """A few random instructions within one segment, led by the lane's measure of a planned
        feedforward round, and with lookups and table loops between them."""
        if self.lead:
            self.lead_measure()
        for _ in range(self.rng.randint(1, 5)):
            if self.planned and self.earliest >= self.round["deadline"] - 20:
                self.planned_lookup()
            elif self.ff.random() < FF_LOOKUP_CHANCE:
                self.lookup()
            elif self.ff.random() < FF_TABLE_LOOP_CHANCE:
                self.table_loop()
            if self.rng.random() < BACK_TO_BACK_CHANCE:
                self.back_to_back()
                continue
            pick = self.rng.random()
            if pick < 0.35:
                self.play(late=self.rng.random() < 0.08)
            elif pick < 0.6:
                if self.shot_measures < MAX_MEASURES:
                    self.measure(early=self.rng.random() < 0.08)
            elif pick < 0.75:
                self.branch(sources)
            elif pick < 0.87:
                self.loop()
            else:
                self.own_loop()
        if self.planned:
            self.planned_lookup()

    def sync(self, reset):
        """Barrier or conditional reset measure. Returns the cycle after the strobe from which the
        member has arrived, at the latest, and keeps the earliest one in `arrival_from`."""
        if self.planned:
            self.planned_lookup()
        if reset and self.shot_measures < MAX_MEASURES:
            anchored = self.anchored
            self.anchored = False
            length = self.measure_length()
            ts = max(self.stamp(), self.measure_free)
            lru = self.qubit.lru_fits and self.rng.random() < LRU_RESET_CHANCE
            deplete = self.deplete(reset=True)
            shelve = self.shelve(reset=True)
            self.anchored = anchored
            self.emit_measure(ts, length, reset=True, lru=lru, deplete=deplete, shelve=shelve)
            self.anchored = False
            first = length + (self.qubit.lead if shelve else 0)
            # The first round's trigger, lru on a leakage result
            if lru and anchored:
                self.lru_ports.append(self.now(ts) + first + LRU_SLOT_DELAY)
            # The first window's trigger on the strobe's time, and the last herald's for the drain
            if deplete:
                self.anchored = anchored
                self.depletion_trigger(ts, MEAS_LEAD - 1 + first)
                self.anchored = False
                self.depletion_trigger(ts, self.qubit.last_window(length, shelve))
            self.shot_measures += 1
            self.windows_until = max(self.windows_until,
                                     self.now(ts) + self.qubit.last_window(length, shelve))
            arrival = self.now(ts) + self.qubit.reset_span(length, shelve)
            # A first result that needs no round arrives right after its window
            self.arrival_from = self.now(ts) - self.slack + MEAS_LEAD - 1 + first \
                + RESULT_LATENCY + ENGINE_LATENCY
            self.busy_until = max(self.busy_until, arrival + 8)
            return arrival
        # The barrier waits for the last window so the next segment measures freely
        self.anchored = False
        ts = max(self.stamp(), self.measure_free)
        self.emit(ts, "barrier")
        self.arrival_from = self.now(ts) + 1 - self.slack
        return self.now(ts) + 1

    def short_pair(self, draw, quiet):
        """LRU measures, each followed by a plain window of 4 or 5 words that starts up to 3
        cycles after it, after `quiet`. A plain window that ends at most 5 cycles after the LRU
        window has its record deferred behind the LRU record. Now and then the second window
        has the flag as well, or two more LRU windows come first, so more slots are pending."""
        ts = max(self.earliest + draw.randint(0, 6), self.measure_free, self.quiet_start(quiet))
        lru_count = 1 + (2 if draw.random() < SHORT_MORE_SLOTS_CHANCE else 0)
        for _ in range(lru_count):
            length = draw.choice(SHORT_LRU_LENGTHS)
            self.quiet_measure(draw, ts, length, lru=True)
            ts += length + draw.choice(SHORT_GAPS)
        self.quiet_measure(draw, ts, draw.choice(SHORT_LENGTHS),
                           lru=draw.random() < SHORT_SECOND_LRU_CHANCE)

    def quiet_measure(self, draw, ts, length, lru):
        self.emit_measure(ts, length, lru=lru)
        self.window_ends(ts, length)
        if lru and self.anchored and draw.random() < LRU_READY_LOW_CHANCE:
            self.quiet_low.append(self.now(ts) + length + LRU_SLOT_DELAY)
        self.shot_measures += 1
        self.earliest = ts + 1
        self.measure_free = ts + length + 4
        self.busy_until = max(self.busy_until, self.now(ts) + length + RESULT_ARRIVAL + 8)

    def end_shot(self, stop, pause=None):
        """WAIT or STOP `pause` cycles after the lane's earliest timestamp, drawn here unless a
        lane that ends its shot later has drawn it already."""
        # A lane that stops clears its entry, so a source of the round stops after the round
        ts = self.stamp(10) if pause is None else self.earliest + pause
        if stop:
            ts = max(ts, self.stop_from - self.start - self.shift)
        self.emit(ts, "stop" if stop else "wait")
        end = max(self.now(ts), self.busy_until) + 8
        return end


def emit_illegal(rng, lane, kind):
    """One illegal word of the given kind at the lane's next timestamp. A run-off is a COUNT that
    jumps to the last two words of the RAM, which play and fall off the end.

    Now and then the lane looks up a table a few cycles before the word, so the halt meets its
    lookup in flight, or at least one of them in a planned round, where it would hit. Returns the
    word's timestamp and PC."""
    ts = lane.stamp(8)
    ff = lane.ff
    if kind != "runoff" and ff.random() < FF_HALT_CHANCE:
        # The group halts two cycles after the illegal word acts, so a gap of up to PLAY_LATENCY - 2
        # cancels the lookup and a longer one halts just after its port cycle
        gap = ff.randint(1, PLAY_LATENCY - 1)
        if lane.round and ff.random() < 0.5:
            lookup = max(lane.earliest, lane.round["deadline"] + ff.randint(0, 3))
            table = lane.round["table"]
        else:
            lookup = max(lane.earliest, ts - gap)
            table = ff.randrange(FF_TABLES)
        lane.emit(lookup, "feedforward", table, 0)
        ts = lookup + gap
    return ts, illegal_word(rng, ff, lane, kind, ts)


def illegal_word(rng, ff, lane, kind, ts):
    """The illegal word itself, acting in `ts`. Returns its PC."""
    pc = len(lane.words)
    if kind == "opcode":
        # Every sub-opcode of EXT but FEEDFORWARD's halts
        if rng.random() < 0.5:
            lane.emit(ts, "raw", 7, rng.randint(1, 7) << EXT_SUBOP_LSB)
        else:
            lane.emit(ts, "raw", 7, (rng.randint(1, 7) << EXT_SUBOP_LSB) | rng.getrandbits(EXT_SUBOP_LSB))
    elif kind == "reserved":
        opcode = rng.choice((0, 1, 2, 4, 5, 6))
        if opcode == 4:
            operands = (rng.randrange(DEPTH) << 12) | rng.randint(0, 3)
        else:
            operands = 1 << reserved_bit(rng, opcode)
            if opcode == 1:
                operands |= rng.randint(0, 511)
            elif opcode == 2:
                operands |= rng.randint(4, 1024) | (rng.randint(0, 1) << 11) \
                    | (rng.randint(0, 1) << MEASURE_LRU_BIT)
            elif opcode == 6:
                operands |= rng.randint(0, 4095)
        # The reserved bits of a FEEDFORWARD or of the table form of ADVANCE, in place of the
        # drawn word
        form = ff.random()
        if form < 0.15:
            opcode = 7
            operands = (EXT_FEEDFORWARD << EXT_SUBOP_LSB) | (1 << ff.choice(FEEDFORWARD_RESERVED)) \
                | ff.randint(0, FF_TABLES - 1) | (ff.randint(0, 15) << 4)
        elif form < 0.3:
            opcode = 6
            operands = (1 << ADVANCE_TABLE_BIT) | (1 << ff.choice(ADVANCE_TABLE_RESERVED)) \
                | ff.randint(0, FF_TABLES - 1) | (ff.randint(0, 255) << 4)
        lane.emit(ts, "raw", opcode, operands)
    elif kind == "window":
        length = rng.choice((rng.randint(0, 3), rng.randint(1025, 2047)))
        operands = length | (rng.randint(0, 1) << 11) | (rng.randint(0, 1) << MEASURE_LRU_BIT)
        # Now and then a reserved bit as well, which the lane checks first
        if rng.random() < 0.2:
            operands |= 1 << reserved_bit(rng, 2)
        lane.emit(ts, "raw", 2, operands)
    else:
        lane.emit(ts, "count", 0, 2, DEPTH - 2)
        lane.tail = {DEPTH - 2: [max(0, ts - rng.randint(0, 4)), "play", rng.randint(0, 255)],
                     DEPTH - 1: [ts + rng.randint(1, 3), "play", rng.randint(0, 255)]}
    lane.earliest = ts + 1
    return pc


def reserved_bit(rng, opcode):
    """A reserved bit of the opcode. MEASURE still draws from bits 13 to 20, as it did before
    the flags took bits 13 to 16, and moves a flag bit up by four, so that every seed keeps its
    later draws and halts on bits 17 to 20."""
    if opcode != 2:
        return rng.choice(RESERVED_BITS[opcode])
    bit = rng.choice(range(13, 21))
    return bit + 4 if bit <= MEASURE_BIN_BIT else bit


def partition_groups(rng, count):
    """Random groups of two to four qubits, the rest alone."""
    groups = [q for q in range(count)]
    order = list(range(count))
    rng.shuffle(order)
    position = 0
    while position < count - 1 and rng.random() < 0.7:
        size = rng.randint(2, min(4, count - position))
        members = order[position:position + size]
        for q in members:
            groups[q] = min(members)
        position += size
    return groups


def draw_second_halt(sd, illegal, groups, shot_count):
    """Now and then a second halt in the group of the illegal word: another member's own illegal
    word, its gap to the first word, and the restart command's pulse against the first halt. A
    case without an illegal word in a group of several qubits gets one here, and a run-off gives
    way to another kind, since it halts well after its word acts. Returns the illegal draw and
    the second one, or None."""
    shared = sorted(g for g, members in groups.items() if len(members) > 1)
    if shot_count < 3 or not shared or sd.random() >= SECOND_HALT_CHANCE:
        return illegal, None
    if illegal is None or illegal["group"] not in shared:
        group = sd.choice(shared)
        illegal = {"shot": sd.randrange(shot_count - 2), "group": group,
                   "qubit": sd.choice(groups[group]), "kind": "runoff"}
    if illegal["kind"] == "runoff":
        illegal["kind"] = sd.choice(SECOND_HALT_KINDS)
    others = [q for q in groups[illegal["group"]] if q != illegal["qubit"]]
    second = {"qubit": sd.choice(others), "kind": sd.choice(SECOND_HALT_KINDS),
              "gap": sd.choice(SECOND_HALT_GAPS), "offset": sd.choice(SECOND_HALT_OFFSETS)}
    return illegal, second


def status_reads(group, count):
    """Timed reads of a group's GROUP_STATUS and of GROUP_HALTED, which the model answers."""
    return [["rd@", "GROUP_STATUS", group, 0, "auto", GROUP_STATUS_FIELDS, 0],
            ["rd@", "REG_GROUP_HALTED", 0, 0, "auto", (1 << count) - 1, 0]]


def depletion_delay(dp):
    kind = dp.choices([name for name, _ in DEPLETION_DELAYS], [weight for _, weight in DEPLETION_DELAYS])[0]
    if kind == "zero":
        return 0
    if kind == "one":
        return 1
    if kind == "small":
        return dp.randint(*DEPLETION_SMALL)
    if kind == "longest":
        return DEPLETION_DELAY_MAX
    return dp.randint(0, DEPLETION_DELAY_MAX)


def draw_depletion(dp, qubits, shot_count):
    """Depletion delays and pulses of some qubits, and now and then a burst of short windows
    at a long delay. Returns the burst's shot, qubit and window count, or None."""
    if dp.random() >= DEPLETION_CASE_CHANCE:
        return None
    for qubit in qubits:
        if dp.random() < DEPLETION_QUBIT_CHANCE:
            qubit.delay = depletion_delay(dp)
            qubit.readout_pulse = dp.randint(0, 255)
    if dp.random() >= DEPLETION_BURST_CHANCE:
        return None
    qubit = dp.choice(qubits)
    if qubit.readout_pulse is None:
        qubit.readout_pulse = dp.randint(0, 255)
    if dp.random() < DEPLETION_FULL_BURST_CHANCE:
        qubit.delay = DEPLETION_DELAY_MAX
        count = dp.randint(DEPLETION_PENDING, DEPLETION_PENDING + 6)
    else:
        if qubit.delay is None or qubit.delay < 100:
            qubit.delay = dp.randint(100, DEPLETION_DELAY_MAX)
        count = dp.randint(8, 40)
    return {"shot": dp.randrange(shot_count), "qubit": qubit.index, "count": count}


def draw_shelving(sh, qubits):
    """Shelving settings of some qubits: a lead of 1, a few cycles, the longest or any, pulses
    that no engine trigger or lookup of the channel plays, and the reset map or any other."""
    if sh.random() >= SHELVE_CASE_CHANCE:
        return
    for qubit in qubits:
        if sh.random() >= SHELVE_QUBIT_CHANCE:
            continue
        kind = sh.choices([name for name, _ in SHELVE_LEADS], [weight for _, weight in SHELVE_LEADS])[0]
        lead = {"least": SHELVE_LEAD_MIN, "small": sh.randint(*SHELVE_SMALL),
                "longest": SHELVE_LEAD_MAX, "any": sh.randint(SHELVE_LEAD_MIN, SHELVE_LEAD_MAX)}[kind]
        taken = {0x80 + qubit.index, 0x40 + qubit.index, 0xC0 + qubit.index, qubit.lru_pulse,
                 *qubit.ff_pulses}
        pulse, pi = sh.sample([p for p in range(256) if p not in taken], 2)
        if sh.random() < SHELVE_RESET_MAP_CHANCE:
            mapping = list(RESET_MAP)
        else:
            mapping = [sh.choice(STATES) for _ in STATES]
        qubit.shelving = {"shelve_pulse": pulse, "shelved_pi_pulse": pi, "shelve_lead": lead,
                          "shelve_map": mapping}


def meet_pending(dp, command, spans, members):
    """Now and then moves a restart of a group into a span in which a trigger of a member is
    pending, after its window's last word and well before its port cycle."""
    pending = [(end, port) for q, shot, end, port in spans
               if shot == command[0] and q in members and port - end >= 12]
    if pending and dp.random() < DEPLETION_HALT_CHANCE:
        end, port = dp.choice(pending)
        command[1] = dp.randint(end, port - 8)


def readout_ready(dp, qubits, spans, durations):
    """Readout ready of a case with depletion: high throughout, low at random, or low in chosen
    port cycles of triggers on the strobe's time. A random low is never in a port cycle, so its
    spans of several cycles are what meets a trigger there. Now and then a chosen low sits next to
    its port cycle instead, where it marks nothing."""
    if not any(qubit.delay is not None for qubit in qubits):
        return None
    pattern = dp.choices(("high", "random", "chosen"), (0.4, 0.3, 0.3))[0]
    if pattern == "high":
        return None
    low = []
    if pattern == "random":
        for shot, duration in enumerate(durations):
            for _ in range(dp.randint(0, 3)):
                low.append([dp.choice(qubits).index, shot, dp.randint(10, duration),
                            dp.randint(2, 40)])
        return {"ready_percent": dp.randint(50, 95), "low": low}
    for q, shot, end, port in spans:
        if dp.random() < DEPLETION_READY_LOW_CHANCE:
            low.append([q, shot, port + dp.choice((0, 0, 0, 0, -1, 1))])
    return {"low": low} if low else None


def draw_tables(ff, count):
    """Feedforward tables with masks of 1 to 8 sources from any group, now and then with a
    qubit that the build lacks, random state sets and entries, and a few of them disabled. The
    last table has a single source now and then, for loops that look up their own measure."""
    tables = []
    for number in range(FF_TABLES):
        if number == FF_TABLES - 1 and ff.random() < FF_SINGLE_CHANCE:
            size = 1
        else:
            size = ff.randint(1, min(FF_MAX_SOURCES, count))
        mask = sorted(ff.sample(range(count), size))
        if count < PKG["MAX_QUBITS"] and size < FF_MAX_SOURCES and ff.random() < FF_ABSENT_SOURCE_CHANCE:
            mask.append(ff.randrange(count, PKG["MAX_QUBITS"]))
        states = [] if ff.random() < 0.05 else sorted(ff.sample(range(len(STATES)), ff.randint(1, 3)))
        # The entry RAM is not reset, so set-up writes every syndrome that the mask can form, a
        # few of them 0
        entries = {syndrome: ff.getrandbits(32) if ff.random() < 0.8 else 0
                   for syndrome in range(1 << len(mask))}
        tables.append({"table": number, "mask": mask, "states": [STATES[s] for s in states],
                       "enable": ff.random() >= FF_DISABLED_CHANCE, "entries": entries})
    return tables


def plan_round(ff, tables, count):
    """Lead measures of the sources of one table in a shot, with their windows ending within a
    few cycles of each other, mostly on an enabled table. Returns the plan and each source's
    timestamp and length."""
    enabled = [t for t in range(FF_TABLES) if tables[t]["enable"]]
    table = ff.choice(enabled) if enabled and ff.random() < 0.9 else ff.randrange(FF_TABLES)
    sources = [q for q in tables[table]["mask"] if q < count]
    end = ff.randint(90, 130)
    lead = {}
    for q in sources:
        length = ff.choice(MEASURE_LENGTHS)
        lead[q] = (end - length + ff.randint(0, 3), length)
    deadline = max((ts + length + RESULT_ARRIVAL for ts, length in lead.values()),
                   default=end + RESULT_ARRIVAL)
    return {"table": table, "sources": sources, "deadline": deadline}, lead


def table_sessions(ff, tables, lookups, offsets, durations, skip_first, quiet):
    """Timed register accesses of the tables, each a list of host entries that stand or fall
    together. One session disables a table, is refused a mask of nine or more bits, writes and
    reads back an entry and enables the table again, after accesses that the enabled table
    refuses. Another one meets a lookup of a disabled table around its act cycle, so it is
    refused while the lookup is in flight and taken otherwise. The model gives every response
    and read value. Lookups of lanes whose group halts, restarts or stops in their shot are left
    out, because a cancelled lookup leaves the table's state open. Entries are taken from those
    that set-up wrote, since the RAM starts unknown."""
    sessions = []
    shots = [shot for shot in range(len(offsets)) if shot or not skip_first]
    if shots and ff.random() < FF_SESSION_CHANCE:
        shot = ff.choice(shots)
        table = ff.randrange(FF_TABLES)
        entry = ff.randrange(1 << len(tables[table]["mask"]))
        steps = [("rd", "FF_STATUS", 0, "auto")]
        if tables[table]["enable"]:
            steps.append(ff.choice((("wr", "FF_ENTRY", entry, ff.getrandbits(32)),
                                    ("wr", "FF_STATES", 0, ff.randint(0, 15)),
                                    ("rd", "FF_ENTRY", entry, "auto"))))
            steps.append(("wr", "FF_CTRL", 0, 0))
            steps.append(("rd", "FF_STATUS", 0, "auto"))
        wide = ff.sample(range(PKG["MAX_QUBITS"]), ff.randint(FF_MAX_SOURCES + 1, PKG["MAX_QUBITS"]))
        steps.append(("wr", "FF_MASK", 0, sum(1 << q for q in wide)))
        steps.append(("wr", "FF_ENTRY", entry, ff.getrandbits(32)))
        steps.append(("rd", "FF_ENTRY", entry, "auto"))
        steps.append(("rd", "FF_MASK", 0, "auto"))
        if ff.random() < 0.5:
            steps.append(("wr", "FF_STATES", 0, ff.randint(0, 15)))
        if tables[table]["enable"] or ff.random() < 0.3:
            steps.append(("wr", "FF_CTRL", 0, 1))
        begin = ff.randint(20, max(20, durations[shot] - len(steps) * FF_ACCESS_GAP))
        session = []
        for number, (op, name, element, value) in enumerate(steps):
            offset = begin + number * FF_ACCESS_GAP
            if op == "wr":
                session.append([shot, offset, "wr@", name, table, element, value, "auto"])
            else:
                session.append([shot, offset, "rd@", name, table, element, value, 0xFFFFFFFF, "auto"])
        sessions.append(session)

    idle = [(shot, act, table) for shot, act, table, q in lookups
            if shot in shots and not tables[table]["enable"] and (shot, q) not in quiet]
    if idle and ff.random() < FF_IN_FLIGHT_CHANCE:
        shot, act, table = ff.choice(idle)
        offset = act + ff.randint(-3, PLAY_LATENCY + 1)
        entry = ff.randrange(1 << len(tables[table]["mask"]))
        access = ff.choice((["wr@", "FF_ENTRY", table, entry, ff.getrandbits(32), "auto"],
                            ["rd@", "FF_ENTRY", table, entry, "auto", 0xFFFFFFFF, "auto"],
                            ["wr@", "FF_MASK", table, 0, sum(1 << q for q in tables[table]["mask"]),
                             "auto"],
                            ["rd@", "FF_STATUS", table, 0, "auto", 0xFFFFFFFF, "auto"]))
        sessions.append([[shot, offset, *access]])
    return sessions


class BusPlan:
    """Spans of the register bus, in cycles from the first strobe, that accesses already hold."""

    def __init__(self, offsets):
        self.offsets = offsets
        self.spans = []

    def free(self, start, end):
        return all(end < first or start > last for first, last in self.spans)

    def take(self, start, end):
        self.spans.append((start, end))

    def position(self, cycle):
        """[shot, offset] of a cycle, from the last strobe at or before it."""
        shot = max(n for n, offset in enumerate(self.offsets) if offset <= cycle)
        return [shot, cycle - self.offsets[shot]]


def normalised(case):
    """A copy of the case as the model loads it."""
    loaded = copy.deepcopy(case)
    loaded["feedlines"], loaded["qubits_per_feedline"] = (int(v) for v in case["build"].split("x"))
    return loaded


def measured_lengths(lane):
    lengths = [entry[2] for entry in lane.words if entry[1] == "measure"]
    if lane.qubit.herald:
        lengths.append(lane.qubit.herald_length)
    return lengths


def other_length(tr, used):
    lengths = [n for n in (*MEASURE_LENGTHS, tr.randint(4, 1024)) if n not in used]
    # A qubit may measure every listed length and the drawn one as well
    while not lengths:
        lengths = [n for n in (tr.randint(4, 1024),) if n not in used]
    return tr.choice(lengths)


def draw_tracking(tr, case, lanes, excluded, shot_count):
    """Tracking settings and drifting responses. Returns the qubits whose tracking is written.

    Qubits that read ambiguous by their own boundaries are left alone, because a tracked set
    would decide their results. Margins and tight limits are drawn against the calibrated
    references, so they move a boundary by a small part of the distance between states and
    stop the tracking only after some drift."""
    qubits = case["qubits"]
    eligible = [q for q in qubits if q not in excluded]
    if not eligible or tr.random() >= TRACK_CASE_CHANCE:
        return []
    tracked = [q for q in eligible if tr.random() < TRACK_QUBIT_CHANCE] or [tr.choice(eligible)]

    for q in eligible:
        if q not in tracked and tr.random() >= UNTRACKED_DRIFT_CHANCE:
            continue
        if q in tracked and tr.random() >= TRACK_DRIFT_CHANCE:
            continue
        drift = {name: [round(tr.uniform(-DRIFT_RATE, DRIFT_RATE), 2) for _ in range(2)]
                 for name in ("ground", "excited", "leakage")}
        if shot_count > 2 and tr.random() < 0.3:
            drift["from"] = tr.randint(1, shot_count - 1)
        qubits[q]["drift"] = drift

    for q in tracked:
        used = measured_lengths(lanes[q])
        if used and tr.random() < TRACK_OWN_LENGTH_CHANCE:
            # Mostly the length the qubit measures most often, so that many results move
            length = max(used, key=used.count) if tr.random() < 0.7 else tr.choice(used)
        else:
            length = other_length(tr, used)
        pick = tr.random()
        k = 0 if pick < 0.15 else 15 if pick < 0.27 else tr.randint(1, 6) if pick < 0.8 else tr.randint(7, 14)
        qubits[q]["track"] = {"enable": tr.random() < TRACK_ENABLE_CHANCE, "k": k, "length": length}
        # A small threshold shift leaves c no room, so sets saturate now and then
        if tr.random() < TRACK_SMALL_SHIFT_CHANCE:
            qubits[q]["threshold_shift"] = tr.randint(0, 2)
        else:
            qubits[q]["threshold_shift"] = tr.randint(8, 15)

    setups = aq_tlm.qubit_setups(normalised(case))
    for q in tracked:
        settings = qubits[q]["track"]
        references = setups[q].track.references
        shift = qubits[q]["threshold_shift"]
        radius = max(1.0, sum(math.hypot(*r) for r in references) / len(references))
        if tr.random() < TRACK_MARGIN_CHANCE:
            margins = []
            for u, v in aq_track.PAIRS:
                a, b, _ = aq_track.boundary(references[u], references[v], 0, shift)
                move = tr.uniform(-MARGIN_MOVE, MARGIN_MOVE) * radius
                margin = round(move * math.hypot(a, b) / (1 << shift))
                margins.append(max(aq_track.COEF_MIN, min(aq_track.COEF_MAX, margin)))
            settings["margins"] = margins
        else:
            settings["margins"] = [0, 0, 0]

        def loose():
            return tr.choice((0xFFFFFFFF, tr.randint(int(radius), 0x7FFFFFFF)))

        def tight():
            return int(radius / AMPLITUDE * tr.uniform(0.0, TIGHT_LIMIT))

        if tr.random() < TRACK_TIGHT_CHANCE:
            kind = tr.choice(("i", "q", "both"))
            settings["limit"] = [tight() if kind in ("i", "both") else loose(),
                                 tight() if kind in ("q", "both") else loose()]
        else:
            settings["limit"] = [loose(), loose()]
    return tracked


def draw_tracking_host(tr, case, tracked, lanes, plan, durations, blocked, software):
    """Copies during the run, snapshots and status reads, each in a span of the bus that nothing
    else holds. A copy most often switches tracking, now and then with a new gain or length.

    A loose copy is taken with the next strobe, so it needs a gap to it that holds all its
    writes. An exact APPLY may fall just before a strobe, where the copy and a pending set meet
    at the shot start. Strobes that lanes may hold or lose take no copy."""
    offsets = plan.offsets
    count = len(case["qubits"])
    loaded = normalised(case)
    feedforward = aq_tlm.uses_feedforward(loaded)
    end = offsets[-1] + durations[-1]
    applies = []
    host = []

    candidates = [q for q in tracked if q not in blocked]
    if candidates and tr.random() < TRACK_APPLY_CHANCE:
        enabled = {q: case["qubits"][q]["track"]["enable"] for q in candidates}
        free_from = {q: 0 for q in candidates}
        # Strobes that the lanes take on time, as drawn
        regular = [s for s in range(1, len(offsets))
                   if offsets[s] - offsets[s - 1] >= durations[s - 1]
                   and (s + 1 == len(offsets) or offsets[s + 1] - offsets[s] >= durations[s])]
        wanted = tr.randint(1, 4)
        for _ in range(6 * wanted):
            if len(applies) == wanted:
                break
            q = tr.choice(candidates)
            fields = {"track": {"enable": not enabled[q]}}
            if tr.random() < 0.3:
                fields["track"]["k"] = tr.choice((0, 15, tr.randint(1, 14)))
            if tr.random() < 0.15:
                used = measured_lengths(lanes[q])
                fields["track"]["length"] = tr.choice(used) if used else other_length(tr, used)
            staged = aq_tlm.HostScript()
            aq_tlm.qubit_config_writes(staged, aq_tlm.altered_setup(loaded, q, fields), feedforward)
            span = len(staged.lines) * 2 * aq_tlm.HostScript.WRITE_COST
            exact = tr.random() < TRACK_EXACT_CHANCE
            # Past the last strobe, an exact APPLY finds the lane stopped and is taken at once
            shot = tr.choice(regular + [len(offsets)])
            if shot == len(offsets):
                exact = True
            earliest = max(offsets[shot - 1], free_from[q])
            lead = span + aq_tlm.TIMED_MARGIN + 130
            if shot == len(offsets):
                if earliest + lead > end + 250:
                    continue
                cycle = tr.randint(max(end, earliest + lead), end + 250)
                start, stop = cycle - lead, cycle + TIMED_GUARD
            elif exact:
                if not software and tr.random() < TRACK_NEAR_STROBE_CHANCE:
                    cycle = offsets[shot] + tr.randint(-5, 2)
                elif earliest + lead + 20 <= offsets[shot] - 20:
                    cycle = tr.randint(earliest + lead + 20, offsets[shot] - 20)
                else:
                    continue
                start, stop = cycle - lead, cycle + TIMED_GUARD
            else:
                latest = offsets[shot] - span - aq_tlm.LOOSE_SPAN - 40
                if latest < earliest + TIMED_GUARD:
                    continue
                cycle = tr.randint(earliest + TIMED_GUARD, latest)
                start, stop = cycle - TIMED_GUARD, cycle + span + TIMED_GUARD
            if start < earliest or not plan.free(start, stop):
                continue
            plan.take(start, stop)
            entry = {"qubit": q, "at": plan.position(cycle), "fields": fields}
            if exact:
                entry["exact"] = True
            applies.append(entry)
            enabled[q] = fields["track"]["enable"]
            # The next copy of the qubit is written once this one is surely taken. One that
            # executes after the strobe waits for the next one, or for the lane to stop
            if shot == len(offsets):
                free_from[q] = end + 1000
            elif cycle < offsets[shot] - 1:
                free_from[q] = offsets[shot] + 100
            elif shot + 1 in regular:
                free_from[q] = offsets[shot + 1] + 100
            else:
                free_from[q] = end + 1000

    # Snapshots and status reads, at random or around a strobe, where a set is applied
    near = offsets[1:] + [offsets[a["at"][0]] + a["at"][1] for a in applies]
    wanted = tr.choice((0, 1, 2, 3, 4, 5))
    for _ in range(4 * wanted):
        if len(host) == wanted:
            break
        snap = tr.random() < 0.6
        if near and not software and tr.random() < 0.4:
            cycle = tr.choice(near) + tr.randint(-4, 6)
        else:
            cycle = tr.randint(offsets[0] + 20, end)
        if snap:
            start, stop = cycle - TIMED_GUARD - 70, cycle + SNAP_READS * 16 + TIMED_GUARD
        else:
            start, stop = cycle - TIMED_GUARD, cycle + TIMED_GUARD
        if not plan.free(start, stop):
            continue
        plan.take(start, stop)
        qubit = tr.choice(tracked) if tr.random() < 0.8 else tr.randrange(count)
        if snap:
            if count < PKG["MAX_QUBITS"] and tr.random() < TRACK_ABSENT_SNAP_CHANCE:
                qubit = tr.randrange(count, PKG["MAX_QUBITS"])
            host.append([*plan.position(cycle), "snap@", qubit])
        else:
            host.append([*plan.position(cycle), "track_status@", qubit])
    return applies, host


def generate(seed, build=None):
    rng = random.Random(seed)
    ff = random.Random(f"feedforward {seed}")
    build = build or ("1x4" if seed % 2 else "2x8")
    feedlines, per_feedline = (int(v) for v in build.split("x"))
    count = feedlines * per_feedline

    qubits = [Qubit(rng, q, ff) for q in range(count)]
    for q, group in enumerate(partition_groups(rng, count)):
        qubits[q].group = group
    groups = {}
    for qubit in qubits:
        groups.setdefault(qubit.group, []).append(qubit.index)

    tables = draw_tables(ff, count)
    dp = random.Random(f"depletion {seed}")
    sh = random.Random(f"shelving {seed}")
    draw_shelving(sh, qubits)
    lanes = [LaneWriter(rng, qubits[q], ff, tables, dp, sh) for q in range(count)]
    shot_count = rng.randint(2, 4)
    burst = draw_depletion(dp, qubits, shot_count)

    # Now and then one lane meets an illegal word early in a shot, which halts its group until
    # software patches the word, restarts the group and runs it again
    illegal = None
    if shot_count > 2 and rng.random() < 0.3:
        illegal = {"shot": rng.randrange(shot_count - 2), "group": rng.choice(sorted(groups))}
        illegal["qubit"] = rng.choice(groups[illegal["group"]])
        illegal["kind"] = rng.choice(("opcode", "opcode", "reserved", "window", "runoff"))
    sd = random.Random(f"second halt {seed}")
    illegal, second = draw_second_halt(sd, illegal, groups, shot_count)

    # Short windows come last in their shot, once no other lane of the feedline can still
    # sample. A restarted group runs its programs again from the second strobe after its halt,
    # out of step with the others, so its lanes draw none
    barred = set(groups[illegal["group"]]) if illegal else set()
    if burst and burst["qubit"] in barred:
        burst = None
    tl = random.Random(f"short windows {seed}")
    pairs = set()
    if tl.random() < SHORT_CASE_CHANCE:
        for _ in range(tl.randint(*SHORT_PAIRS)):
            pairs.add((tl.randrange(shot_count), tl.randrange(count)))
    pairs = {(shot, q) for shot, q in pairs if q not in barred}
    quiet_ends = {}

    durations = []
    lane_ends = []
    drive_low = []
    lookups = []
    spans = []
    for shot in range(shot_count):
        plan, lead = plan_round(ff, tables, count) if ff.random() < FF_ROUND_CHANCE else (None, {})
        for lane in lanes:
            if shot == 0:
                lane.emit(0, "wait")
            lane.begin_shot()
            lane.round = plan
            lane.lead = lead.get(lane.qubit.index)
            lane.planned = plan is not None and ff.random() < FF_PLANNED_CHANCE
        ends = {}
        pauses = {}
        tails = {q for s, q in pairs if s == shot}
        if burst and burst["shot"] == shot:
            tails.add(burst["qubit"])
        # Lanes are written in random order, and a lane branches on measures of lanes written
        # before it whose T0 is still the strobe
        for group, members in sorted(groups.items(), key=lambda _: rng.random()):
            syncs = rng.choice((0, 0, 1, 1, 2)) if len(members) > 1 else rng.choice((0, 0, 1))
            start = 0
            for segment in range(syncs + 1):
                arrivals = []
                order = rng.sample(members, len(members))
                halting = illegal and illegal["shot"] == shot and group == illegal["group"] \
                    and segment == 0
                if halting and second:
                    # The second word is placed against the first one
                    pair = [illegal["qubit"], second["qubit"]]
                    order = pair + [q for q in order if q not in pair]
                for q in order:
                    lane = lanes[q]
                    if segment > 0:
                        lane.begin_segment(start, RELEASE_GAP, slack)
                    if halting and q == illegal["qubit"]:
                        if second:
                            lane.earliest = max(lane.earliest, SECOND_HALT_FROM)
                        if (lane.qubit.delay or 0) >= 24 and dp.random() < DEPLETION_HALT_CHANCE:
                            lane.depletion_before_halt()
                        illegal["ts"], illegal["pc"] = emit_illegal(rng, lane, illegal["kind"])
                    elif halting and second and q == second["qubit"]:
                        second["ts"] = illegal["ts"] + second["gap"]
                        second["pc"] = illegal_word(sd, sd, lane, second["kind"], second["ts"])
                    sources = [a for other in lanes if other is not lane
                               and getattr(other, "written", -1) == shot for a in other.anchors]
                    lane.block(sources if segment == 0 else [])
                    if segment < syncs:
                        arrivals.append(lane.sync(reset=rng.random() < 0.4))
                    lane.written = shot
                if segment < syncs:
                    start = max(arrivals) + BARRIER_LATENCY + 2
                    slack = start - max(lanes[q].arrival_from for q in members) \
                        - BARRIER_LATENCY - 2
            for q in members:
                if q in tails:
                    pauses[q] = rng.randint(0, 10)
                else:
                    ends[q] = lanes[q].end_shot(stop=shot == shot_count - 1)
            # Nobody branches on a group that halts in this shot
            if illegal and illegal["shot"] == shot and group == illegal["group"]:
                for q in members:
                    lanes[q].anchors = []

        # Short windows of each feedline, one lane after the other
        for feedline in range(feedlines):
            members = range(feedline * per_feedline, (feedline + 1) * per_feedline)
            quiet = max(lanes[q].windows_until for q in members)
            rerun = shot - illegal["shot"] - 2 if illegal else -1
            if rerun >= 0:
                quiet = max([quiet] + [lanes[q].history[rerun] for q in members if q in barred])
            for q in tl.sample(sorted(tails & set(members)), len(tails & set(members))):
                lane = lanes[q]
                if burst and burst["shot"] == shot and burst["qubit"] == q:
                    if len(lane.words) + burst["count"] < DEPTH - 8:
                        lane.depletion_burst(burst["count"], quiet)
                elif len(lane.words) + 8 < DEPTH - 8:
                    lane.short_pair(tl, quiet)
                if lane.windows_until > quiet:
                    quiet = lane.windows_until
                    quiet_ends[shot] = max(quiet_ends.get(shot, 0), quiet)
                ends[q] = lane.end_shot(stop=shot == shot_count - 1, pause=pauses[q])
        for lane in lanes:
            lane.history.append(lane.windows_until)
            drive_low.extend([lane.qubit.index, shot, port] for port in lane.quiet_low)
        durations.append(max(ends.values()) + STROBE_MARGIN)
        if second and shot == illegal["shot"]:
            durations[-1] = max(durations[-1], illegal["ts"] + SECOND_HALT_ROOM)
        lane_ends.append(ends)
        lookups.extend((shot, act, table, lane.qubit.index) for lane in lanes
                       for act, table in lane.lookups)
        if shot == 0:
            first_measures = sum(1 for lane in lanes for entry in lane.words if entry[1] == "measure")
        for lane in lanes:
            for port in lane.plays:
                if rng.random() < 0.1:
                    drive_low.append([lane.qubit.index, shot, port])
            for port in lane.lru_ports:
                if rng.random() < LRU_READY_LOW_CHANCE:
                    drive_low.append([lane.qubit.index, shot, port])
            for port in lane.shelve_ports:
                if sh.random() < SHELVE_READY_LOW_CHANCE:
                    drive_low.append([lane.qubit.index, shot, port])
        for _ in range(rng.randint(0, 3)):
            drive_low.append([rng.randrange(count), shot, rng.randint(10, durations[-1])])
        for lane in lanes:
            spans.extend([lane.qubit.index, shot, end, port] for end, port in lane.deplete_spans)

    offsets = [0]
    for duration in durations[:-1]:
        offsets.append(offsets[-1] + duration)

    # Strobes come from the trigger input, from soft shot commands or from the periodic source,
    # whose period is the longest shot
    source = rng.choice(("external", "external", "software", "periodic"))
    if source == "periodic":
        period = max(durations)
        offsets = [period * n for n in range(shot_count)]
        durations = [period] * shot_count

    # Now and then a strobe comes while lanes still run, and they hold it. Every shot after it
    # starts no later than planned, so only that one strobe moves.
    #
    # The lanes that hold it run their shot late, and the others may begin theirs before the
    # short windows at the end of the shot before are done. So a shot with short windows keeps
    # its strobe, and an early strobe comes only after those of the shot before. A lost strobe
    # leaves lanes a shot apart for the rest of the case, so it needs a case without short
    # windows from its shot on. The draws are made anyway to keep the random sequence
    back_to_back = None
    if source != "periodic" and shot_count > 1 and rng.random() < 0.3:
        shot = rng.randrange(1, shot_count)
        early = rng.randint(1, durations[shot - 1] // 3)
        if shot - 1 in quiet_ends:
            early = min(early, durations[shot - 1] - quiet_ends[shot - 1] - QUIET_GUARD)
        held = early > 0 and shot not in quiet_ends
        # Lanes of a second halt take their strobe on time and in step, as the command's timing
        # needs
        if second and shot <= illegal["shot"]:
            held = False
        if held:
            offsets[shot] -= early

        # A second strobe a few cycles later finds the first one still held and is lost, and
        # the lanes that lose it mark their next shot late. A soft shot is a timed write, so it
        # keeps further from the one before
        lose = rng.random() < 0.5
        gap = (rng.randint(2, 12) if source == "external" else rng.randint(10, 14)) if lose else 0
        if lose and held and not any(s >= shot for s in quiet_ends):
            extra = shot + 1
            offsets.insert(extra, offsets[shot] + gap)
            durations.insert(extra, max(100, offsets[extra + 1] - offsets[extra])
                             if extra < len(offsets) - 1 else durations[shot])
            moved = lambda s: s + 1 if s >= extra else s
            drive_low = [[q, moved(s), port] for q, s, port in drive_low]
            spans = [[q, moved(s), end, port] for q, s, end, port in spans]
            if illegal:
                illegal["shot"] = moved(illegal["shot"])
            shot_count += 1

            # A restarted group may still wait when the early strobe comes. It then takes that
            # strobe, holds the second one instead of losing it and runs two of its shots back to
            # back
            if illegal and shot >= illegal["shot"] + 2:
                first = shot - illegal["shot"] - 2
                members = groups[illegal["group"]]
                length = sum(max(lane_ends[k][q] for q in members) + STROBE_MARGIN
                             for k in (first, first + 1))
                back_to_back = (extra, length - gap)

    # The consumer may stay off the bus until every shot is done, so records past the ring's room
    # can drop. Otherwise the first write burst may fail, and software recovers the stream from
    # shot 0 on. Timed writes keep clear of the recovery, so the later shots move out by
    # RECOVERY_SPAN
    pick = rng.random()
    pause = pick < 0.25
    recover = not pause and pick < 0.65 and first_measures >= 4
    # The recovery keeps shot 0 free of timed accesses, which a second halt there needs
    if second and illegal["shot"] == 0:
        recover = False
    if recover:
        offsets = offsets[:1] + [offset + RECOVERY_SPAN for offset in offsets[1:]]
        if source == "periodic":
            period += RECOVERY_SPAN
            offsets = [period * n for n in range(shot_count)]
            durations = [period] * shot_count

    case = {"build": build, "seed": seed}
    case["stream"] = {"mode": rng.choice(("full", "states")), "size_log2": rng.choice((12, 13))}
    case["memory"] = {"awready_percent": rng.randint(30, 100), "wready_percent": rng.randint(30, 100),
                      "bdelay_max": rng.randint(0, 12)}
    lengths = {}
    for lane in lanes:
        for entry in lane.words:
            if entry[1] == "measure":
                lengths[lane.qubit.index] = max(lengths.get(lane.qubit.index, 4), entry[2])
    case["qubits"] = {}
    for qubit in qubits:
        fields = qubit.settings()
        longest = max(lengths.get(qubit.index, 4), qubit.herald_length if qubit.herald else 4)
        fields["kernel_words"] = longest
        case["qubits"][qubit.index] = fields

    # A run-off lane keeps its program by PC, with the two words at the end of the RAM
    case["programs"] = {}
    for lane in lanes:
        tail = getattr(lane, "tail", None)
        if tail and len(lane.words) < DEPTH - 2:
            words = dict(enumerate(lane.words))
            words.update(tail)
            case["programs"][lane.qubit.index] = words
        else:
            if tail:
                lane.words[illegal["pc"]] = [illegal["ts"], "raw", 7, 1 << EXT_SUBOP_LSB]
            case["programs"][lane.qubit.index] = lane.words
    case["feedforward"] = tables
    if source == "periodic":
        case["shots"] = {"source": "periodic", "period": period, "count": shot_count}
    elif source == "software":
        case["shots"] = {"source": "software", "offsets": offsets}
    else:
        case["shots"] = {"offsets": offsets}
    # A group that lost a strobe or was restarted runs an earlier shot's program after the last
    # strobe, so the case lasts for the longest shot. It lasts longer where a restarted group runs
    # two shots back to back from the early strobe
    case["shot_cycles"] = max(durations) + 400
    if back_to_back:
        extra, length = back_to_back
        case["shot_cycles"] = max(case["shot_cycles"], offsets[extra] + length - offsets[-1] + 400)
    case["trace"] = {"noise": round(rng.uniform(1.0, 3.5), 2)}
    overrange = []
    for shot in range(shot_count):
        if rng.random() < 0.3:
            overrange.append([rng.randrange(feedlines), shot, rng.randint(20, durations[shot]),
                              rng.randrange(4)])
    if overrange:
        case["trace"]["overrange"] = overrange
    case["draw"] = {}
    for qubit in qubits:
        weights = [rng.uniform(0.2, 1.0), rng.uniform(0.2, 1.0), rng.uniform(0.0, 0.2)]
        total = sum(weights)
        case["draw"][qubit.index] = {name: round(w / total, 3) for name, w in zip(STATES, weights)}

    # One qubit may read ambiguous throughout. Its boundaries are constant votes, excited over
    # ground and leakage over excited but not leakage over ground, which is a cycle
    chosen = []
    if rng.random() < 0.35:
        qubit = rng.randrange(count)
        chosen.append(qubit)
        case["qubits"][qubit]["boundaries"] = [[0, 0, 0], [0, 0, 0], [-1, -1, 100]]
        case["draw"][qubit] = {"ambiguous": 1.0}

    # Another may read every class, ambiguous among them, from the points and boundaries of
    # mixed_boundaries. Its excited chance comes from a stream of its own
    if rng.random() < 0.4:
        qubit = rng.choice([q for q in range(count) if q not in chosen])
        case["qubits"][qubit].update(angles=list(MIXED_ANGLES), amplitudes=list(MIXED_AMPLITUDES))
        case["qubits"][qubit]["boundaries"] = mixed_boundaries(case, qubit)
        mixed = random.Random(f"mixed {seed}")
        weights = [rng.uniform(0.2, 1.0), mixed.uniform(0.2, 1.0), rng.uniform(0.1, 0.5),
                   rng.uniform(0.2, 1.0)]
        total = sum(weights)
        case["draw"][qubit] = {name: round(w / total, 3) for name, w in zip(STATES, weights)}
        chosen.append(qubit)

    # A leaky qubit or two, first those whose heralded resets play lru pulses. Leakage persists
    # until an lru pulse is taken, so these qubits give the LRU slots, retries and exhausted
    # resets their leakage results
    if rng.random() < 0.7:
        others = [q for q in range(count) if q not in chosen]
        retrying = [q for q in others if qubits[q].herald and
                    any(e[1] == "measure" and e[-1] == "lru" and e[3] == "reset" for e in lanes[q].words)]
        pool = retrying or others
        for qubit in rng.sample(pool, min(len(pool), rng.randint(1, 2))):
            weights = [rng.uniform(0.2, 1.0), rng.uniform(0.2, 1.0), rng.uniform(0.6, 1.5)]
            total = sum(weights)
            case["draw"][qubit] = {name: round(w / total, 3) for name, w in zip(STATES, weights)}
    case["drive"] = {"ready_percent": rng.randint(40, 100), "low": drive_low}
    readout = readout_ready(dp, qubits, spans, durations)
    if readout:
        case["readout"] = readout

    # A global reset, after the recovery span when the stream fails. The periodic source is
    # started by a write 4 cycles before the first strobe, and the reset keeps 100 cycles clear of it
    if rng.random() < 0.4:
        shot = rng.randrange(1, shot_count) if recover else rng.randrange(shot_count)
        earliest = 100 if source == "periodic" and shot == 0 else 10
        case["reset"] = {"shot": shot,
                         "offset": rng.randint(earliest, max(earliest + 1, durations[shot] - 20)),
                         "hold": rng.randint(2, 8)}

    # Patch, restart and run of the halted group, one shot after the halt
    commands = []
    follow = {}
    if illegal:
        shot = illegal["shot"] + 1
        offset = rng.randint(5, max(5, durations[shot] - 120))
        restart = [shot, offset, illegal["group"], "restart"]
        run = [shot, offset + rng.randint(100, 140), illegal["group"], "run"]
        commands += [restart, run]
        case["patches"] = [[shot, offset + 20, illegal["qubit"], illegal["pc"],
                            [illegal["ts"], "play", rng.randint(0, 255)]]]

    # A second halt's restart, timed against the first halt, with status reads after it and after
    # the restart that follows. The first word acts in T0 + ts and halts the group in
    # h = T0 + ts + 2, and a command written in p pulses in p + 3. The run waits for both patches
    if second:
        timed = [illegal["shot"], illegal["ts"] - 1 + second["offset"], illegal["group"], "restart"]
        commands.insert(0, timed)
        follow[id(timed)] = status_reads(illegal["group"], count)
        follow[id(restart)] = status_reads(illegal["group"], count)[:1]
        case["patches"].append([shot, offset + 20, second["qubit"], second["pc"],
                                [second["ts"], "play", sd.randint(0, 255)]])
        run[1] += PATCH_SPAN

    # A group restarted in the middle of its traffic, or stopped at the end of a shot, stays
    # stopped and lets the strobes that follow pass
    for name, chance in (("restart", 0.3), ("stop", 0.2)):
        if rng.random() < chance:
            shot = rng.randrange(shot_count)
            group = rng.choice(sorted(groups))
            if illegal and group == illegal["group"] or recover and shot == 0:
                continue
            commands.append([shot, rng.randint(5, durations[shot] - 5), group, name])
            if name == "restart":
                meet_pending(dp, commands[-1], spans, groups[group])

    # Timed writes keep apart on the bus, soft shots among them, and none comes near the global
    # reset, whose run drops the first run's traffic from the cut on
    cycles = [offset - 4 for offset in offsets] if source == "software" else []
    kept = []
    reads = []
    for command in commands:
        cycle = offsets[command[0]] + command[1]
        if any(abs(cycle - other) < 60 for other in cycles):
            continue
        kept.append(command)
        cycles.append(cycle)
        for number, read in enumerate(follow.get(id(command), []), 1):
            reads.append([command[0], command[1] + number * STATUS_READ_GAP, *read])
            cycles.append(cycle + number * STATUS_READ_GAP)
    if "reset" in case:
        cut = offsets[case["reset"]["shot"]] + case["reset"]["offset"]
        if any(cut - 260 < cycle < cut + 140 for cycle in cycles):
            del case["reset"]
    if kept:
        case["group_commands"] = kept

    # The patch goes out on the bus as two loose writes, which must be done before the next
    # timed write. It moves later while the group is halted, or is left out. A second halt's
    # patch follows in the same place
    if "patches" in case:
        patch = case["patches"][0]
        shot, offset = patch[0], patch[1]
        run = next((c[1] for c in kept if c[0] == shot and c[3] == "run"), offset + 100)
        room = 70 + PATCH_SPAN * (len(case["patches"]) - 1)
        free = [o for o in range(offset, max(offset, run - 40) + 1, 4)
                if not any(0 <= other - (offsets[shot] + o) < room for other in cycles)]
        if free:
            for entry in case["patches"]:
                entry[1] = free[0]
        else:
            del case["patches"]

    # Table sessions keep apart from the other timed writes, the patch and the global reset
    host = reads
    patched = [offsets[p[0]] + p[1] for p in case.get("patches", [])]
    cut = offsets[case["reset"]["shot"]] + case["reset"]["offset"] if "reset" in case else None
    quiet = {(command[0], q) for command in kept for q in groups[command[2]]}
    if illegal:
        quiet |= {(illegal["shot"], q) for q in groups[illegal["group"]]}
    for session in table_sessions(ff, tables, lookups, offsets, durations, recover, quiet):
        times = [offsets[entry[0]] + entry[1] for entry in session]
        if any(abs(t - other) < 60 for t in times for other in cycles) or \
                any(-80 < t - other < 80 for t in times for other in patched) or \
                cut is not None and any(cut - 260 < t < cut + 140 for t in times):
            continue
        host.extend(session)
        cycles.extend(times)

    # Tracking settings, drifting responses, copies during the run and tracking reads. The
    # qubits that read ambiguous by their boundaries, and the groups that halt or take commands,
    # where a copy may meet an idle lane, keep out of them
    tr = random.Random(f"tracking {seed}")
    tracked = draw_tracking(tr, case, lanes, chosen, shot_count)
    plan = BusPlan(offsets)
    for cycle in cycles:
        plan.take(cycle - TIMED_GUARD, cycle + TIMED_GUARD)
    for cycle in patched:
        plan.take(cycle - 80, cycle + 80)
    if cut is not None:
        plan.take(cut - 300, cut + 150)
    plan.take(-(1 << 30), offsets[1] if recover else offsets[0] + 20)
    if tracked:
        blocked = {q for command in kept for q in groups[command[2]]}
        if illegal:
            blocked |= set(groups[illegal["group"]])
        applies, reads = draw_tracking_host(tr, case, tracked, lanes, plan, durations, blocked,
                                            source == "software")
        if applies:
            case["apply"] = applies
        host.extend(reads)
    if host or case.get("apply"):
        if host:
            case["host"] = host
        # The testbench's watchdog counts from the model's last activity, which may come long
        # before a session when every lane has stopped early
        timed = [offsets[entry[0]] + entry[1] for entry in host]
        timed += [offsets[entry["at"][0]] + entry["at"][1] for entry in case.get("apply", [])]
        case["drain"] = 4000 + max(timed)

    # A failed burst that a global reset follows is never recovered: the reset clears the stream's
    # error and the second run streams as usual. The error must then come in the first run's
    # first burst
    stream = case["stream"]
    last = len(offsets) - 1
    if pause:
        stream.update(size_log2=12, pause=[last, durations[last] + 400], drops=True)
    elif recover and "reset" in case:
        case["memory"]["error_burst"] = 0
    elif recover:
        # A group that halts in shot 0 may leave too few records there for a second burst
        stream["recover"] = [0, 0]
        case["memory"]["error_burst"] = rng.randint(0, 1)
        if illegal and illegal["shot"] == 0:
            case["memory"]["error_burst"] = 0

    # A barrier watchdog on a group of several lanes, which may or may not run out
    shared = [group for group, members in groups.items() if len(members) > 1]
    if shared and rng.random() < 0.3:
        case["watchdog"] = {rng.choice(shared): rng.randint(16, 300)}

    # Plays keep off the ff and identity pulses of their channel, so a trigger with one of them
    # at the port comes from a lookup
    for q, words in case["programs"].items():
        for entry in words.values() if isinstance(words, dict) else words:
            clear_pulse(entry, qubits[q])
    for patch in case.get("patches", []):
        clear_pulse(patch[4], qubits[patch[2]])

    case["decoder"] = draw_decoder(random.Random(f"decoder {seed}"), count, len(offsets))

    # Trace averaging goes last, so a seed without it keeps its case
    draw_trace(random.Random(f"trace {seed}"), case, plan, durations)
    return case


def program_words(words):
    return words.values() if isinstance(words, dict) else words


def trace_skip(tc):
    kind = tc.choices([name for name, _ in TRACE_SKIPS], [weight for _, weight in TRACE_SKIPS])[0]
    if kind == "reset":
        return TRACE_SKIP_RESET
    if kind == "state":
        return TRACE_SKIP_RESET | TRACE_STATE_CAUSE
    if kind == "none":
        return 0
    return tc.getrandbits(len(aq_trace.CAUSE_BITS))


def trace_settings(tc, qubit):
    if tc.random() < TRACE_SMALL_N_CHANCE:
        windows = tc.randint(1, 4)
    else:
        windows = tc.choice((tc.randint(5, 60), TRACE_MAX_WINDOWS))
    return {"arm": 1, "two_bins": int(tc.random() < TRACE_TWO_BINS_CHANCE), "qubit": qubit,
            "skip": trace_skip(tc), "windows": windows}


def bad_settings(tc, settings, count):
    """Settings that a disarmed unit refuses: N of 0 or above the limit, or an absent qubit."""
    bad = dict(settings)
    if count < PKG["MAX_QUBITS"] and tc.random() < 0.5:
        bad["qubit"] = tc.randrange(count, PKG["MAX_QUBITS"])
    else:
        bad["windows"] = tc.choice((0, tc.randint(TRACE_MAX_WINDOWS + 1, (1 << 15) - 1)))
    return bad


def trace_read(register, index=0, element=0):
    return ["rd@", register, index, element, "auto", 0xFFFFFFFF, "auto"]


def trace_probe(tc, settings, lengths):
    """One timed access of a run: a status, count or window read, or a write."""
    kind = tc.choices(("status", "count", "event", "window", "again", "disarm"),
                      (0.2, 0.2, 0.1, 0.3, 0.1, 0.1))[0]
    index = tc.choice(aq_trace.Settings.unpack(aq_trace.settings_word(settings)).bins())
    if kind == "status":
        return trace_read("TRACE_STATUS")
    if kind == "count":
        return trace_read("TRACE_COUNT", index)
    if kind == "event":
        return trace_read(tc.choice(aq_trace.BIN_REGISTERS[1:]), index)
    if kind == "window":
        return trace_read(tc.choice(("TRACE_I", "TRACE_Q")), index, tc.randrange(tc.choice(lengths)))
    if kind == "again":
        return ["trace_ctrl@", dict(settings, windows=tc.randint(1, 8))]
    return ["trace_ctrl@", dict(settings, arm=0)]


def cluster_fits(plan, start, size, end):
    last = start + (size - 1) * TRACE_ACCESS_GAP
    return 0 <= start and last <= end and plan.free(start - TRACE_GUARD, last + TRACE_GUARD)


def place_cluster(plan, start, accesses, host, end):
    """Timed accesses TRACE_ACCESS_GAP apart from `start`, if the bus is free around them.
    Returns the cycle of the last one."""
    if not cluster_fits(plan, start, len(accesses), end):
        return None
    last = start + (len(accesses) - 1) * TRACE_ACCESS_GAP
    plan.take(start - TRACE_GUARD, last + TRACE_GUARD)
    for number, access in enumerate(accesses):
        host.append([*plan.position(start + number * TRACE_ACCESS_GAP), *access])
    return last


def free_start(tc, plan, low, high, size, end):
    """A random start between `low` and `high` where a cluster of `size` accesses fits."""
    if high < low:
        return None
    for _ in range(12):
        start = tc.randint(low, high)
        if cluster_fits(plan, start, size, end):
            return start
    return None


def draw_trace(tc, case, plan, durations):
    """CAPTURE and BIN flags on measures, and runs of the trace unit that timed accesses arm,
    probe and disarm, with the model run twice beforehand to aim them. Neither the flags nor
    the unit change any other path, so the first run gives the tap cycles of the flagged
    windows and the second the windows that the drawn runs capture.

    A run selects the qubit with the most flagged windows, another one now and then, or one
    whose window a halt or restart will stop. It arms ahead of one of the qubit's next windows,
    at times after a write with settings that the unit refuses or before another arm that
    finds it armed, and ends with count reads, mostly a disarm, and window reads of the sums.
    Probes then aim at the windows being added, and an overrange now and then at their words.
    The model answers every access."""
    if tc.random() >= TRACE_CASE_CHANCE:
        return
    programs = case["programs"]
    count = len(case["qubits"])
    per_feedline = int(case["build"].split("x")[1])
    for q in sorted(programs):
        for entry in program_words(programs[q]):
            if entry[1] == "measure" and tc.random() < TRACE_CAPTURE_CHANCE:
                entry.append("capture")
                if tc.random() < TRACE_BIN_CHANCE:
                    entry.append("bin")
    case["averaging"] = {}

    # Tap cycles of the flagged windows, in cycles from the first strobe
    model = aq_tlm.simulate(normalised(case), {})
    base = model.strobe_cycles[0] - plan.offsets[0]
    taps = {}
    stopped = []
    for w in model.windows:
        if w.capture:
            taps.setdefault(w.qubit, []).append((w.first + TRACE_TAP - base, w.length))
            if w.trace_stop is not None:
                stopped.append((w.qubit, w.first + TRACE_TAP - base))
    if not taps:
        return
    flagged = sorted(taps)
    selected = max(flagged, key=lambda q: (len(taps[q]), tc.random()))
    end = plan.offsets[-1] + durations[-1] + 200
    host = []
    runs = []
    cursor = plan.offsets[0]
    for _ in range(tc.randint(*TRACE_RUNS)):
        target = None
        if stopped and tc.random() < TRACE_STOPPED_CHANCE:
            qubit, target = tc.choice(stopped)
        elif tc.random() < TRACE_OTHER_QUBIT_CHANCE:
            qubit = tc.choice(flagged)
        else:
            qubit = selected
        ahead = [tap for tap in taps[qubit] if tap[0] > cursor + 2 * TRACE_GUARD]
        if target is not None:
            ahead = [tap for tap in ahead if tap[0] >= target]
        if not ahead:
            continue
        settings = trace_settings(tc, qubit)
        lengths = sorted({length for _, length in ahead})

        # Arm ahead of one of the next few windows
        arm = []
        if tc.random() < TRACE_BAD_SETTINGS_CHANCE:
            arm.append(["trace_ctrl@", bad_settings(tc, settings, count)])
        if tc.random() < 0.3:
            arm.append(trace_read("TRACE_STATUS"))
        arm.append(["trace_ctrl@", settings])
        pick = tc.random()
        if pick < 0.2:
            arm.append(["trace_ctrl@", dict(settings, two_bins=1 - settings["two_bins"])])
        elif pick < 0.35:
            arm.append(trace_read("TRACE_I", 0, tc.randrange(lengths[0])))
        span = (len(arm) - 1) * TRACE_ACCESS_GAP
        start = None
        for tap, _ in ahead[:12]:
            start = free_start(tc, plan, max(cursor + 1, tap - 400), tap - span - 8, len(arm), end)
            if start is not None:
                break
        if start is None:
            continue
        cursor = armed = place_cluster(plan, start, arm, host, end)

        # Counts, a disarm and the sums, mostly after the run should be done or a little
        # earlier or later, or at any time
        closing = [trace_read("TRACE_COUNT", index) for index in (0, 1)[:1 + settings["two_bins"]]]
        if tc.random() < 0.5:
            closing.append(trace_read(tc.choice(aq_trace.BIN_REGISTERS[1:]), tc.randint(0, 1)))
        if tc.random() < TRACE_DISARM_CHANCE:
            closing.append(["trace_ctrl@", dict(settings, arm=0)])
        for _ in range(tc.randint(1, 4)):
            length = tc.choice(lengths)
            element = length if tc.random() < 0.1 else tc.randrange(length)
            closing.append(trace_read(tc.choice(("TRACE_I", "TRACE_Q")),
                                      tc.randint(0, settings["two_bins"]), element))
        later = [tap for tap in taps[qubit] if tap[0] > armed + TRACE_GUARD]
        wanted = settings["windows"] * (1 + settings["two_bins"]) + tc.randint(-1, 4)
        wanted = min(len(later), max(1, wanted))
        for attempt in range(6):
            if later and attempt < 4:
                tap, length = later[min(wanted - 1 + attempt, len(later) - 1)]
                low = tap + length + TRACE_ADD_DEPTH - 4 + tc.randint(0, 100)
                start = free_start(tc, plan, low, low + 200, len(closing), end)
            else:
                start = free_start(tc, plan, cursor + 1, end, len(closing), end)
            if start is not None:
                cursor = place_cluster(plan, start, closing, host, end)
                break
        runs.append((armed, cursor, settings, lengths))
    if not host:
        return
    case.setdefault("host", []).extend(host)

    # Probes of the windows that the runs capture, mostly while they are added (BUSY from
    # T(0) + 1 to T(L - 1) + 6). An access offered in p samples or executes in p + 2, and a
    # window read is decided in p + 3
    model = aq_tlm.simulate(normalised(case), {})
    captured = [(c.first - base, c.last - base if c.stop is None else c.stop - base, c.window)
                for c in model.trace.captured]
    probes = []
    overrange = []
    for armed, closed, settings, lengths in runs:
        own = [c for c in captured if armed < c[0] < closed]
        for tested, last, window in tc.sample(own, min(len(own), tc.randint(*TRACE_PROBES))):
            offset = tc.randint(-1, last - tested + TRACE_ADD_DEPTH + 1)
            accesses = [trace_probe(tc, settings, lengths) for _ in range(tc.randint(1, 3))]
            place_cluster(plan, tested + offset - 2, accesses, probes, closed - TRACE_GUARD)
        if own and tc.random() < TRACE_OVERRANGE_CHANCE:
            tested, last, window = tc.choice(own)
            cycle = tested - TRACE_TAP + tc.randrange(window.length)
            overrange.append([window.qubit // per_feedline, *plan.position(cycle), tc.randrange(4)])
    case["host"].extend(probes)
    if overrange:
        case["trace"].setdefault("overrange", []).extend(overrange)
    offsets = plan.offsets
    timed = [offsets[entry[0]] + entry[1] for entry in case["host"]]
    timed += [offsets[entry["at"][0]] + entry["at"][1] for entry in case.get("apply", [])]
    case["drain"] = 4000 + max(timed)


def mixed_boundaries(case, qubit):
    """Boundaries through the origin whose votes are cyclic in the sector of the ambiguous
    point. Each one is normal to a point's integrated centre: excited over ground where the
    leakage centre is not (v0), leakage over excited toward ground (v1) and leakage over ground
    toward the ambiguous point (v2). Lines through the origin decide a window of any length
    alike, since every centre grows with the length."""
    setup = aq_tlm.qubit_setups(normalised(case))[qubit]
    ground, _, leakage, ambiguous = aq_tlm.calibrate(
        setup.freq, setup.phase, setup.tone.phase, setup.tone.points, setup.kernel_i,
        setup.kernel_q, setup.shift, setup.kernel_words)
    rows = [[], [], []]
    for normal in (-leakage, ground, ambiguous):
        scale = 32767 / max(abs(normal.real), abs(normal.imag))
        rows[0].append(round(normal.real * scale))
        rows[1].append(round(normal.imag * scale))
        rows[2].append(0)
    return rows


def draw_decoder(dc, count, shot_count):
    """Decoder port settings and a TREADY pattern. Most cases serve most qubits, and a low span
    of up to 400 cycles fills the FIFO and the queues where results are dense."""
    settings = {"enable": int(dc.random() < 0.9)}
    if dc.random() < 0.3:
        settings["mask"] = 0xFFFF
    else:
        settings["mask"] = sum(1 << q for q in range(16) if dc.random() < 0.8)
    settings["herald"] = sum(1 << q for q in range(16) if dc.random() < 0.5)
    kind = dc.random()
    if kind < 0.3:
        settings["ready"] = {"percent": dc.choice((5, 10, 25, 50, 75, 90))}
    elif kind < 0.6:
        spans = [[dc.randrange(shot_count), dc.randint(0, 200), dc.randint(20, 400)]
                 for _ in range(dc.randint(1, 3))]
        settings["ready"] = {"low": spans, "percent": dc.choice((50, 100, 100))}
    return settings


def clear_pulse(entry, qubit):
    taken = set(qubit.ff_pulses) | {qubit.identity_pulse}
    if entry[1] == "play":
        while entry[2] in taken:
            entry[2] = (entry[2] + 1) % 256


def features(case):
    """Names of the draws a case holds, for picking seeds that cover all of them."""
    found = set()
    source = case["shots"].get("source", "external")
    found.add(f"source {source}")
    for words in case["programs"].values():
        entries = words.values() if isinstance(words, dict) else words
        for entry in entries:
            if entry[1] == "illegal":
                found.add("illegal opcode")
            elif entry[1] == "raw":
                opcode, operands = entry[2], entry[3]
                reserved = any(operands >> bit & 1 for bit in RESERVED_BITS.get(opcode, ()))
                if opcode == 7 and operands >> EXT_SUBOP_LSB != EXT_FEEDFORWARD:
                    found.add("illegal opcode")
                elif reserved or opcode in (4, 7) or opcode == 6 and operands >> ADVANCE_TABLE_BIT & 1:
                    found.add("illegal reserved")
                else:
                    found.add("illegal window")
            elif entry[1] == "feedforward":
                found.add("ff lookup")
            elif entry[1] == "advance_table":
                found.add("ff advance table")
            elif entry[1] == "measure":
                if "lru" in entry[3:]:
                    found.add("lru reset" if entry[3] == "reset" else "lru plain")
                if "deplete" in entry[3:]:
                    found.add("deplete reset" if entry[3] == "reset" else "deplete plain")
                    if entry[2] == MIN_WINDOW:
                        found.add("deplete burst")
                elif entry[2] in SHORT_LENGTHS:
                    found.add("short window")
                if "shelve" in entry[3:]:
                    found.add("shelve reset" if entry[3] == "reset" else "shelve plain")
            elif entry[1] == "count" and entry[4] == DEPTH - 2:
                found.add("illegal runoff")
    for q, draw in case["draw"].items():
        if draw.get("ambiguous") == 1.0:
            found.add("ambiguous only")
        elif draw.get("ambiguous"):
            found.add("ambiguous mixed")
        elif draw.get("leakage", 0) > 0.34:
            found.add("leaky qubit")
    error = "error_burst" in case["memory"]
    names = {command[3] for command in case.get("group_commands", [])}
    if error and "recover" in case["stream"]:
        found.add("stream error recovered")
        found.update(f"stream error with {name}" for name in names)
        if "patches" in case:
            found.add("stream error with halt")
    if error and "reset" in case:
        found.add("stream error with reset")
    if len(case.get("patches", [])) > 1:
        found.add("second halt")
    if case["stream"].get("pause"):
        found.add("stream pause")
    if "reset" in case:
        found.add("reset")
    if "watchdog" in case:
        found.add("watchdog")
    if any(not table["enable"] for table in case.get("feedforward", [])):
        found.add("ff disabled table")
    accesses = {}
    for entry in case.get("host", []):
        if str(entry[3]).startswith("FF_"):
            accesses.setdefault((entry[0], entry[4]), []).append(entry[3])
    for kinds in accesses.values():
        found.add("ff table session" if "FF_CTRL" in kinds or len(kinds) > 2 else "ff access near a lookup")
    if len(case["shots"].get("offsets", [])) > 1 and \
            min(b - a for a, b in zip(case["shots"]["offsets"], case["shots"]["offsets"][1:])) < 20:
        found.add("lost strobe")
    found.update(f"group {name}" for name in names)

    # Tracking
    for q, fields in case["qubits"].items():
        settings = fields.get("track")
        if "drift" in fields:
            found.add("drift tracked" if settings else "drift untracked")
        if not settings:
            continue
        found.add("track on" if settings["enable"] else "track written off")
        if settings["k"] in (0, 15):
            found.add(f"track k {settings['k']}")
        if settings["length"] not in measured_lengths_of(case, q):
            found.add("track other length")
        if any(settings["margins"]):
            found.add("track margins")
        if any(limit < 0x10000 for limit in settings["limit"]):
            found.add("track tight limit")
        if fields["threshold_shift"] < 8:
            found.add("track small shift")
    for entry in case.get("apply", []):
        found.add("track apply exact" if entry.get("exact") else "track apply loose")

    # Depletion
    for q, fields in case["qubits"].items():
        if fields.get("depletion_delay") in (0, DEPLETION_DELAY_MAX):
            found.add(f"depletion delay {fields['depletion_delay']}")
    for entry in case.get("host", []):
        if entry[2] in ("snap@", "track_status@"):
            found.add(entry[2].rstrip("@"))

    # Shelving
    for fields in case["qubits"].values():
        if fields.get("shelve_lead") in (SHELVE_LEAD_MIN, SHELVE_LEAD_MAX):
            found.add(f"shelve lead {fields['shelve_lead']}")
        if "shelve_map" in fields:
            found.add("shelve reset map" if tuple(fields["shelve_map"]) == RESET_MAP
                      else "shelve other map")

    # Trace averaging
    for words in case["programs"].values():
        for entry in program_words(words):
            if entry[1] == "measure" and "capture" in entry[3:]:
                found.add("trace capture reset" if entry[3] == "reset" else "trace capture plain")
                found.update(f"trace capture {flag}" for flag in ("lru", "shelve", "deplete", "bin")
                             if flag in entry[3:])
    settings = [entry[3] for entry in case.get("host", []) if entry[2] == "trace_ctrl@"]
    if settings:
        found.add("trace arm")
    for fields in settings:
        if fields["arm"] and fields["two_bins"]:
            found.add("trace two bins")
        if fields["arm"] and fields["skip"] & TRACE_STATE_CAUSE:
            found.add("trace skip state")
        if not fields["arm"]:
            found.add("trace disarm")
    if any(entry[2] == "rd@" and entry[3] in ("TRACE_I", "TRACE_Q") for entry in case.get("host", [])):
        found.add("trace window read")

    # Decoder port
    decoder = case.get("decoder", {})
    if not decoder.get("enable"):
        found.add("decoder off")
    elif decoder.get("mask") != 0xFFFF:
        found.add("decoder partial mask")
    ready = decoder.get("ready", {})
    if "low" in ready:
        found.add("decoder ready low spans")
    elif "percent" in ready:
        found.add("decoder ready random")
    return sorted(found)


def measured_lengths_of(case, qubit):
    words = case["programs"][qubit]
    entries = words.values() if isinstance(words, dict) else words
    lengths = {entry[2] for entry in entries if entry[1] == "measure"}
    if case["qubits"][qubit].get("herald"):
        lengths.add(case["qubits"][qubit]["herald_length"])
    return lengths


def tracking_outcomes(case):
    """What the model's tracking makes of a case, over every run: results of the tracking length
    and of others while tracking runs, moves, sets read, applied and dropped, alarms by kind,
    copies during the run and those that switch tracking, snapshots, and the decisions that
    differ from the drawn states."""
    phases, ends = model_phases(case)
    names = ("own length", "other length", "moved", "sets", "applied", "dropped", "host wins",
             *aq_track.ALARM_KINDS, "copies", "toggles", "snapshots", "spoiled", "k 0 moved",
             "k 15 moved")
    counts = dict.fromkeys(names, 0)
    for model, end in zip(phases, ends):
        for q, tracker in model.trackers.items():
            for result in tracker.results:
                if result.taken >= end:
                    continue
                settings = tracker.active.at(result.taken).track
                if tracker.running.at(result.taken) and result.state < aq_track.CLASSES \
                        and not result.adc_fault:
                    counts["own length" if result.length == settings.length else "other length"] += 1
                if result.moved:
                    counts["moved"] += 1
                    if settings.shift in (0, 15):
                        counts[f"k {settings.shift} moved"] += 1
            for tracked in tracker.sets:
                if tracked.read < end:
                    counts["sets"] += 1
                    if tracked.outcome in ("applied", "dropped", "host wins"):
                        counts[tracked.outcome] += 1
            for cycle, alarm in tracker.alarms:
                if cycle < end:
                    for kind, hit in zip(aq_track.ALARM_KINDS, alarm.kinds):
                        counts[kind] += hit
            # Copies after the set-up ones, which all come before the first strobe
            reloads = sorted(model.reloads[q], key=lambda reload: reload[0])
            for (_, before), (made, after) in zip(reloads, reloads[1:]):
                if model.strobe_cycles[0] < made < end:
                    counts["copies"] += 1
                    counts["toggles"] += before.track.enable != after.track.enable
        counts["snapshots"] += sum(1 for request in model.snap_requests if request["execute"] < end)
        counts["spoiled"] += sum(1 for w in model.windows
                                 if not w.abandoned and w.first < end and w.state != w.drawn)
    return counts


def model_phases(case):
    """The model's runs of a case, with the cycle at which each one ends: a global reset cuts the
    first run, and the second one runs from the reset on."""
    loaded = normalised(case)
    phases = [aq_tlm.simulate_checked(loaded)]
    ends = [1 << 40]
    if "reset" in case:
        cut = phases[0].strobe_cycles[case["reset"]["shot"]] + case["reset"]["offset"]
        phases.append(aq_tlm.simulate_checked(loaded, cut + case["reset"]["hold"] + 2))
        ends = [cut, 1 << 40]
    return phases, ends


def shelving_outcomes(case):
    """What the model makes of a case's shelving, over every run."""
    phases, ends = model_phases(case)
    return aq_shelve_corners.shelve_counts(phases, ends)


def short_outcomes(case):
    """What the model makes of a case's short windows and of its qubit with mixed outcomes, over
    every run: windows of 4 or 5 words with and without the depletion flag, the plain records
    deferred behind an LRU record, the short windows that another window of their feedline
    overlaps (there should be none) and the mixed qubit's decisions by class."""
    phases, ends = model_phases(case)
    per_feedline = int(case["build"].split("x")[1])
    mixed = [q for q, draw in case["draw"].items() if 0 < draw.get("ambiguous", 0) < 1]
    names = ("short plain", "short deplete", "deferred", "short met",
             *(f"mixed {state}" for state in STATES))
    counts = dict.fromkeys(names, 0)
    for model, end in zip(phases, ends):
        windows = [w for w in model.windows if w.first < end]
        for w in windows:
            if w.length < 8 and not w.herald:
                counts["short deplete" if w.deplete else "short plain"] += 1
                counts["short met"] += any(
                    o.qubit != w.qubit and o.qubit // per_feedline == w.qubit // per_feedline
                    and o.first <= w.last and w.first <= o.last for o in model.windows)
            if w.qubit in mixed and not w.abandoned:
                counts[f"mixed {STATES[w.state]}"] += 1
        counts["deferred"] += sum(
            1 for r in model.records if r.kind == aq_tlm.KIND_MEASURE and r.window and r.cycle < end
            and r.window.last + RESULT_LATENCY + 1 < r.cycle < r.window.last + FEEDBACK_LATENCY + 2)
    return counts


def trace_outcomes(case):
    """What the model's trace unit makes of a case, over every run: flagged windows by outcome,
    captured windows that are tainted or stopped (INVALID), DONE edges, TRACE_CTRL writes by
    kind and the reason of each refusal, and reads of the registers and of the sums, taken or
    refused, with the entries read back at the end."""
    phases, ends = model_phases(case)
    names = ("flagged", "captured", "skipped", "mismatch", "ignored", "tainted", "invalid", "done",
             "arms", "arms refused armed", "arms refused busy", "arms refused settings", "disarms",
             "disarms refused busy", "register reads", "sum reads", "sum reads refused busy",
             "sum reads refused armed", "sum reads refused invalid", "final sum reads")
    counts = dict.fromkeys(names, 0)
    for model, end in zip(phases, ends):
        unit = model.trace
        for _, cycle, outcome in unit.outcomes:
            if cycle < end:
                counts["flagged"] += 1
                counts["ignored" if outcome == "unseen" else outcome] += 1
        for captured in unit.captured:
            if captured.stop is not None and captured.stop < end:
                counts["invalid"] += 1
            elif captured.stop is None and captured.window.adc_fault and captured.last < end:
                counts["tainted"] += 1
        counts["done"] += sum(1 for cycle in unit.done_edges if cycle < end)
        for access in unit.accesses:
            if access.start is None or access.start >= end:
                continue
            refused = access.seen_resp != aq_trace.RESP_OKAY
            if access.op == "wr" and access.name == "TRACE_CTRL":
                state = unit.at(access.start + aq_trace.SAMPLE)
                if not aq_trace.Settings.unpack(access.value).arm:
                    counts["disarms refused busy" if refused else "disarms"] += 1
                elif not refused:
                    counts["arms"] += 1
                else:
                    reason = "busy" if state.busy else "armed" if state.settings.arm else "settings"
                    counts[f"arms refused {reason}"] += 1
            elif access.op == "rd" and access.name in ("TRACE_I", "TRACE_Q"):
                state = unit.at(access.start + aq_trace.DECIDE)
                if not refused:
                    counts["sum reads"] += 1
                elif state.busy:
                    counts["sum reads refused busy"] += 1
                elif state.settings.arm and not state.done:
                    counts["sum reads refused armed"] += 1
                else:
                    counts["sum reads refused invalid"] += 1
            elif access.op == "rd":
                counts["register reads"] += 1
    final = phases[-1].trace.final
    if phases[-1].trace.host and final:
        counts["final sum reads"] = sum(2 * min(max(b[1] + 1, 1), aq_trace.ENTRIES)
                                        for b in final.bins)
    return counts


def second_halt_outcomes(case):
    """What the model makes of a case's second halt, over every run: the gap between the two
    illegal words, the restart command's pulse against the first halt h, and whether the group is
    still halted after it or the restart took. A member that took the shot's strobe late moves
    its word, so such halts are counted apart."""
    names = ("second halts", "gap 0", "gap 1", "gap 2", "restart h-1", "restart h", "restart h+1",
             "restart elsewhere", "halt kept", "restart taken", "late strobe")
    counts = dict.fromkeys(names, 0)
    patches = case.get("patches", [])
    if len(patches) < 2:
        return counts
    first, second = patches[:2]
    shot = first[0] - 1
    group = case["qubits"][first[2]]["group"]
    command = next((c for c in case.get("group_commands", []) if c[0] == shot and c[2] == group),
                   None)
    if command is None:
        return counts
    phases, ends = model_phases(case)
    for model, end in zip(phases, ends):
        strobe = model.strobe_cycles[shot]
        halts = [cycle for cycle, lane, _, _ in model.halts
                 if case["qubits"][lane]["group"] == group and cycle >= strobe]
        if not halts or min(halts) >= end:
            continue
        h = min(halts)
        pulse = strobe + command[1] + 3
        counts["second halts"] += 1
        counts[f"gap {second[4][0] - first[4][0]}"] += 1
        counts[{-1: "restart h-1", 0: "restart h", 1: "restart h+1"}.get(pulse - h,
                                                                          "restart elsewhere")] += 1
        held = model.groups[group].status_in(pulse + 2 * STATUS_READ_GAP)[1]
        counts["halt kept" if held else "restart taken"] += 1
        counts["late strobe"] += any((q, strobe) not in model.shot_starts for q in (first[2], second[2]))
    return counts


def depletion_outcomes(case):
    """What the model's readout channels make of a case, over every run: windows with the flag by
    kind, triggers at the port, dropped by a low ready or let out by a flush in their port cycle,
    triggers that a flush cancelled after their window's last word or before it, the flushes that
    cancelled a pending trigger, shot ends that waited for a trigger's fault report, triggers at
    delays 0 and 255, and the most triggers of one qubit pending at once."""
    phases, ends = model_phases(case)
    names = ("plain", "first", "herald", "triggers", "dropped", "flush cycle", "cancelled",
             "abandoned", "halts pending", "drains", "delay 0", "delay 255", "most pending")
    counts = dict.fromkeys(names, 0)
    for model, end in zip(phases, ends):
        windows = [w for w in model.windows if w.deplete and w.first < end]
        triggers = [t for t in model.depletions if t.port < end]
        for w in windows:
            counts["herald" if w.herald else "first" if w.reset_first else "plain"] += 1
        counts["triggers"] += len(triggers)
        counts["dropped"] += sum(1 for t in triggers if not t.taken)
        counts["flush cycle"] += sum(1 for t in triggers if t.unreported)
        for t in triggers:
            delay = t.port - t.window.last
            if delay in (0, DEPLETION_DELAY_MAX):
                counts[f"delay {delay}"] += 1

        met = set()
        for w, cycle in aq_depletion_corners.cancelled(model, end):
            if w.last < cycle:
                counts["cancelled"] += 1
                met.add((w.qubit, cycle))
            else:
                counts["abandoned"] += 1
        counts["halts pending"] += len(met)

        ports = {(t.qubit, t.port + 3) for t in triggers}
        counts["drains"] += sum(1 for q, cycle in model.shot_ends if (q, cycle) in ports and cycle < end)
        for q in range(model.count):
            own = [t for t in triggers if t.qubit == q]
            most = max((sum(1 for t in own if t.window.last < cycle <= t.port)
                        for cycle in {t.port for t in own}), default=0)
            counts["most pending"] = max(counts["most pending"], most)
    return counts


def write_case(case, path):
    lines = [f"# Random case of seed {case['seed']}, from aq_random.py"]
    text = yaml.safe_dump(case, default_flow_style=None, sort_keys=False, width=100)
    pathlib.Path(path).write_text("\n".join(lines) + "\n" + text)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--build", choices=("2x8", "1x4"),
                        help="build to write for, by default 1x4 for odd seeds and 2x8 for even")
    parser.add_argument("--out", help="case file to write")
    parser.add_argument("--features", action="store_true", help="list the draws of the case")
    parser.add_argument("--tracking", action="store_true",
                        help="run the model on the case and count what its tracking does")
    parser.add_argument("--depletion", action="store_true",
                        help="run the model on the case and count what its readout channels do")
    parser.add_argument("--shelving", action="store_true",
                        help="run the model on the case and count its shelving events")
    parser.add_argument("--short", action="store_true",
                        help="run the model on the case and count its short windows, deferred "
                             "records and the mixed qubit's classes")
    parser.add_argument("--trace", action="store_true",
                        help="run the model on the case and count what its trace unit does")
    parser.add_argument("--halts", action="store_true",
                        help="run the model on the case and count its second halts by gap, by the "
                             "restart's cycle against the first halt and by outcome")
    args = parser.parse_args(argv)
    if args.features:
        print(f"{args.seed}: " + ", ".join(features(generate(args.seed, args.build))))
        return 0
    if args.tracking or args.depletion or args.shelving or args.short or args.trace or args.halts:
        case = generate(args.seed, args.build)
        if args.halts:
            counts = second_halt_outcomes(case)
        elif args.trace:
            counts = trace_outcomes(case)
        elif args.short:
            counts = short_outcomes(case)
        elif args.shelving:
            counts = shelving_outcomes(case)
        else:
            counts = tracking_outcomes(case) if args.tracking else depletion_outcomes(case)
        print(f"{args.seed}: " + ", ".join(f"{name} {count}" for name, count in counts.items()))
        return 0
    if not args.out:
        parser.error("--out is needed to write a case")
    path = pathlib.Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    write_case(generate(args.seed, args.build), path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
