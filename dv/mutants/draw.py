#!/usr/bin/env python3
"""Draw the RTL lines of the mutant table and pick one fault for each.

The draw reads the RTL as committed at --rev, so that it can be repeated from the table's own
commit. Every logic line of rtl/**/*.sv is a candidate, except:

- files under rtl/models/, the packages (rtl/pkg/aq_pkg.sv, rtl/regs/aq_reg_pkg.sv) and the
  generated NCO table (rtl/ddc/aq_nco_table.sv),
- comments and blank lines,
- declarations (logic, wire, typedef, parameter, localparam, genvar, user types ending in _t,
  function headers) and the module's parameter and port lists,
- instances with their parameter and port connections,
- assertions: the `AQ_ASSERT*, `AQ_STATIC_ASSERT and `AQ_COVER macros, property and sequence
  blocks, and everything inside `ifdef AQ_ASSERTIONS_ON,
- generate constructs (for (genvar ...) and an if or else that opens a g_ block), which shape
  the hardware at elaboration and are no logic line,
- the reset test of a register process (if (!rst_ni)), whose inversion only holds the block in
  reset, and the sinks of unused signals (assign unused_*),
- lines that no operator of FAULT_OPERATORS applies to (begin, end, case labels, headers).

The lines left are assignments, if and for headers, returns and the continuation lines of a
multi-line expression. They fall into two pools by file (CONTROL_FILES, the rest is datapath), and
each pool is listed sorted by file and line and drawn with

    shuf -n 15 --random-source=<(openssl enc -aes-256-ctr -pass pass:1 -nosalt -pbkdf2 </dev/zero)

with seed 1. The seed is stretched into a key stream because a constant source such as
<(yes 1) makes shuf pick neighbouring lines at the start of the list.

Row k of the table (control rows first, each pool in file and line order) takes its fault from
FAULT_OPERATORS, starting at position k modulo the list's length and going on to the first
operator that applies to the line. Inside a line an operator acts on its first match, and only
off_by_one reaches into bit selects (when the line has no other constant).

The table is written once. Later draws add rows with --add and a new seed, and never change or
remove the rows already there. A later draw can be aimed at the files that earlier draws missed:
--files keeps the candidate lines of the named files, and --changed-since REV adds every candidate
line that changed between REV and --rev. The draw line in the table's header records both.
Two draws made at the same time on different branches keep their row numbers apart with --first,
which starts the new rows past the numbers that the other draw takes, and their lines apart with
--within, which keeps only the lines of the files named.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

SEED = "1"
PER_POOL = 15
TABLE = Path("dv/mutants/table.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "unit", "pool", "operator", "test", "result", "reason"]

EXCLUDED = [
    re.compile(r"^rtl/models/"),
    re.compile(r"^rtl/pkg/aq_pkg\.sv$"),
    re.compile(r"^rtl/regs/aq_reg_pkg\.sv$"),
    re.compile(r"^rtl/ddc/aq_nco_table\.sv$"),
]

# FSMs, handshakes, counters, arbiters, the reset engine, lane and group decisions
CONTROL_FILES = {
    "rtl/ctrl/aq_drive_if.sv",
    "rtl/ctrl/aq_readout_if.sv",
    "rtl/ctrl/aq_engine_inflight.sv",
    "rtl/ctrl/aq_engine_records.sv",
    "rtl/ctrl/aq_feedback.sv",
    "rtl/ctrl/aq_group_ctrl.sv",
    "rtl/ctrl/aq_reset_engine.sv",
    "rtl/ctrl/aq_seq_fetch.sv",
    "rtl/ctrl/aq_seq_lane.sv",
    "rtl/ctrl/aq_seq_decode.sv",
    "rtl/ctrl/aq_seq_shot.sv",
    "rtl/ctrl/aq_timebase.sv",
    "rtl/stream/aq_decoder_port.sv",
    "rtl/stream/aq_result_stream.sv",
    "rtl/stream/aq_stream_arbiter.sv",
    "rtl/stream/aq_stream_drops.sv",
    "rtl/stream/aq_stream_fifo.sv",
    "rtl/stream/aq_stream_stage.sv",
    "rtl/stream/aq_stream_writer.sv",
    "rtl/regs/aq_regs_axi.sv",
    "rtl/regs/aq_regs_ff.sv",
    "rtl/regs/aq_regs_global.sv",
    "rtl/regs/aq_regs_qubit.sv",
    "rtl/regs/aq_regs_ram.sv",
    "rtl/regs/aq_regs_trace.sv",
    "rtl/track/aq_tracker.sv",
    "rtl/track/aq_track_boundary.sv",
    "rtl/track/aq_track_qubit.sv",
    "rtl/trace/aq_trace.sv",
}

# Test meant to catch a fault in each file: the unit test that holds the module, else a top case
TESTS = {
    "rtl/adc/aq_adc_if.sv": "test-top-plain_all-sim",
    "rtl/ctrl/aq_drive_if.sv": "test-top-drive_not_ready-sim",
    "rtl/ctrl/aq_readout_if.sv": "test-top-depl_halt-sim",
    "rtl/ctrl/aq_engine_inflight.sv": "test-top-cond_reset-sim",
    "rtl/ctrl/aq_engine_records.sv": "test-top-cond_reset-sim",
    "rtl/ctrl/aq_feedback.sv": "test-feedback-sim",
    "rtl/ctrl/aq_feedforward.sv": "test-feedforward-sim",
    "rtl/ctrl/aq_group_ctrl.sv": "test-top-group_barrier-sim",
    "rtl/ctrl/aq_reset_engine.sv": "test-top-cond_reset-sim",
    "rtl/ctrl/aq_seq_fetch.sv": "test-lane-sim",
    "rtl/ctrl/aq_seq_lane.sv": "test-lane-sim",
    "rtl/ctrl/aq_seq_decode.sv": "test-lane-sim",
    "rtl/ctrl/aq_seq_shot.sv": "test-lane-sim",
    "rtl/ctrl/aq_timebase.sv": "test-lane-sim",
    "rtl/ddc/aq_ddc_bank.sv": "test-top-accuracy_top-sim",
    "rtl/ddc/aq_ddc_channel.sv": "test-top-accuracy_top-sim",
    "rtl/ddc/aq_nco.sv": "test-nco-sim",
    "rtl/integ/aq_discriminator.sv": "test-accuracy-sim",
    "rtl/integ/aq_discriminator_channel.sv": "test-accuracy-sim",
    "rtl/integ/aq_integrator.sv": "test-accuracy-sim",
    "rtl/integ/aq_integrator_channel.sv": "test-accuracy-sim",
    "rtl/lib/aq_ram_1p.sv": "test-accuracy-sim",
    "rtl/lib/aq_ram_1r1w.sv": "test-stream-sim",
    "rtl/lib/aq_rst_sync.sv": "test-top-plain_all-sim",
    "rtl/lib/aq_skid.sv": "test-stream-sim",
    "rtl/stream/aq_decoder_port.sv": "test-decoder-sim",
    "rtl/top/aq_qcu.sv": "test-top-plain_all-sim",
    "rtl/trace/aq_trace.sv": "test-trace-sim",
    "rtl/trace/aq_trace_adder.sv": "test-trace-sim",
}
TEST_BY_FOLDER = {
    "rtl/regs/": "test-regs-sim",
    "rtl/stream/": "test-stream-sim",
    "rtl/track/": "test-tracker-sim",
}

FAULT_OPERATORS = ["invert_condition", "swap_operator", "off_by_one", "dropped_term", "stuck_value"]

SWAPS = {
    "==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
    "&&": "||", "||": "&&", "&": "|", "|": "&", "^": "&", "+": "-", "-": "+",
    "<<": ">>", ">>": "<<", ">>>": ">>",
}
PRECEDENCE = {
    "||": 1, "&&": 2, "|": 3, "^": 4, "&": 5, "==": 6, "!=": 6, "===": 6, "!==": 6,
    "<": 7, "<=": 7, ">": 7, ">=": 7, "<<": 8, ">>": 8, ">>>": 8, "<<<": 8,
    "+": 9, "-": 9, "*": 10, "/": 10, "%": 10,
}
DROPPABLE = {"&&", "||", "&", "|", "^", "+", "-"}

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|shortint|longint|localparam|parameter|typedef"
    r"|genvar|input|output|inout|import|struct|enum|union|function|task|automatic|\w+_t\b)"
)
INSTANCE = re.compile(r"^\s*(aq_\w+|fakeram\w*|fakeregfile\w*)\s*(#|\w+\s*\()")
ASSERTION = re.compile(r"^\s*(`AQ_|assert\b|assume\b|cover\b|\w+\s*:\s*(assert|assume|cover)\b)")
STATEMENT = re.compile(r"^\s*(end\s+)?(else\s+)?(if|for|assign|return)\b|(<=|[^=!<>]=[^=])")
GENERATE = re.compile(r"\bgenvar\b|begin\s*:\s*g_\w*\s*$")
RESET_TEST = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\w*\s*\)")
UNUSED = re.compile(r"^\s*assign\s+unused\w*\s*=")

TOKEN = re.compile(
    r"\s+|(?P<num>\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+(?:\.\d+)?)"
    r"|(?P<id>[$`]?[A-Za-z_][\w$]*)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+\+|--|\+:|-:|::|->|[-+*/%&|^~!<>=?:;,.#@'(){}\[\]])"
)


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            tokens.append(("other", text[position], position, position + 1))
            position += 1
            continue
        if match.lastgroup:
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Return the lines with comments blanked, keeping the numbering."""
    stripped = []
    in_block = False
    for line in lines:
        out = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            else:
                out += line[index]
                index += 1
        stripped.append(out.rstrip())
    return stripped


def depth_change(text):
    return text.count("(") + text.count("[") + text.count("{") - text.count(")") - text.count("]") - text.count("}")


def logic_lines(text):
    """Yield (line number, kind) for every candidate line of one file."""
    code = strip_comments(text.splitlines())
    skip_until_semicolon = False
    skip_depth = 0
    skip_balanced = False
    ifdef_stack = []
    in_header = False
    in_block = None
    continuing = False
    for number, line in enumerate(code, start=1):
        bare = line.strip()
        if not bare:
            continue

        # preprocessor regions: assertions only
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", bare)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                ifdef_stack.append(name == "AQ_ASSERTIONS_ON" and word == "ifdef")
            elif word == "endif" and ifdef_stack:
                ifdef_stack.pop()
            elif word in ("else", "elsif") and ifdef_stack:
                ifdef_stack[-1] = False
            continue
        if any(ifdef_stack):
            continue
        if bare.startswith("`include") or bare.startswith("`define"):
            continue

        # property and sequence blocks
        if in_block:
            if re.match(r"end" + in_block + r"\b", bare):
                in_block = None
            continue
        block = re.match(r"(property|sequence)\b", bare)
        if block:
            in_block = block.group(1)
            continue

        # multi-line regions that are skipped whole
        if skip_balanced:
            skip_depth += depth_change(bare)
            if skip_depth <= 0:
                skip_balanced = False
            continue
        if skip_until_semicolon:
            skip_depth += depth_change(bare)
            if skip_depth <= 0 and bare.endswith(";"):
                skip_until_semicolon = False
            continue
        if in_header:
            skip_depth += depth_change(bare)
            if skip_depth <= 0 and bare.endswith(";"):
                in_header = False
            continue
        if re.match(r"module\b", bare):
            in_header = not bare.endswith(";")
            skip_depth = depth_change(bare)
            continue
        if ASSERTION.match(bare):
            skip_depth = depth_change(bare)
            skip_balanced = skip_depth > 0
            continuing = False
            continue
        if INSTANCE.match(bare) or DECLARATION.match(bare):
            skip_depth = depth_change(bare)
            skip_until_semicolon = not (skip_depth <= 0 and bare.endswith(";"))
            continuing = False
            continue
        if re.match(r"\.\w+\s*\(", bare):
            continue

        if not continuing and (GENERATE.search(bare) or RESET_TEST.match(bare) or UNUSED.match(bare)):
            continue

        if continuing:
            kind = "continuation"
        elif STATEMENT.search(bare):
            kind = "statement"
        else:
            kind = None
        ends = bare.endswith(";") or bare.endswith("begin") or bare.endswith("end")
        if kind == "statement" and re.match(r"(end\s+)?(else\s+)?if\b", bare):
            ends = ends or depth_change(bare) == 0 and not bare.endswith("(")
        continuing = kind is not None and not ends
        if kind:
            yield number, kind, line


def expression_span(tokens, line, kind):
    """Return (start, end) token indices of the part of the line that faults may touch, and the
    condition span for invert_condition (or None)."""
    texts = [t[1] for t in tokens]
    condition = None
    if kind == "continuation":
        return (0, len(tokens)), None
    first = 0
    while first < len(texts) and texts[first] in ("end", "else"):
        first += 1
    if first < len(texts) and texts[first] in ("if", "for") and first + 1 < len(texts) and texts[first + 1] == "(":
        # the header only: a statement behind it on the same line is left alone
        depth = 0
        close = len(tokens)
        for index in range(first + 1, len(texts)):
            if texts[index] in ("(", "[", "{"):
                depth += 1
            elif texts[index] in (")", "]", "}"):
                depth -= 1
                if depth == 0:
                    close = index
                    if texts[first] == "if":
                        condition = (first + 2, index)
                    break
        return (first + 2, close), condition
    if first < len(texts) and texts[first] == "return":
        return (first + 1, len(tokens)), None
    if first < len(texts) and texts[first] == "assign":
        first += 1
    # assignment operator at depth 0
    depth = 0
    for index in range(first, len(texts)):
        text = texts[index]
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text in ("=", "<="):
            start = index + 1
            # ternary condition of the right-hand side
            inner = 0
            for look in range(start, len(texts)):
                if texts[look] in ("(", "[", "{"):
                    inner += 1
                elif texts[look] in (")", "]", "}"):
                    inner -= 1
                elif inner == 0 and texts[look] == "?":
                    condition = (start, look)
                    break
            return (start, len(tokens)), condition
    return (first, len(tokens)), None


def bracket_depths(tokens):
    depths = []
    depth = 0
    for token in tokens:
        if token[1] == "[":
            depth += 1
        depths.append(depth)
        if token[1] == "]":
            depth -= 1
    return depths


def is_binary(tokens, index, kind, span_start):
    if index == span_start and kind == "continuation" and index == 0:
        return True
    if index == 0:
        return False
    previous = tokens[index - 1]
    return previous[0] in ("id", "num") or previous[1] in (")", "]", "}")


def replace(line, start, end, text):
    return line[:start] + text + line[end:]


def op_invert_condition(line, tokens, span, condition, kind):
    if not condition or condition[1] <= condition[0]:
        return None
    start = tokens[condition[0]][2]
    end = tokens[condition[1] - 1][3]
    inner = line[start:end].strip()
    return replace(line, start, end, "!(" + inner + ")")


def binary_operators(tokens, span, kind, wanted):
    depths = bracket_depths(tokens)
    found = []
    for index in range(*span):
        if tokens[index][0] == "op" and tokens[index][1] in wanted and is_binary(tokens, index, kind, span[0]):
            found.append((depths[index] > 0, index))
    # index arithmetic inside bit selects is left to off_by_one
    return [index for inside, index in found if not inside]


def op_swap_operator(line, tokens, span, condition, kind):
    for index in binary_operators(tokens, span, kind, SWAPS):
        if tokens[index][1] == "<=" and index > 0 and kind == "statement" and index == span[0] - 1:
            continue
        return replace(line, tokens[index][2], tokens[index][3], SWAPS[tokens[index][1]])
    return None


def bump_literal(text):
    sized = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", text)
    if sized:
        width, signed, base, digits = sized.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = 2 ** int(width) if width else None
        new = value + 1 if limit is None or value + 1 < limit else value - 1
        formats = {2: "b", 8: "o", 10: "d", 16: "x"}
        digits_new = format(new, formats[radix])
        if radix == 2 and width:
            digits_new = digits_new.zfill(int(width))
        return f"{width}'{signed}{base}{digits_new}"
    if re.match(r"^\d+$", text):
        return str(int(text) + 1)
    return None


def op_off_by_one(line, tokens, span, condition, kind):
    depths = bracket_depths(tokens)
    candidates = []
    for index in range(*span):
        if tokens[index][0] != "num":
            continue
        # a width in front of a cast is no constant
        if index + 1 < len(tokens) and tokens[index + 1][1] == "'":
            continue
        new = bump_literal(tokens[index][1])
        if new is not None:
            candidates.append((depths[index] > 0, index, new))
    if not candidates:
        return None
    _, index, new = sorted(candidates)[0]
    return replace(line, tokens[index][2], tokens[index][3], new)


def op_dropped_term(line, tokens, span, condition, kind):
    texts = [t[1] for t in tokens]
    for index in binary_operators(tokens, span, kind, DROPPABLE):
        level = PRECEDENCE[texts[index]]
        depth = 0
        end = index + 1
        while end < span[1]:
            text = texts[end]
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                if depth == 0:
                    break
                depth -= 1
            elif depth == 0:
                if text in ("?", ":", ",", ";"):
                    break
                if tokens[end][0] == "op" and text in PRECEDENCE and is_binary(tokens, end, kind, span[0]):
                    if PRECEDENCE[text] <= level:
                        break
            end += 1
        if end == index + 1:
            continue
        start_char = tokens[index][2]
        end_char = tokens[end - 1][3]
        # keep the layout: take the space in front of the operator with the term
        while start_char > 0 and line[start_char - 1] == " " and line[:start_char].strip():
            start_char -= 1
        new = replace(line, start_char, end_char, "")
        if not new.strip():
            continue
        return new
    return None


def op_stuck_value(line, tokens, span, condition, kind):
    if kind != "statement" or not line.rstrip().endswith(";"):
        return None
    texts = [t[1] for t in tokens]
    if texts[0] in ("if", "for", "end", "else"):
        return None
    if span[0] == 0 or texts[span[0] - 1] not in ("=", "<="):
        return None
    if span[1] - span[0] < 2:
        return None
    start = tokens[span[0]][2]
    end = tokens[span[1] - 2][3]
    value = line[start:end].strip()
    stuck = "'1" if re.match(r"^(\d*'[bdh]0+|'0|0)$", value) else "'0"
    return replace(line, start, end, stuck)


OPERATORS = {
    "invert_condition": op_invert_condition,
    "swap_operator": op_swap_operator,
    "off_by_one": op_off_by_one,
    "dropped_term": op_dropped_term,
    "stuck_value": op_stuck_value,
}


def faults(line, kind):
    tokens = tokenize(line)
    span, condition = expression_span(tokens, line, kind)
    result = {}
    for name in FAULT_OPERATORS:
        new = OPERATORS[name](line, tokens, span, condition, kind)
        if new is not None and new != line:
            result[name] = new
    return result


def git(*args):
    return subprocess.run(["git", *args], check=True, capture_output=True, text=True).stdout


def candidates(rev):
    files = [f for f in git("ls-tree", "-r", "--name-only", rev, "rtl").split() if f.endswith(".sv")]
    files = [f for f in files if not any(p.search(f) for p in EXCLUDED)]
    pools = {"control": [], "datapath": []}
    for path in sorted(files):
        text = git("show", f"{rev}:{path}")
        pool = "control" if path in CONTROL_FILES else "datapath"
        for number, kind, line in logic_lines(text):
            options = faults(line, kind)
            if options:
                pools[pool].append((path, number, kind, line, options))
    return pools


def changed_lines(since, rev):
    """Lines of rev that a diff against since shows as added or changed, as (path, number)."""
    changed = set()
    path = None
    for line in git("diff", "-U0", since, rev, "--", "rtl").splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            start = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            changed.update((path, number) for number in range(start, start + count))
    return changed


def focus(pools, files, since, rev):
    """Keep the candidates of the named files and the lines changed since a commit."""
    changed = changed_lines(since, rev) if since else set()
    missing = [f for f in files if not any(e[0] == f for entries in pools.values() for e in entries)]
    if missing:
        sys.exit(f"no candidate lines in {', '.join(missing)}")
    return {pool: [e for e in entries if e[0] in files or (e[0], e[1]) in changed]
            for pool, entries in pools.items()}


def within(pools, files, rev):
    """Keep only the candidates of the named files."""
    present = set(git("ls-tree", "-r", "--name-only", rev, "rtl").split())
    missing = sorted(f for f in files if f not in present)
    if missing:
        sys.exit(f"no such file: {', '.join(missing)}")
    return {pool: [e for e in entries if e[0] in files] for pool, entries in pools.items()}


def shuf_command(count, seed):
    source = f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 </dev/zero 2>/dev/null"
    return f"shuf -n {count} --random-source=<({source})"


def draw(entries, count, seed):
    listing = "".join(f"{path}:{number}\n" for path, number, *_ in entries)
    command = shuf_command(count, seed)
    picked = subprocess.run(["bash", "-c", command], input=listing, check=True, capture_output=True,
                            text=True).stdout.split()
    keys = {f"{path}:{number}": entry for entry in entries for path, number in [entry[:2]]}
    return [keys[key] for key in picked]


def unit_of(path):
    return Path(path).stem.removeprefix("aq_")


def test_of(path):
    if path in TESTS:
        return TESTS[path]
    for folder, test in TEST_BY_FOLDER.items():
        if path.startswith(folder):
            return test
    raise SystemExit(f"no test for {path}")


def rows_for(picked, first_id, first_position):
    rows = []
    for offset, (path, number, kind, line, options) in enumerate(picked):
        position = first_position + offset
        for step in range(len(FAULT_OPERATORS)):
            name = FAULT_OPERATORS[(position + step) % len(FAULT_OPERATORS)]
            if name in options:
                break
        rows.append({
            "id": f"M{first_id + offset:02d}",
            "file": path,
            "line": str(number),
            "old": line.strip(),
            "new": options[name].strip(),
            "unit": unit_of(path),
            "pool": None,
            "operator": name,
            "test": test_of(path),
            "result": "",
            "reason": "",
        })
    return rows


def read_table(path):
    rows = []
    header = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            header.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def write_table(path, header, rows):
    with path.open("w") as out:
        for line in header:
            out.write(line + "\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--add", metavar="SEED", help="add a later draw with this seed")
    parser.add_argument("--count", type=int, default=PER_POOL, help="lines per pool")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--files", nargs="+", default=[], help="draw only from these files ...")
    parser.add_argument("--changed-since", metavar="REV", help="... and from lines changed since REV")
    parser.add_argument("--within", nargs="+", default=[], metavar="FILE",
                        help="keep only the lines of these files, after --files and --changed-since")
    parser.add_argument("--first", type=int, metavar="N",
                        help="number of the first new row, past rows that a draw on another branch takes")
    args = parser.parse_args()

    rev = git("rev-parse", args.rev).strip()
    pools = candidates(rev)
    since = git("rev-parse", args.changed_since).strip() if args.changed_since else None
    if args.files or since:
        pools = focus(pools, set(args.files), since, rev)
    if args.within:
        pools = within(pools, set(args.within), rev)
    if args.list:
        for pool, entries in pools.items():
            for path, number, kind, line, options in entries:
                print(f"{pool}\t{path}:{number}\t{','.join(options)}\t{line.strip()}")
        return

    seed = args.add or SEED
    if args.table.exists() and not args.add:
        sys.exit(f"{args.table} exists: later draws only add rows (--add SEED)")
    header, rows = read_table(args.table) if args.table.exists() else ([], [])
    taken = {(row["file"], row["line"]) for row in rows}
    command = shuf_command(args.count, seed)
    # rows that left the table keep their ids, so a later draw goes on from the highest one
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    if args.first is not None:
        if args.first < first:
            sys.exit(f"--first {args.first}: rows up to M{first - 1:02d} are taken")
        first = args.first
    next_id = first
    if not args.add:
        header.insert(0, "# Mutant table, written by dv/mutants/draw.py. Only the result and reason "
                         "columns are edited by hand, and the test column only for a stronger test.")

    for pool in ("control", "datapath"):
        entries = [e for e in pools[pool] if (e[0], str(e[1])) not in taken]
        picked = sorted(draw(entries, args.count, seed), key=lambda e: (e[0], e[1]))
        new_rows = rows_for(picked, next_id, next_id - 1)
        for row in new_rows:
            row["pool"] = pool
        rows.extend(new_rows)
        next_id += len(new_rows)
        print(f"{pool}: {len(entries)} candidate lines, {len(new_rows)} drawn")

    aim = ""
    if args.files:
        aim += " --files " + " ".join(args.files)
    if since:
        aim += f" --changed-since {since}"
    if args.within:
        aim += " --within " + " ".join(args.within)
    if args.first is not None:
        aim += f" --first {args.first}"
    header.append(f"# draw: dv/mutants/draw.py{' --add ' + seed if args.add else ''} --count {args.count}{aim} "
                  f"--rev {rev} rows M{first:02d}-M{next_id - 1:02d} (each pool: {command})")
    write_table(args.table, header, rows)


if __name__ == "__main__":
    main()
