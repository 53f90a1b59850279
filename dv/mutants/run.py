#!/usr/bin/env python3
"""Run the mutant table: each row's fault in its own copy of the RTL, against the row's test.

Every row gets build/mutants/<id>/rtl, a copy of rtl/ with the file lists pointed at the copy,
and its old text is replaced by its new text at the line that its stated line has become since
the draw's commit (see locate). The row's test then runs through its make target with
RTL_SIM naming the copy, so the simulator, testbench and checks are those of the test target.
Stimulus is generated once per test and shared by the rows. A survivor whose reason names a new
test ("new test test-<name>-sim") runs against that test instead. Once a row has its result, its
copy is deleted and every file over 1 MB that its run wrote is compressed with gzip.

Results: killed (the test failed: a check, an assertion or the testbench's cycle watchdog),
survived (the test passed), waived or equivalent (survived, with a waiver or a proof named in the
table's reason column), and the outcomes that are no kill: no-build (the copy did not compile),
timeout (wall clock), line-gone (the old text is no longer at its line) and no-baseline (the
test does not pass without the fault, so the row says nothing yet).
"""

import argparse
import concurrent.futures
import difflib
import gzip
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
MAKE = os.environ.get("MAKE", "make")
# a child make takes its variables from its own command line, not from a calling make
CHILD_ENV = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
SEARCH_WINDOW = 80
TIMEOUT_S = 600
# A killed row can log 150 MB of one assertion message over and over. Such files are compressed at
# gzip's fastest level, because the rows are the longest chain of the CI run.
COMPRESS_OVER = 1 << 20
COMPILE_ERROR = re.compile(r"^\S+:\d+(:\d+)?: error: ", re.MULTILINE)
PASSING = {"killed", "waived", "equivalent"}


class JobSlots:
    """Job slots for the tests. Under make -j, the slots are those of make's job server, so the
    rows share the machine with the targets that run beside them. Otherwise a fixed number of slots."""

    def __init__(self, jobs):
        self.fd = None
        self.limit = threading.Semaphore(jobs)
        # the slot that make gave this script is ours without a token
        self.implicit = threading.Lock()
        auth = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth is None:
            return
        if auth.group(1).startswith("fifo:"):
            self.fd = os.open(auth.group(1)[len("fifo:"):], os.O_RDWR)
        else:
            read_fd, write_fd = (int(n) for n in auth.group(1).split(","))
            try:
                os.fstat(read_fd)
                os.fstat(write_fd)
            except OSError:
                sys.exit("make's job server is not open to this script: run it from a recipe line "
                         "that make knows to be recursive (+)")
            self.fd = (read_fd, write_fd)

    def acquire(self):
        self.limit.acquire()
        if self.fd is None or self.implicit.acquire(blocking=False):
            return None
        read_fd = self.fd if isinstance(self.fd, int) else self.fd[0]
        while True:
            try:
                return os.read(read_fd, 1)
            except InterruptedError:
                continue

    def release(self, token):
        if self.fd is not None:
            if token is None:
                self.implicit.release()
            else:
                os.write(self.fd if isinstance(self.fd, int) else self.fd[1], token)
        self.limit.release()

    def run(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)


def read_table(path):
    header, rows = [], []
    columns = None
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            header.append(line)
        elif columns is None:
            columns = line.split("\t")
        elif line.strip():
            fields = line.split("\t")
            rows.append(dict(zip(columns, fields + [""] * (len(columns) - len(fields)))))
    return header, columns, rows


def write_table(path, header, columns, rows):
    with path.open("w") as out:
        for line in header:
            out.write(line + "\n")
        out.write("\t".join(columns) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in columns) + "\n")


def copy_rtl(target):
    """Copy rtl/ to target/rtl and point its file lists at the copy."""
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree("rtl", target / "rtl")
    for filelist in (target / "rtl").glob("*.f"):
        lines = []
        for line in filelist.read_text().splitlines():
            lines.append(re.sub(r"(^|\s)rtl/", lambda m: m.group(1) + f"{target}/rtl/", line))
        filelist.write_text("\n".join(lines) + "\n")


def normal(text):
    return " ".join(text.split())


def drawn_revs(header):
    """Commit of each row's draw, from the table's draw lines."""
    revs = []
    for line in header:
        found = re.search(r"--rev (\w+) rows (M\d+)-(M\d+)", line)
        if found:
            revs.append((found.group(1), int(found.group(2)[1:]), int(found.group(3)[1:])))
    return revs


def rev_of(revs, row_id):
    number = int(row_id[1:])
    for rev, first, last in revs:
        if first <= number <= last:
            return rev
    return None


def locate(row, rev, current):
    """Line of the row's old text in the current file, or None if it is gone.

    With the draw's commit known, the stated line is carried through a diff against that commit,
    so that a repeated text cannot be taken for another copy of it. Without it, the nearest line
    within SEARCH_WINDOW that holds the old text is taken."""
    old = normal(row["old"])
    stated = int(row["line"])
    if rev:
        drawn = subprocess.run(["git", "show", f"{rev}:{row['file']}"], capture_output=True, text=True)
        if drawn.returncode == 0:
            before = [normal(line) for line in drawn.stdout.splitlines()]
            after = [normal(line) for line in current]
            matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
            for start_a, start_b, size in matcher.get_matching_blocks():
                if start_a <= stated - 1 < start_a + size:
                    number = stated - start_a + start_b
                    return number if after[number - 1] == old else None
            return None
    matches = [n for n in range(max(1, stated - SEARCH_WINDOW), min(len(current), stated + SEARCH_WINDOW) + 1)
               if normal(current[n - 1]) == old]
    return min(matches, key=lambda n: abs(n - stated)) if matches else None


def apply_fault(target, row, rev):
    """Replace the row's old text in the copy. Returns the line changed, or None if it is gone."""
    path = target / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = locate(row, rev, lines)
    if number is None:
        return None
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"].strip() + ending
    path.write_text("".join(lines))
    return number


def sim_log(build, test):
    """The simulator's log of a test target."""
    top = re.match(r"test-top-(.+)-sim$", test)
    if top:
        return build / "tests" / "top" / "sim" / f"{top.group(1)}.log"
    unit = re.match(r"test-(\w+)-sim$", test)
    return build / "tests" / unit.group(1) / "sim" / "run.log"


def gen_target(test):
    if top_case(test):
        return "gen-top-" + top_case(test)
    return "gen-" + re.match(r"test-(\w+)-sim$", test).group(1)


def gen_dir(build, test):
    if test.startswith("test-top-"):
        return build / "tests" / "top" / "cases"
    return build / "tests" / re.match(r"test-(\w+)-sim$", test).group(1) / "gen"


def top_case(test):
    found = re.match(r"test-top-(.+)-sim$", test)
    return found.group(1) if found else None


def generate(root, test):
    """Generate a test's stimulus once, in root/gen/<test>. A top-level test generates its own case
    only, so that a fault in another case leaves it alone. Returns whether it worked."""
    build = root / "gen" / test
    build.mkdir(parents=True, exist_ok=True)
    command = [MAKE, "-s", gen_target(test), f"BUILD={build}"]
    if top_case(test):
        command.append(f"TOP_CASES={top_case(test)}")
    with (build / "gen.log").open("w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, env=CHILD_ENV).returncode == 0


def run_test(root, build, test, timeout):
    """Run one test target on the copy in build. Returns (outcome, seconds, detail)."""
    shared = gen_dir(root / "gen" / test, test)
    own = gen_dir(build, test)
    own.parent.mkdir(parents=True, exist_ok=True)
    if not own.exists():
        own.symlink_to(shared.resolve(), target_is_directory=True)
    log = build / "make.log"
    command = [MAKE, "-s", "-o", gen_target(test), test, f"BUILD={build}", f"RTL_SIM={build}/rtl/aq_rtl.f"]
    start = time.monotonic()
    with log.open("w") as out:
        # the test runs in a process group of its own, so that a time-out ends the simulator too
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=CHILD_ENV)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    if code is None:
        return "timeout", seconds, f"over {timeout} s"
    if code == 0:
        return "passed", seconds, ""
    text = sim_log(build, test).read_text(errors="replace") if sim_log(build, test).exists() else ""
    if COMPILE_ERROR.search(text):
        return "no-build", seconds, COMPILE_ERROR.search(text).group(0).strip()
    detail = ""
    for source in (text, log.read_text(errors="replace")):
        found = re.search(r"^(ERROR|FATAL|FAIL)\b.*$|^.*\b(failed|mismatch\w*|differ)\b.*$", source,
                          re.MULTILINE | re.IGNORECASE)
        if found:
            detail = found.group(0).strip()[:120]
            break
    return "failed", seconds, detail


def test_of(row):
    """The row's test, or the new test that its reason names for a survivor."""
    found = re.search(r"\bnew test (test-\S+-sim)", row.get("reason", ""))
    return found.group(1) if found else row["test"]


def tidy(build):
    """Drop a finished run's RTL copy and compress the files over COMPRESS_OVER that it wrote.
    The shared stimulus is a link and stays as it is. --prepare writes the copy again."""
    shutil.rmtree(build / "rtl", ignore_errors=True)
    for folder, _, files in os.walk(build):
        for name in files:
            path = Path(folder) / name
            if path.is_symlink() or path.suffix == ".gz" or path.stat().st_size <= COMPRESS_OVER:
                continue
            with path.open("rb") as source, gzip.open(f"{path}.gz", "wb", compresslevel=1) as target:
                shutil.copyfileobj(source, target, 1 << 20)
            path.unlink()


def run_row(root, row, rev, timeout):
    build = root / row.get("build_name", row["id"])
    copy_rtl(build)
    number = apply_fault(build, row, rev)
    if number is None:
        tidy(build)
        return dict(row, outcome="line-gone", seconds=0.0, detail="old text not near the line", at="")
    outcome, seconds, detail = run_test(root, build, row["test"], timeout)
    tidy(build)
    result = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    # a survivor may carry a waiver, or a proof that the make target mutants-equiv repeats
    for word in ("waived", "equivalent"):
        if result == "survived" and row.get("reason", "").startswith(word):
            result = word
    return dict(row, outcome=result, seconds=seconds, detail=detail, at=str(number))


def run_baseline(root, test, timeout):
    build = root / "base" / re.sub(r"\W", "_", test)
    copy_rtl(build)
    outcome, seconds, detail = run_test(root, build, test, timeout)
    tidy(build)
    return test, outcome, seconds, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=Path("build/mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall clock per test, seconds")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--tests", nargs="*", help="run the rows against these tests instead of their own")
    parser.add_argument("--update-table", action="store_true", help="write the results into the table")
    parser.add_argument("--prepare", metavar="ID", help="only write the row's changed RTL copy")
    args = parser.parse_args()

    header, columns, rows = read_table(args.table)
    if args.prepare:
        row = next(r for r in rows if r["id"] == args.prepare)
        build = args.build / row["id"]
        copy_rtl(build)
        if apply_fault(build, row, rev_of(drawn_revs(header), row["id"])) is None:
            sys.exit(f"{row['id']}: line gone")
        return 0
    selected = [dict(r, test=test_of(r)) for r in rows if not args.only or r["id"] in args.only]
    results_file = "results.tsv"
    if args.tests:
        # a survivor against other tests, each in a build folder of its own
        selected = [dict(r, test=t, build_name=f"{r['id']}_{t}") for r in selected for t in args.tests]
        results_file = "results-tests.tsv"
        args.update_table = False
    root = args.build
    root.mkdir(parents=True, exist_ok=True)
    tests = sorted({r["test"] for r in selected})

    # stimulus once per test, then the baselines and the rows side by side, the top-level tests
    # first because they take longest
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        generated = dict(zip(tests, pool.map(lambda test: slots.run(generate, root, test), tests)))
        ready = sorted((t for t in tests if generated[t]), key=lambda t: top_case(t) is None)
        baselines = [pool.submit(slots.run, run_baseline, root, t, args.timeout) for t in ready]
        revs = drawn_revs(header)
        futures = [pool.submit(slots.run, run_row, root, r, rev_of(revs, r["id"]), args.timeout)
                   for r in sorted(selected, key=lambda r: top_case(r["test"]) is None)
                   if generated[r["test"]]]
        baseline = {t: ("no-stimulus", f"see {root / 'gen' / t / 'gen.log'}") for t in tests if not generated[t]}
        for future in baselines:
            test, outcome, seconds, detail = future.result()
            baseline[test] = (outcome, detail)
        results = [f.result() for f in futures]
        results += [dict(r, outcome="no-baseline", seconds=0.0, detail="", at="")
                    for r in selected if not generated[r["test"]]]
        order = {r["id"] + r.get("build_name", ""): n for n, r in enumerate(selected)}
        results.sort(key=lambda r: order[r["id"] + r.get("build_name", "")])

    for result in results:
        state, detail = baseline[result["test"]]
        # without a passing baseline, neither a kill nor a build error says anything of the fault
        if state != "passed" and result["outcome"] != "line-gone":
            result["outcome"] = "no-baseline"
            result["detail"] = f"{result['test']} {state} without the fault: {detail}"[:120]

    # results file, and a table on the terminal
    with (root / results_file).open("w") as out:
        out.write("id\tfile\tat\ttest\tresult\tseconds\tdetail\n")
        for r in results:
            out.write(f"{r['id']}\t{r['file']}\t{r['at']}\t{r['test']}\t{r['outcome']}\t{r['seconds']:.0f}\t{r['detail']}\n")
    print(f"{'id':4} {'file':40} {'line':>5} {'test':32} {'result':12} {'s':>4}  detail")
    for r in results:
        print(f"{r['id']:4} {r['file']:40} {r['at']:>5} {r['test']:32} {r['outcome']:12} {r['seconds']:4.0f}  {r['detail']}")
    for test in tests:
        if baseline[test][0] != "passed":
            print(f"baseline {test}: {baseline[test][0]} {baseline[test][1]}")
    counts = {}
    for r in results:
        counts[r["outcome"]] = counts.get(r["outcome"], 0) + 1
    print(", ".join(f"{n} {k}" for k, n in sorted(counts.items())))

    if args.update_table:
        by_id = {r["id"]: r["outcome"] for r in results}
        for row in rows:
            if row["id"] in by_id:
                row["result"] = by_id[row["id"]]
        write_table(args.table, header, columns, rows)

    bad = [r for r in results if r["outcome"] not in PASSING]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
