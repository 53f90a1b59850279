#!/usr/bin/env python3
"""Run the deliberate simulation test bugs: each row's change in a copy of the RTL, against its case."""

import argparse
import importlib.util
import re
import sys
import time
from pathlib import Path

TABLE = Path("dv/bugs/table.tsv")
CASES = Path("dv/tests/cases")
TIMEOUT_S = 600

# The copy, stimulus and make call of the mutant runner, so that both run a test the same way
spec = importlib.util.spec_from_file_location("mutant_runner", "dv/mutants/run.py")
mutants = importlib.util.module_from_spec(spec)
spec.loader.exec_module(mutants)

# The testbench's own verdicts: its final check, its cycle watchdog and the design's assertions.
# A static assertion stops elaboration, so it counts as a build error.
ERRORS = re.compile(r"\bFAIL (\S+): (\d+) errors\b")
WATCHDOG = re.compile(r"\bFAIL (\S+): watchdog\b")
ASSERTION = re.compile(r"(?<!static )\bassertion (\S+) failed\b")
PASS = re.compile(r"^PASS (\S+)$", re.MULTILINE)


def apply_once(target, row):
    """Replace the row's old text in the copy. Returns how often the old text occurs in the file."""
    path = target / row["file"]
    if not path.exists():
        return 0
    text = path.read_text()
    count = text.count(row["old"])
    if count == 1:
        path.write_text(text.replace(row["old"], row["new"]))
    return count


def copy_sources(target):
    """Sources of the copy's file lists, or None if one of them lies outside the copy."""
    sources = set()
    for filelist in (target / "rtl").glob("*.f"):
        for word in filelist.read_text().split():
            if word.endswith((".sv", ".v", ".f")):
                if not word.startswith(f"{target}/rtl/"):
                    return None
                sources.add(word)
    return sources


def verdict(case, outcome, log):
    """(result, detail) of one run: passed, failed (by the testbench's own checks), no-build,
    timeout or error (anything else, such as a missing file or a crash)."""
    if outcome == "timeout":
        return "timeout", "wall clock"
    if outcome == "no-build":
        return "no-build", ""
    text = log.read_text(errors="replace") if log.exists() else ""

    def ends(found):
        return found is not None and Path(found.group(1)).name == case

    errors, watchdog, assertion = ERRORS.search(text), WATCHDOG.search(text), ASSERTION.search(text)
    passed = PASS.search(text)
    if outcome == "passed":
        if ends(passed) and not (errors or watchdog or assertion):
            return "passed", ""
        return "error", "exit 0 without the testbench's PASS line"
    checks = [f"{errors.group(2)} errors"] if ends(errors) else []
    checks += ["cycle watchdog"] if ends(watchdog) else []
    checks += [f"assertion {assertion.group(1)}"] if assertion else []
    if checks:
        return "failed", ", ".join(checks)
    return "error", "failed outside the testbench's checks" + ("" if log.exists() else ", no log")


def run_case(root, name, row, case, timeout):
    """One run of a case on a copy of the RTL, with the row's change unless row is None."""
    build = root / name
    mutants.copy_rtl(build)
    sources = copy_sources(build)
    if sources is None:
        return "error", 0.0, "a file list names sources outside the copy"

    # An include file is read from the original folder, so a change there would never be seen
    if row is not None and str(build / row["file"]) not in sources:
        return "error", 0.0, f"{row['file']} is not a source of the file lists"
    if row is not None:
        count = apply_once(build, row)
        if count != 1:
            return "text-not-once", 0.0, f"old text found {count} times in {row['file']}"
    test = f"test-top-{case}-sim"
    outcome, seconds, _ = mutants.run_test(root, build, test, timeout)
    result, detail = verdict(case, outcome, mutants.sim_log(build, test))
    return result, seconds, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=Path("build/bugs"))
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall clock per run, seconds")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--cases", nargs="*",
                        help="run the rows against these cases instead of their own, and report only")
    args = parser.parse_args()

    start = time.monotonic()
    _, _, rows = mutants.read_table(args.table)
    rows = [r for r in rows if not args.only or r["id"] in args.only]
    if not rows:
        sys.exit("no rows to run")
    for row in rows:
        if row["old"] == row["new"] or not row["old"]:
            sys.exit(f"{row['id']}: old and new text must differ and the old text must not be empty")
    pairs = [(r, c) for r in rows for c in (args.cases or [r["case"]])]
    root = args.build
    root.mkdir(parents=True, exist_ok=True)

    # stimulus and the unchanged design, once per case
    baseline = {}
    for case in sorted({c for _, c in pairs}):
        test = f"test-top-{case}-sim"
        if not (CASES / f"{case}.yaml").exists():
            baseline[case] = ("no-case", 0.0, f"{CASES / case}.yaml is missing")
        elif not mutants.generate(root, test):
            baseline[case] = ("no-stimulus", 0.0, f"see {root / 'gen' / test / 'gen.log'}")
        else:
            baseline[case] = run_case(root, f"base/{case}", None, case, args.timeout)

    # each row on its own copy
    results = []
    for row, case in pairs:
        if baseline[case][0] != "passed":
            results.append((row, case, "no-baseline", 0.0, f"{case}: {baseline[case][0]} {baseline[case][2]}"))
            continue
        name = row["id"] if not args.cases else f"{row['id']}_{case}"
        result, seconds, detail = run_case(root, name, row, case, args.timeout)
        result = {"failed": "caught", "passed": "survived"}.get(result, result)
        results.append((row, case, result, seconds, detail))

    # results file and table
    with (root / ("results.tsv" if not args.cases else "results-cases.tsv")).open("w") as out:
        out.write("id\tfile\tcase\tbaseline\tresult\tseconds\tdetail\n")
        for row, case, result, seconds, detail in results:
            out.write(f"{row['id']}\t{row['file']}\t{case}\t{baseline[case][0]}\t{result}\t{seconds:.0f}\t{detail}\n")
    print(f"{'id':4} {'case':28} {'baseline':12} {'s':>4}  {'result':14} {'s':>4}  detail")
    for row, case, result, seconds, detail in results:
        base, base_seconds, _ = baseline[case]
        print(f"{row['id']:4} {case:28} {base:12} {base_seconds:4.0f}  {result:14} {seconds:4.0f}  {detail}")
    print(f"{len(results)} runs, {sum(r[2] == 'caught' for r in results)} caught, "
          f"{time.monotonic() - start:.0f} s in all")

    # A row passes only when its case passes on the design and fails on the copy by its own checks.
    # Against other cases a survivor is a finding, not an error.
    allowed = {"caught"} if not args.cases else {"caught", "survived"}
    return 1 if any(r[2] not in allowed for r in results) else 0


if __name__ == "__main__":
    sys.exit(main())
