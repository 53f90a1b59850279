#!/usr/bin/env python3
"""Helpers of the check of the routed netlist against the synthesized one."""

import argparse
import json
import re
import sys

CELL = re.compile(r"^(\s*)([A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()")
PIN = re.compile(r"\.(\w+)\(\s*(\\\S+\s|[^\s()]+)\s*\)")
REGISTER = re.compile(r"DFF|DHL|DLL")

# One-gate faults: the kind of cell that changes and what it becomes (same pins)
FAULTS = {
    "and-or": ("AND2x2_ASAP7_75t_R", "OR2x2_ASAP7_75t_R"),
    "invert-d": ("BUFx2_ASAP7_75t_R", "INVx1_ASAP7_75t_R"),
}


def statements(lines):
    """Cell instances as (first line, cell, name, {pin: net}), in the order of the file."""
    found = []
    index = 0
    while index < len(lines):
        match = CELL.match(lines[index])
        if not match or match.group(2) in ("module", "input", "output", "wire", "assign"):
            index += 1
            continue
        first = index
        text = lines[index]
        while not text.rstrip().endswith(";") and index + 1 < len(lines):
            index += 1
            text += lines[index]
        pins = {pin: net.strip() for pin, net in PIN.findall(text)}
        found.append((first, match.group(2), match.group(4), pins))
        index += 1
    return found


def plant(args):
    with open(args.netlist) as netlist:
        lines = netlist.readlines()
    cells = statements(lines)
    old, new = FAULTS[args.kind]
    if args.kind == "and-or":
        targets = [cell for cell in cells if cell[1] == old]
    else:
        # A buffer that drives the D pin of a flip-flop, so that the flip-flop loads the complement
        drivers = {cell[3].get("Y"): cell for cell in cells if cell[1] == old}
        targets = [drivers[cell[3]["D"]] for cell in cells
                   if REGISTER.match(cell[1]) and cell[3].get("D") in drivers]
    if not targets:
        print(f"no {old} to change for fault {args.kind}", file=sys.stderr)
        return 1
    first, _, name, _ = targets[0]
    lines[first] = lines[first].replace(old, new, 1)
    with open(args.out, "w") as out:
        out.writelines(lines)
    print(f"{name}: {old} -> {new}")
    return 0


def flops(path, top):
    """Flip-flop instances of a netlist by their flat names, modules entered from the top."""
    with open(path) as netlist:
        lines = netlist.readlines()
    modules = {}
    name = None
    for index, line in enumerate(lines):
        if line.startswith("module "):
            name = line[len("module "):].split("(")[0].strip()
            begin = index
        elif line.startswith("endmodule") and name:
            modules[name] = statements(lines[begin + 1:index])
            name = None

    def walk(module, prefix):
        for _, cell, instance, _ in modules[module]:
            instance = instance.lstrip("\\")
            if cell in modules:
                yield from walk(cell, f"{prefix}{instance}/")
            elif REGISTER.match(cell):
                yield prefix + instance

    return set(walk(top, ""))


def registers(args):
    """Every register without a partner has to be one that the layout removed as unread."""
    removed = set()
    other = []
    with open(args.record) as record:
        for line in record:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            instance = fields[0].replace("\\", "")
            if fields[2] == "removed":
                removed.add(instance)
            else:
                other.append(f"{instance} {fields[2]}")
    golden = flops(args.golden, args.top)
    routed = flops(args.routed, args.top)
    with open(args.report) as report:
        paired = json.load(report)["registers"]
    print(f"registers: {paired['paired']} paired, {len(golden - routed)} of the synthesized netlist "
          f"missing after layout, {len(removed)} removed by the layout as unread, {len(other)} otherwise "
          f"changed, {len(routed - golden)} new")
    if other:
        print("the layout copied or merged registers, which a paired check refuses:", *other[:10],
              sep="\n  ", file=sys.stderr)
        return 1
    if golden - routed != removed or routed - golden or paired["unpaired"] != [len(removed), 0]:
        unlisted = sorted((golden - routed) ^ removed) + sorted(routed - golden)
        print("registers missing or new after layout that the layout's record does not list:",
              *unlisted[:10], sep="\n  ", file=sys.stderr)
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    fault = commands.add_parser("fault", help="copy of a netlist with one gate changed")
    fault.add_argument("kind", choices=sorted(FAULTS))
    fault.add_argument("netlist")
    fault.add_argument("out")
    fault.set_defaults(run=plant)
    record = commands.add_parser("registers", help="unpaired registers against the layout's record")
    record.add_argument("--top", default="aq_qcu")
    record.add_argument("golden")
    record.add_argument("routed")
    record.add_argument("record")
    record.add_argument("report")
    record.set_defaults(run=registers)
    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
