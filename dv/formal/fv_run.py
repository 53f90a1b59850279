#!/usr/bin/env python3
"""Run the formal proofs of dv/formal and their deliberate test bugs, and print the result table."""

import argparse
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

PKG = "rtl/pkg/aq_pkg.sv"
ENGINE = [
    "rtl/ctrl/aq_engine_inflight.sv",
    "rtl/ctrl/aq_engine_records.sv",
    "rtl/ctrl/aq_reset_engine.sv",
]
STREAM = [
    "rtl/lib/aq_ram_1r1w.sv",
    "rtl/lib/aq_skid.sv",
    "rtl/models/fakeregfile_128x64.sv",
    "rtl/stream/aq_stream_arbiter.sv",
    "rtl/stream/aq_stream_stage.sv",
    "rtl/stream/aq_stream_drops.sv",
    "rtl/stream/aq_stream_format.sv",
    "rtl/stream/aq_stream_fifo.sv",
    "rtl/stream/aq_stream_writer.sv",
    "rtl/stream/aq_result_stream.sv",
]

# Each proof: harness files, sby file and task, and its deliberate test bugs, each in a copy of the
# RTL of its own. A bug replaces one exact piece of text that must occur once in its file.
PROPERTIES = {
    "group_bound": {
        "title": "1 group completion bound",
        "cover_title": "1 and 2 group",
        "sby": "group.sby",
        "task": "bound",
        "bug_task": "bound_bug",
        "files": [PKG] + ENGINE + ["rtl/ctrl/aq_group_ctrl.sv", "dv/formal/fv_member.sv",
                                   "dv/formal/fv_group.sv"],
        "bugs": [{
            "key": "herald_round",
            "file": "rtl/ctrl/aq_reset_engine.sv",
            "what": "herald rounds allowed up to limit + 1 instead of limit",
            "old": "assign rounds_left = attempts_q <= ATTEMPT_WIDTH'(cfg_i.retry_limit);",
            "new": "assign rounds_left = attempts_q <= ATTEMPT_WIDTH'(cfg_i.retry_limit) + 1'b1;",
        }, {
            "key": "lead_long",
            "file": "rtl/ctrl/aq_reset_engine.sv",
            "what": "a lead of 2 or more holds a shelved window one cycle too long",
            "old": "lead_wait_q <= cfg_i.shelve_lead - SHELVE_LEAD_WIDTH'(2);",
            "new": "lead_wait_q <= cfg_i.shelve_lead - SHELVE_LEAD_WIDTH'(1);",
        }],
    },
    "group_release": {
        "title": "2 release after the whole group",
        "sby": "group.sby",
        "task": "release",
        "bug_task": "release_bug",
        "files": [PKG] + ENGINE + ["rtl/ctrl/aq_group_ctrl.sv", "dv/formal/fv_member.sv",
                                   "dv/formal/fv_group.sv"],
        "bugs": [{
            "key": "any_arrival",
            "file": "rtl/ctrl/aq_group_ctrl.sv",
            "what": "a barrier opens when any member has arrived",
            "old": "assign all_arrived[g] = &(arrived | ~member_q[g]);",
            "new": "assign all_arrived[g] = |(arrived & member_q[g]);",
        }],
    },
    "discard": {
        "title": "3 discard bit",
        "sby": "discard.sby",
        "task": "prove",
        "bug_task": "bug",
        "package": ["path4"],
        "files": [PKG] + ENGINE + ["dv/formal/fv_member.sv", "dv/formal/fv_discard.sv"],
        "bugs": [{
            "key": "state_cause",
            "file": "rtl/ctrl/aq_engine_records.sv",
            "what": "a measure record leaves discard clear when state is its only cause",
            "old": "record_d.discard = causes_now != '0;",
            "new": "record_d.discard = (causes_now & ~cause_t'{state: 1'b1, default: 1'b0}) != '0;",
        }],
    },
    "stream_sequence": {
        "title": "4 contiguous sequence numbers",
        "sby": "stream_sequence.sby",
        "task": "prove",
        "files": [PKG] + STREAM + ["dv/formal/fv_stream_sequence.sv"],
        "package": ["fifo8"],
        "bugs": [{
            "key": "early_release",
            "file": "rtl/stream/aq_stream_writer.sv",
            "what": "the FIFO frees a burst's records on any response",
            "old": "assign release_o = advance;",
            "new": "assign release_o = response;",
        }],
    },
    "signal_path": {
        "title": "6 signal path latency",
        "sby": "signal_path.sby",
        "task": "prove",
        "bug_task": "bug",
        "files": [PKG, "rtl/adc/aq_adc_if.sv", "rtl/ddc/aq_nco_table.sv", "rtl/ddc/aq_nco.sv",
                  "rtl/ddc/aq_ddc_channel.sv", "rtl/ddc/aq_ddc_bank.sv", "rtl/lib/aq_ram_1p.sv",
                  "dv/formal/fv_kernel_ram.sv", "rtl/integ/aq_integrator_channel.sv",
                  "rtl/integ/aq_integrator.sv", "rtl/integ/aq_discriminator_channel.sv",
                  "rtl/integ/aq_discriminator.sv", "rtl/ctrl/aq_feedback.sv",
                  "dv/formal/fv_signal_path.sv"],
        "bugs": [{
            "key": "early_tags",
            "file": "rtl/ddc/aq_ddc_channel.sv",
            "what": "the down-converter passes its tags one cycle early",
            "old": "assign tag_o = tag_q[DDC_DEPTH-1];",
            "new": "assign tag_o = tag_q[DDC_DEPTH-2];",
        }],
    },
    "feedback_latency": {
        "title": "5 fixed feedback latency",
        "sby": "feedback_latency.sby",
        "task": "prove",
        "bug_task": "bug",
        "files": [PKG] + ENGINE + ["rtl/ctrl/aq_feedback.sv", "rtl/ctrl/aq_drive_if.sv",
                                   "rtl/ctrl/aq_readout_if.sv",
                                   "dv/formal/fv_feedback_latency.sv"],
        # covers in the order of the harness's REACH numbers, each shown by a run of its own
        "reach": ["c_depletion_herald", "c_depletion_dropped", "c_depletion_flush_port",
                  "c_depletion_two", "c_retry", "c_identity", "c_lru_retry", "c_lru_plain",
                  "c_lru_plain_identity", "c_shelved_pi", "c_shelved_retry", "c_herald_shelve",
                  "c_shelve_withheld", "c_shelve_cancelled", "c_shelve_request_error"],
        "bugs": [{
            "key": "excited_early",
            "file": "rtl/ctrl/aq_reset_engine.sv",
            "what": "an excited result raises the trigger one cycle early",
            "old": "      trig_valid_o <= (fire_q || shelve_fire) && !clear;",
            "new": "      trig_valid_o <= (fire_q || shelve_fire || (fire && result_excited)) && !clear;",
        }, {
            "key": "lru_slot_late",
            "file": "rtl/ctrl/aq_reset_engine.sv",
            "what": "a plain measure's LRU slot reaches the port one cycle late",
            "old": "      trig_valid_o <= (fire_q || shelve_fire) && !clear;",
            "new": "      trig_valid_o <= ((fire_q && !fire_slot_q) || shelve_fire || trig_slot_q) && !clear;",
        }, {
            "key": "depletion_late",
            "file": "rtl/ctrl/aq_readout_if.sv",
            "what": "a depletion trigger is placed one position too far into the delay line",
            "old": "assign line_insert = insert_q ? LineLength'(1) << insert_delay_q : '0;",
            "new": "assign line_insert = insert_q ? LineLength'(2) << insert_delay_q : '0;",
        }, {
            "key": "depletion_flush",
            "file": "rtl/ctrl/aq_readout_if.sv",
            "what": "a flush leaves the depletion triggers in the delay line",
            "old": "assign line_d = flush_i[q] ? '0 : line_shifted | line_insert;",
            "new": "assign line_d = line_shifted | line_insert;",
        }, {
            "key": "shelved_pi",
            "file": "rtl/ctrl/aq_reset_engine.sv",
            "what": "an excited result of a shelved window plays pi",
            "old": "fire_pulse = due_window.tag.shelved ? PULSE_SHELVED_PI : PULSE_PI;",
            "new": "fire_pulse = PULSE_PI;",
        }, {
            "key": "shelve_uncancelled",
            "file": "rtl/ctrl/aq_drive_if.sv",
            "what": "the drive channel ignores the engine's cancel of a herald's shelve",
            "old": "assign cancel = trig_cancel_i & stage_engine_q[CancelStage];",
            "new": "assign cancel = '0;",
        }],
    },
    "feedforward": {
        "title": "7 feedforward latency",
        "sby": "feedforward.sby",
        "task": "prove",
        "bug_task": "bug",
        "files": [PKG, "rtl/ctrl/aq_feedback.sv", "rtl/lib/aq_ram_1p.sv", "dv/formal/fv_entry_ram.sv",
                  "rtl/ctrl/aq_feedforward.sv", "rtl/ctrl/aq_drive_if.sv",
                  "dv/formal/fv_feedforward.sv"],
        "bugs": [{
            "key": "stale_shot",
            "file": "rtl/ctrl/aq_feedforward.sv",
            "what": "a lookup accepts a source entry of another shot",
            "old": "          && source_entry[s].shot == req_i[q].shot\n",
            "new": "",
        }, {
            "key": "play_early",
            "file": "rtl/ctrl/aq_drive_if.sv",
            "what": "a lane play leaves the delay line one cycle early",
            "old": "assign lane_valid = delay_valid_q[DelayStage] | ff_valid_i;",
            "new": "assign lane_valid = delay_valid_q[DelayStage-1] | ff_valid_i;",
        }],
    },
    "decoder_sequence": {
        "title": "9 decoder beat sequence",
        "sby": "decoder_sequence.sby",
        "task": "prove",
        "bug_task": "bug",
        "package": ["decoder_fifo8"],
        "files": [PKG, "rtl/stream/aq_stream_arbiter.sv", "rtl/stream/aq_stream_stage.sv",
                  "rtl/lib/aq_skid.sv", "rtl/stream/aq_decoder_port.sv",
                  "dv/formal/fv_decoder_sequence.sv"],
        "bugs": [{
            "key": "drop_unnumbered",
            "file": "rtl/stream/aq_decoder_port.sv",
            "what": "a drop is counted but takes no sequence number",
            "old": "seq_q <= seq_base + seq_t'(grant) + seq_t'(drop_count_q);",
            "new": "seq_q <= seq_base + seq_t'(grant);",
        }, {
            "key": "grant_no_pop",
            "file": "rtl/stream/aq_stream_stage.sv",
            "what": "the arbiter moves a queue's beat without popping it",
            "old": "assign pop = grant[q];",
            "new": "assign pop = 1'b0;",
        }],
    },
    "trace": {
        "title": "10 trace sums",
        "sby": "trace.sby",
        "task": "prove",
        "bug_task": "bug",
        "files": [PKG, "rtl/lib/aq_ram_1p.sv", "rtl/trace/aq_trace_adder.sv", "rtl/trace/aq_trace.sv",
                  "dv/props/aq_trace_props.sv", "dv/formal/fv_trace.sv"],
        "bugs": [{
            "key": "forward_sum_off",
            "file": "rtl/trace/aq_trace_adder.sv",
            "what": "a read ignores the word still being added",
            "old": "assign forward_add = add_q && group_word_q == read_word_q;",
            "new": "assign forward_add = 1'b0;",
        }, {
            "key": "forward_buffer_off",
            "file": "rtl/trace/aq_trace_adder.sv",
            "what": "a read ignores the word in the write buffer",
            "old": "assign forward_buffer = buffer_valid_q && buffer_word_q == read_word_q;",
            "new": "assign forward_buffer = 1'b0;",
        }, {
            "key": "buffer_dropped",
            "file": "rtl/trace/aq_trace_adder.sv",
            "what": "the write buffer drops the word it takes",
            "old": "buffer_valid_q <= move || (buffer_valid_q && !write_buffer);",
            "new": "buffer_valid_q <= 1'b0;",
        }],
    },
    "tracker": {
        "title": "8 tracked boundary sets",
        "sby": "tracker.sby",
        "task": "prove",
        "bug_task": "bug",
        "files": [PKG, "rtl/track/aq_track_update.sv", "rtl/track/aq_track_bisector.sv",
                  "rtl/track/aq_track_boundary.sv", "rtl/track/aq_track_qubit.sv",
                  "rtl/track/aq_tracker.sv", "dv/formal/fv_tracker.sv"],
        "bugs": [{
            "key": "stale_keep",
            "file": "rtl/track/aq_track_qubit.sv",
            "what": "a completed set is kept whatever generation it was read with",
            "old": "assign keep = done_i && done_generation_i == generation_q && !reload_i;",
            "new": "assign keep = done_i && !reload_i;",
        }, {
            "key": "reload_keeps",
            "file": "rtl/track/aq_track_qubit.sv",
            "what": "a reload leaves the pending set in place",
            "old": "      coef_d          = host_set_i;\n      pending_d       = 1'b0;\n",
            "new": "      coef_d          = host_set_i;\n",
        }, {
            "key": "apply_early",
            "file": "rtl/track/aq_track_qubit.sv",
            "what": "a pending set is applied one cycle after the shot start",
            "old": "assign apply = start_q[TRACK_APPLY_DELAY-1];",
            "new": "assign apply = start_q[TRACK_APPLY_DELAY-2];",
        }],
    },
}

# Depths of the sby files (@DEPTH:name@), as expressions over the constants of the package that
# the proof reads. FIRST_E0 is the earliest cycle after reset in which a reset's first window can
# have its last word on the port, and ROUND_MIN and ROUND_MAX are the shortest and longest herald
# rounds that the harnesses allow without shelving. LEAD_MAX is the longest shelve lead that they
# allow, which a shelved reset adds to its first window and to every round. A proof whose depth is a
# plain number does not depend on the package.
DEPTH_TERMS = {
    "FIRST_E0": "2 + ENGINE_REQ_DEPTH + WINDOW_LEAD + MIN_WINDOW - 1",
    "ROUND_MIN": "FEEDBACK_LATENCY + 1 + MIN_WINDOW",
    "ROUND_MAX": "FEEDBACK_LATENCY + 2 + MIN_WINDOW + 1",
    "LEAD_MAX": "SHELVE_LEAD_MIN + 1",
    "SIGNAL_WINDOW": "WINDOW_LEAD + MIN_WINDOW + 3 - 1 + RESULT_LATENCY",
}
DEPTHS = {
    # deadline of the latest E0 + (limit + 1) x R'_max + GROUP_MARGIN_LIMIT, limit 1, with the
    # longest shelved rounds
    "group_bound": "FIRST_E0 + LEAD_MAX + 2 * (ROUND_MAX + LEAD_MAX) + GROUP_MARGIN_LIMIT + 1 + 2",
    # release after two shelved herald rounds of the longest kind and a long first window
    "group_release": "FIRST_E0 + LEAD_MAX + 1 + 2 * (ROUND_MAX + LEAD_MAX) + RESULT_LATENCY"
                     " + ENGINE_LATENCY + BARRIER_LATENCY + 6",
    "group_cover": "FIRST_E0 + LEAD_MAX + 2 * (ROUND_MAX + LEAD_MAX) + GROUP_MARGIN_LIMIT + 1 + 7",
    # exhausted reset record with limit 1, after the last drive fault report, shelved with the
    # shortest lead
    "discard": "FIRST_E0 + 3 * SHELVE_LEAD_MIN + 2 * ROUND_MIN + RESULT_LATENCY + ENGINE_DEPTH"
               " + DRIVE_DEPTH + 2 + 1",
    "discard_cover": "FIRST_E0 + 3 * SHELVE_LEAD_MIN + 2 * ROUND_MIN + RESULT_LATENCY"
                     " + ENGINE_DEPTH + DRIVE_DEPTH + 2 + 14",
    # shelve of the second herald at the drive port, with the longest lead
    "feedback_latency": "FIRST_E0 + LEAD_MAX + FEEDBACK_LATENCY + ROUND_MIN + LEAD_MAX + 2 + 1",
    "feedback_latency_cover": "FIRST_E0 + LEAD_MAX + FEEDBACK_LATENCY + ROUND_MIN + LEAD_MAX + 2"
                              " + 9",
    # two of the longest windows in a row from the first cycle after reset
    "signal_path": "2 * SIGNAL_WINDOW + 2",
    # a hit on a result that entered the network in the first cycle, at the port and its report
    "feedforward": "1 + FEEDBACK_DEPTH + PLAY_LATENCY + 2",
    "feedforward_cover": "1 + FEEDBACK_DEPTH + PLAY_LATENCY + 2",
    # a reload that turns tracking on in the first cycle after reset, a read in the next, a reload
    # in the first cycle its set is pending, and an apply in the cycle after, seen on the
    # coefficients one cycle later
    "tracker": "2 + TRACK_SET_LATENCY + 4",
    "tracker_cover": "2 + TRACK_SET_LATENCY + 4",
    # the first beat taken after a drop, and for the covers a beat after two drops and a full FIFO
    # that holds the queues back
    "decoder_sequence": "10",
    "decoder_sequence_cover": "DECODER_FIFO_DEPTH + 5",
    # a first window tested in step 2, after an arm written in step 1, and a second one back to
    # back, both of the harness's longest (8 samples), BUSY through the last sample's step plus
    # TRACE_ADD_DEPTH, and a read of their sums decided in the next step and answered in the one
    # after
    "trace": "2 + 2 * 8 + TRACE_ADD_DEPTH + 2",
    "trace_cover": "2 + 2 * 8 + TRACE_ADD_DEPTH + 2",
    # induction lengths, long enough for every state that the helper invariants leave free to have
    # passed out of the pipelines
    "group_induction": "10",
    "discard_induction": "10",
    "feedback_latency_induction": "2",
    "signal_path_induction": "SIGNAL_WINDOW + 8",
    "feedforward_induction": "PLAY_LATENCY + 2",
    "tracker_induction": "2",
    "decoder_sequence_induction": "2",
    # the write buffer's backlog invariant rests on the spacing of group closes and reads, which
    # induction does not see at k = 4
    "trace_induction": "5",
}

# Package constants changed in the build folder's copy for some proofs
PACKAGE_EDITS = {
    "fifo8": ("localparam int unsigned RECORD_FIFO_DEPTH = 128;",
              "localparam int unsigned RECORD_FIFO_DEPTH = 8;"),
    "decoder_fifo8": ("localparam int unsigned DECODER_FIFO_DEPTH = 32;",
                      "localparam int unsigned DECODER_FIFO_DEPTH = 8;"),
    "path4": ("localparam int unsigned RESULT_LATENCY =\n"
              "      ADC_IF_DEPTH + DDC_DEPTH + INTEG_DEPTH + DISC_DEPTH + FEEDBACK_DEPTH;",
              "localparam int unsigned RESULT_LATENCY = 4;"),
}


def package_constants(text):
    """Integer constants of the package that are sums and products of numbers and earlier ones."""
    values = {}
    for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        expr = " ".join(expr.split())
        if not re.fullmatch(r"[\w\s+*/()-]+", expr):
            continue
        try:
            values[name] = eval(expr.replace("/", "//"), {"__builtins__": {}}, dict(values))
        except (NameError, SyntaxError):
            continue
    return values


def depth_of(name, package_text):
    values = package_constants(package_text)
    for term, expr in DEPTH_TERMS.items():
        values[term] = eval(expr, {"__builtins__": {}}, dict(values))
    return eval(DEPTHS[name], {"__builtins__": {}}, values)


def replace_once(text, old, new, where):
    if text.count(old) != 1:
        raise SystemExit(f"{where}: expected exactly one occurrence of {old!r}")
    return text.replace(old, new)


def sby_options(sby_text, task):
    """Mode, depth and engine of one task, read from the sby file."""
    mode, depth, engine = None, None, None
    section = None
    for line in sby_text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if ":" in line.split(" ")[0]:
            tag, line = line.split(":", 1)
            if tag != task:
                continue
            line = line.strip()
        if section == "[options]" and line.startswith("mode "):
            mode = line.split()[1]
        if section == "[options]" and line.startswith("depth "):
            depth = int(line.split()[1])
        if section == "[engines]" and line:
            engine = line
    return mode, depth, engine


def prepare(name, work, bug, reach=0):
    prop = PROPERTIES[name]
    if work.exists():
        shutil.rmtree(work)
    (work / "rtl").mkdir(parents=True)
    files = []
    package_text = (ROOT / PKG).read_text()
    for rel in prop["files"]:
        path = ROOT / rel
        text = None
        if rel == PKG and prop.get("package"):
            text = path.read_text()
            for edit in prop["package"]:
                text = replace_once(text, *PACKAGE_EDITS[edit], rel)
            package_text = text
        if bug and rel == bug["file"]:
            text = replace_once(text or path.read_text(), bug["old"], bug["new"], rel)
        if text is not None:
            path = work / "rtl" / pathlib.Path(rel).name
            path.write_text(text)
        files.append(str(path))
    (work / "files.f").write_text("\n".join(files) + "\n")
    sby = (ROOT / "dv/formal" / prop["sby"]).read_text().replace("@INCLUDE@", str(ROOT / "rtl/include"))
    sby = re.sub(r"@DEPTH:(\w+)@", lambda m: str(depth_of(m.group(1), package_text)), sby)
    sby = sby.replace("@REACH@", str(reach))
    (work / prop["sby"]).write_text(sby)
    return sby


def work_name(name, bug=None, cover=False, reach=None):
    if bug:
        return f"{name}-bug-{bug['key']}"
    if reach:
        return f"{name}-reach-{reach}"
    return name + ("-cover" if cover else "")


def cover_steps(log_text, task_mode, reach):
    """Covers reached, with their step and the engine's time, and covers left unreached.

    A cover run lists its covers in the summary. A reach run passes only if the one assertion that
    fails is the cover's own, and its step is the first in which the cover holds.
    """
    reached, unreached = {}, []
    if reach:
        failed = re.findall(r"summary:\s+failed assertion \S+?\.(\w+) at .* step (\d+)", log_text)
        for name, step in failed:
            if name == reach + "_reach":
                reached[reach] = {"step": int(step)}
            else:
                unreached.append(name)
        if not reached:
            unreached.append(reach)
        return reached, unreached
    for elapsed, step, name in re.findall(
            r"##\s+(\d+:\d+:\d+)\s+Reached cover statement in step (\d+) at \S+: (\w+)", log_text):
        hours, minutes, seconds = (int(x) for x in elapsed.split(":"))
        reached[name] = {"step": int(step), "seconds": hours * 3600 + minutes * 60 + seconds}
    summary = re.findall(r"summary:\s+reached cover statement \S+?\.(\w+) at .* step (\d+)",
                         log_text)
    for name, step in summary:
        reached.setdefault(name, {})["step"] = int(step)
    in_list = False
    for line in log_text.splitlines():
        if "summary: unreached cover statements:" in line:
            in_list = True
            continue
        match = re.search(r"summary:\s+\S+?\.(\w+) at ", line)
        if in_list and match:
            unreached.append(match.group(1))
        else:
            in_list = False
    return reached, unreached


def run(name, build, timeout, bug=None, cover=False, reach=None):
    """Run one proof, one of its bugs (a dict of PROPERTIES), its covers or one reach run."""
    prop = PROPERTIES[name]
    if reach:
        task = "reach"
    elif cover:
        task = "cover"
    else:
        task = prop.get("bug_task", prop["task"]) if bug else prop["task"]
    work = pathlib.Path(build).resolve() / work_name(name, bug, cover, reach)
    sby = prepare(name, work, bug, prop["reach"].index(reach) + 1 if reach else 0)
    mode, depth, engine = sby_options(sby, task)
    start = time.time()
    log = work / "sby.log"
    # sby runs in a session of its own, so a timeout also ends the solvers it started
    with open(log, "w") as out:
        proc = subprocess.Popen(["sby", "-f", prop["sby"], task], cwd=work, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=timeout)
            status_file = work / (pathlib.Path(prop["sby"]).stem + "_" + task) / "status"
            status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            status = "TIMEOUT"
    elapsed = time.time() - start
    if mode == "prove":
        kind = f"k-induction, k = {depth} ({engine})" if engine.startswith("smtbmc") \
            else f"induction ({engine})"
    else:
        kind = f"{'cover' if mode == 'cover' else 'bounded'} ({engine})"
    if cover or reach:
        reached, unreached = cover_steps(log.read_text(errors="replace"), mode, reach)
        # a reach run passes when its cover's negation fails, and nothing else does
        if reach:
            status = "PASS" if status == "FAIL" and not unreached else \
                "UNREACHED" if status == "PASS" else status
            kind = f"reach ({engine})"
    result = {
        "name": name,
        "title": prop["title"],
        "status": status,
        "kind": kind,
        "depth": "unbounded" if mode == "prove" else str(depth),
        "seconds": round(elapsed),
        "bug": bug["what"] if bug else "",
    }
    if cover or reach:
        result["reached"] = reached
        result["unreached"] = unreached
    (work / "result.json").write_text(json.dumps(result))
    return result


def table(names, build, bug):
    failed = False
    rows = [("property", "result", "bug" if bug else "kind", "kind" if bug else "depth", "time")]
    runs = [(name, b) for name in names for b in PROPERTIES[name]["bugs"]] if bug \
        else [(name, None) for name in names]
    for name, which in runs:
        path = pathlib.Path(build) / work_name(name, which) / "result.json"
        if not path.exists():
            what = which["what"] if which else ""
            rows.append((PROPERTIES[name]["title"], "NOT RUN", what, "", ""))
            failed = True
            continue
        result = json.loads(path.read_text())
        if bug:
            # a deliberate test bug must make its proof fail with a trace
            verdict = "caught" if result["status"] == "FAIL" else "MISSED " + result["status"]
            failed |= result["status"] != "FAIL"
            rows.append((result["title"], verdict, result["bug"], result["kind"],
                         f"{result['seconds']} s"))
        else:
            failed |= result["status"] != "PASS"
            rows.append((result["title"], result["status"], result["kind"], result["depth"],
                         f"{result['seconds']} s"))
    widths = [max(len(row[i]) for row in rows) for i in range(5)]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


def cover_table(names, build):
    failed = False
    rows = [("harness", "cover", "step", "time", "run", "result")]
    for name in names:
        prop = PROPERTIES[name]
        title = prop.get("cover_title", prop["title"])
        for reach in prop.get("reach", [None]):
            path = pathlib.Path(build) / work_name(name, None, True, reach) / "result.json"
            if not path.exists():
                rows.append((title, reach or "", "", "", "", "NOT RUN"))
                failed = True
                continue
            result = json.loads(path.read_text())
            if "reached" not in result:
                rows.append((title, reach or "", "", "", "", "NO STEPS"))
                failed = True
                continue
            failed |= result["status"] != "PASS"
            run_time = f"{result['seconds']} s"
            covers = sorted(result["reached"].items(), key=lambda item: item[1].get("step", 0))
            for cover, where in covers:
                seconds = where.get("seconds", result["seconds"])
                rows.append((title, cover, str(where.get("step", "")), f"{seconds} s", run_time,
                             "reached"))
            for cover in result["unreached"]:
                rows.append((title, cover, "", "", run_time, "UNREACHED"))
            if result["status"] != "PASS" and not result["unreached"]:
                rows.append((title, reach or "(rest)", "", "", run_time, result["status"]))
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action",
                        choices=["prove", "bug", "cover", "table", "bug-table", "cover-table"])
    parser.add_argument("names", nargs="+", choices=sorted(PROPERTIES))
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.action in ("prove", "bug"):
        for name in args.names:
            for bug in PROPERTIES[name]["bugs"] if args.action == "bug" else [None]:
                result = run(name, args.build, args.timeout, bug)
                what = f" ({bug['what']})" if bug else ""
                print(f"{result['title']}{what}: {result['status']} in {result['seconds']} s")
        return 0
    if args.action == "cover":
        # every cover statement of the harness must be reached within the cover depth
        status = 0
        for name in args.names:
            title = PROPERTIES[name].get("cover_title", PROPERTIES[name]["title"])
            for reach in PROPERTIES[name].get("reach", [None]):
                result = run(name, args.build, args.timeout, cover=not reach, reach=reach)
                what = f"{reach}" if reach else "covers"
                print(f"{title} {what}: {result['status']} within depth {result['depth']}, "
                      f"{result['seconds']} s")
                status |= result["status"] != "PASS"
        return status
    if args.action == "cover-table":
        return cover_table(args.names, args.build)
    return table(args.names, args.build, args.action == "bug-table")


if __name__ == "__main__":
    sys.exit(main())
