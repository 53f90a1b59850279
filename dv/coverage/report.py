#!/usr/bin/env python3
# RTL coverage: a line is a source line that a Verilator 5.052 line or branch point lists as a statement of its block, hit when one of those points was; a branch is a Verilator branch point, one arm of an if (the implied else included) or of a ?:
"""Merge the coverage data of a run set with verilator_coverage and report it per RTL file.

Usage: report.py --data DIR --exclusions TSV --bins TSV --out DIR RUN...

A RUN names DIR/RUN.dat, which must exist unless the name starts with '?'. Exits 1 when a total
is under the target, an exclusion or bin waiver no longer holds, a functional bin is missing, or
any line of the data cannot be read.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

TARGET = 90.0
RTL_LISTS = ("rtl/aq_rtl.f",)
COVER_FILE = "dv/tb/tb_cover.sv"
ASSERT_MACRO = re.compile(r"`AQ_(ASSERT\w*|COVER)\s*\(")


class ReportError(Exception):
    pass


def read_list(path, seen=None):
    seen = [] if seen is None else seen
    for raw in pathlib.Path(path).read_text().splitlines():
        item = raw.split("//")[0].strip()
        if not item or item.startswith("+"):
            continue
        if item.startswith("-f "):
            read_list(item[3:].strip(), seen)
        elif item.startswith("-"):
            raise ReportError(f"{path}: cannot read list entry '{item}'")
        elif item not in seen:
            seen.append(item)
    return seen


def assertion_lines(path):
    """Lines inside `ifdef AQ_ASSERTIONS_ON or inside an assertion macro call."""
    lines = set()
    depth = 0
    inside = []
    call = 0
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        code = text.split("//")[0]
        stripped = code.strip()
        if stripped.startswith(("`ifdef", "`ifndef")):
            inside.append(stripped.startswith("`ifdef AQ_ASSERTIONS_ON"))
        elif stripped.startswith("`else") and inside:
            inside[-1] = False
        elif stripped.startswith("`endif") and inside:
            if inside.pop():
                lines.add(number)
        if any(inside):
            lines.add(number)
        if call == 0 and ASSERT_MACRO.search(code):
            code = code[ASSERT_MACRO.search(code).start():]
            call = -1
        if call != 0:
            lines.add(number)
            depth += code.count("(") - code.count(")")
            call = 0 if depth <= 0 else 1
            depth = max(depth, 0)
    return lines


def merge(data_dir, runs, out_dir):
    files = []
    for run in runs:
        optional = run.startswith("?")
        path = data_dir / f"{run.lstrip('?')}.dat"
        if path.exists():
            files.append(str(path))
        elif not optional:
            raise ReportError(f"no coverage data {path}")
    if not files:
        raise ReportError("no coverage data at all")
    merged = out_dir / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + files,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage failed: {result.stderr.strip()}")
    return merged, len(files)


def statement_lines(text, where):
    lines = set()
    for part in filter(None, text.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"{where}: cannot read statement lines '{text}'")
        first = int(match.group(1))
        lines.update(range(first, int(match.group(2) or first) + 1))
    return lines


def read_points(merged):
    points = collections.defaultdict(int)
    statements = collections.defaultdict(set)
    with open(merged, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{merged}:{number}: cannot parse '{line[:80]}'")
            fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ReportError(f"{merged}:{number}: point without '{key}'")
            kind = fields["t"]
            if kind in ("line", "branch"):
                if "o" not in fields:
                    raise ReportError(f"{merged}:{number}: point without a comment")
                key = (kind, fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["o"])
                statements[key] |= statement_lines(fields.get("S", ""), f"{merged}:{number}")
            elif kind == "covergroup":
                page = fields.get("page", "")
                key = (kind, fields["f"], page.split("/", 1)[-1], fields.get("h", ""), fields.get("bin", ""))
            elif kind in ("user", "toggle", "expr"):
                key = (kind, fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            else:
                raise ReportError(f"{merged}:{number}: unknown point type '{kind}'")
            points[key] += int(match.group(2))
    return points, statements


def read_tsv(path, columns):
    rows = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.split("\t")
        if len(cells) != len(columns) or not cells[-1].strip():
            raise ReportError(f"{path}:{number}: needs {len(columns)} tab-separated cells "
                              f"({', '.join(columns)}) and a reason")
        rows.append(dict(zip(columns, cells), number=number))
    return rows


def source_line(path, number, cache={}):
    if path not in cache:
        cache[path] = pathlib.Path(path).read_text().splitlines()
    lines = cache[path]
    return lines[number - 1].strip() if 0 < number <= len(lines) else None


def rtl_report(points, statements, rtl_files, exclusions_path, out_dir):
    problems = []
    assertion = {f: assertion_lines(f) for f in rtl_files}
    code = {key: count for key, count in points.items()
            if key[0] in ("line", "branch") and key[1] in assertion and key[2] not in assertion[key[1]]}
    outside = sorted({key[1] for key in points if key[0] in ("line", "branch")
                      and key[1].startswith("rtl/") and key[1] not in assertion})
    for path in outside:
        problems.append(f"{path} has coverage points but is not in the RTL file list")

    # Exclusions: file, line, point (line, branch, or type:comment such as branch:else), text, reason
    excluded = set()
    for row in read_tsv(exclusions_path, ("file", "line", "point", "text", "reason")):
        where = f"{exclusions_path}:{row['number']}"
        try:
            number = int(row["line"])
        except ValueError:
            problems.append(f"{where}: line '{row['line']}' is not a number")
            continue
        if row["file"] not in assertion:
            problems.append(f"{where}: {row['file']} is not an RTL file")
            continue
        if source_line(row["file"], number) != row["text"].strip():
            problems.append(f"{where}: {row['file']}:{number} no longer reads '{row['text'].strip()}'")
            continue
        matched = [key for key in code if key[1] == row["file"] and key[2] == number
                   and row["point"] in (key[0], f"{key[0]}:{key[4]}")]
        if not matched:
            problems.append(f"{where}: no {row['point']} point on {row['file']}:{number}")
        for key in matched:
            if code[key] != 0:
                problems.append(f"{where}: {row['file']}:{number} {key[4]} is excluded but was hit "
                                f"{code[key]} times")
            excluded.add(key)

    # Source lines: hit by any point that lists them, excluded when every such point is
    holders = collections.defaultdict(list)
    for key in code:
        for number in statements.get(key, ()):
            if number not in assertion[key[1]]:
                holders[(key[1], number)].append(key)
    table = collections.OrderedDict((f, {"line": [0, 0, 0], "branch": [0, 0, 0]}) for f in rtl_files)
    uncovered = []
    for (path, number), keys in sorted(holders.items()):
        entry = table[path]["line"]
        if all(key in excluded for key in keys):
            entry[2] += 1
            continue
        entry[1] += 1
        if any(code[key] for key in keys):
            entry[0] += 1
        else:
            uncovered.append(f"{path}:{number} line\t{source_line(path, number)}")
    for key, count in sorted(code.items()):
        kind, path, number, column, comment = key
        if kind != "branch":
            if count == 0 and key not in excluded:
                uncovered.append(f"{path}:{number}:{column} {kind} point {comment}\t{source_line(path, number)}")
            continue
        entry = table[path][kind]
        if key in excluded:
            entry[2] += 1
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            uncovered.append(f"{path}:{number}:{column} branch {comment}\t{source_line(path, number)}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    lines = [f"{'file':44} {'lines':>16} {'branches':>16} {'excluded':>9}"]
    totals = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for path, entry in table.items():
        cells = []
        for kind in ("line", "branch"):
            hit, total, skip = entry[kind]
            for n, value in enumerate((hit, total, skip)):
                totals[kind][n] += value
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>16}")
        skip = entry["line"][2] + entry["branch"][2]
        lines.append(f"{path:44} {cells[0]:>16} {cells[1]:>16} {skip:9}")
    summary = {kind: percent(totals[kind][0], totals[kind][1]) for kind in totals}
    lines.append(f"{'total':44} {totals['line'][0]:5}/{totals['line'][1]:<5} {summary['line']:5.1f}% "
                 f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {summary['branch']:5.1f}% "
                 f"{totals['line'][2] + totals['branch'][2]:9}")
    raw = {kind: percent(totals[kind][0], totals[kind][1] + totals[kind][2]) for kind in totals}
    lines.append(f"without exclusions: lines {raw['line']:.1f}%, branches {raw['branch']:.1f}%")
    (out_dir / "uncovered.txt").write_text("".join(u + "\n" for u in uncovered))
    for kind, name in (("line", "lines"), ("branch", "branches")):
        if summary[kind] < TARGET:
            problems.append(f"{name} at {summary[kind]:.1f}%, under the {TARGET:.0f}% target")
    return lines, problems


def bin_report(points, bins_path):
    problems = []
    bins = collections.OrderedDict()
    for key, count in points.items():
        if key[0] == "covergroup" and key[1] == COVER_FILE:
            name = f"{key[2]}.{key[3].split('.', 1)[-1]}"
            bins[name] = bins.get(name, 0) + count
    if not bins:
        problems.append(f"no functional bins of {COVER_FILE} in the data")
    waived = {}
    for row in read_tsv(bins_path, ("bin", "reason")):
        if row["bin"] not in bins:
            problems.append(f"{bins_path}:{row['number']}: no bin {row['bin']}")
        elif bins[row["bin"]] != 0:
            problems.append(f"{bins_path}:{row['number']}: waived bin {row['bin']} was hit "
                            f"{bins[row['bin']]} times")
        waived[row["bin"]] = row["reason"]
    lines = [f"{'functional bin':60} {'hits':>8}"]
    for name in sorted(bins):
        note = " waived" if name in waived else ""
        lines.append(f"{name:60} {bins[name]:8}{note}")
        if bins[name] == 0 and name not in waived:
            problems.append(f"functional bin {name} never hit")
    hit = sum(1 for n in bins if bins[n])
    lines.append(f"functional bins hit: {hit} of {len(bins)}, {len(waived)} waived")
    return lines, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--bins", required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    try:
        args.out.mkdir(parents=True, exist_ok=True)
        merged, count = merge(args.data, args.runs, args.out)
        points, statements = read_points(merged)
        rtl_files = [f for listing in RTL_LISTS for f in read_list(listing) if f.startswith("rtl/")]
        rtl_lines, rtl_problems = rtl_report(points, statements, rtl_files, args.exclusions, args.out)
        bin_lines, bin_problems = bin_report(points, args.bins)
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    text = "\n".join([f"coverage of {count} runs"] + rtl_lines + [""] + bin_lines) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="")
    problems = rtl_problems + bin_problems
    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    print(f"uncovered points: {args.out / 'uncovered.txt'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
