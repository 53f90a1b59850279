#!/usr/bin/env python3
"""Prove a changed RTL copy equal to the original with Yosys and ABC's PDR.

Both designs are read from their file lists with read_slang, flattened and joined in a miter that
compares every output. Macros named with --boxes are cut out, and both designs read the same free
values at their outputs.

With --compare the miter compares only the wire that the changed line drives. The two designs differ
in that line alone, so if the wire agrees in every state that both reach together, they never part
and every output agrees as well. The comparison then leaves out the datapath behind the wire, which
PDR cannot get through in time. Registers start at zero in both and the reset stays a free input, so every
state reached after a reset is covered. PDR either proves that the outputs never differ or returns
a counterexample. With --expect-differ the check passes only on a counterexample, which shows that
the miter can fail.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path


def sources(filelist):
    """Files of a list, following -f."""
    files = []
    for line in Path(filelist).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            files += sources(line[3:].strip())
        else:
            files.append(line)
    return files


def read_design(files, top, name, boxes, compare):
    # A macro's outputs become inputs of the top and its inputs outputs, so that both designs read
    # the same free values from it and are compared at its pins
    blackboxed = "".join(f" --blackboxed-module {box}" for box in boxes)
    script = [
        f"read_slang -I rtl/include {' '.join(files)} --top {top}{blackboxed}",
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        "opt_clean",
    ]
    script += [f"expose -evert t:{box}" for box in boxes]
    if compare:
        script += ["delete -output o:*"] + [f"expose w:{wire}" for wire in compare] + ["opt_clean"]
    return script + [
        f"rename {top} {name}",
        f"design -stash {name}",
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--golden", required=True, help="file list of the original")
    parser.add_argument("--candidate", required=True, help="file list of the changed copy")
    parser.add_argument("--context", nargs="*", default=[], help="sources read with both")
    parser.add_argument("--boxes", nargs="*", default=[], help="macros kept as black boxes")
    parser.add_argument("--compare", nargs="*", default=[],
                        help="compare only these wires of the flat design, the changed line's own")
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--seconds", type=int, default=300)
    parser.add_argument("--expect-differ", action="store_true")
    args = parser.parse_args()

    args.work.mkdir(parents=True, exist_ok=True)
    aig = args.work / "miter.aig"
    script = read_design(sources(args.golden) + args.context, args.top, "golden", args.boxes, args.compare)
    script += read_design(sources(args.candidate) + args.context, args.top, "candidate", args.boxes,
                          args.compare)
    script += [
        "design -copy-from golden -as golden golden",
        "design -copy-from candidate -as candidate candidate",
        "miter -equiv -flatten -make_assert golden candidate miter",
        "hierarchy -top miter",
        "async2sync",
        "dffunmap",
        "setundef -zero -undriven",
        "setundef -zero -init",
        "opt_clean",
        "techmap",
        "aigmap",
        f"write_aiger -zinit {aig}",
    ]
    (args.work / "miter.ys").write_text("\n".join(script) + "\n")
    with (args.work / "yosys.log").open("w") as log:
        if subprocess.run(["yosys", "-q", "-s", str(args.work / "miter.ys")], stdout=log,
                          stderr=subprocess.STDOUT).returncode != 0:
            sys.exit(f"miter not built, see {args.work / 'yosys.log'}")

    done = subprocess.run(["yosys-abc", "-c", f"read_aiger {aig}; pdr -T {args.seconds}; print_status"],
                          capture_output=True, text=True)
    (args.work / "pdr.log").write_text(done.stdout + done.stderr)
    proved = "Property proved" in done.stdout
    differs = re.search(r"was asserted in frame (\d+)", done.stdout)
    if args.expect_differ:
        print(f"{args.top}: control differs in frame {differs.group(1)}, as it must" if differs else
              f"{args.top}: control shows no difference, so the miter proves nothing")
        return 0 if differs else 1
    print(f"{args.top}: outputs equal in every reachable state" if proved else
          f"{args.top}: {'outputs differ in frame ' + differs.group(1) if differs else 'no answer'}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
