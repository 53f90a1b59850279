#!/usr/bin/env python3
"""Split a hierarchical netlist into the pieces that the equivalence checks compare."""

import argparse
import re
import sys

INSTANCE = re.compile(r"^\s*(?!module\b)([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def read_modules(path):
    modules = {}
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                if line.startswith("module "):
                    name = line[len("module "):].split("(")[0].strip()
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                name = None
    return modules


def instances(lines, modules):
    """Instances of the modules that the netlist defines, as (line index, module, instance)."""
    found = []
    for index, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match and match.group(1) in modules:
            found.append((index, match.group(1), match.group(2).lstrip("\\")))
    return found


def cell_count(lines):
    return sum(1 for line in lines[1:] if INSTANCE.match(line))


def unit(args):
    modules = read_modules(args.netlist)
    top = modules[args.top]
    for _, module, instance in instances(top, modules):
        if instance == args.instance:
            with open(args.out, "w") as out:
                out.writelines(modules[module])
            print(module, cell_count(modules[module]))
            return 0
    print(f"no instance {args.instance} in {args.top}", file=sys.stderr)
    return 1


def glue(args):
    modules = read_modules(args.netlist)
    boxes = {}
    with open(args.golden) as golden:
        for line in golden:
            match = INSTANCE.match(line)
            if match:
                boxes[match.group(2).lstrip("\\")] = match.group(1)
    top = list(modules[args.top])
    kept = []
    for index, module, instance in instances(top, modules):
        if instance in boxes:
            # The reference names each box by its parameters, the netlist each place by its own
            # build, so the top takes the reference's name for every box.
            top[index] = top[index].replace(module, boxes[instance], 1)
        elif module not in kept:
            kept.append(module)
    with open(args.out, "w") as out:
        out.writelines(top)
        for module in kept:
            out.writelines(modules[module])
    print(args.top, cell_count(top))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("unit", help="the module of one instance of the top")
    one.add_argument("netlist")
    one.add_argument("instance", help="instance name in the top, without escape")
    one.add_argument("out")
    one.add_argument("--top", default="aq_qcu")
    rest = commands.add_parser("glue", help="the top with the units as the reference's boxes")
    rest.add_argument("netlist")
    rest.add_argument("golden", help="reference whose box instances name the units")
    rest.add_argument("out")
    rest.add_argument("--top", default="aq_qcu")
    args = parser.parse_args()
    return unit(args) if args.command == "unit" else glue(args)


if __name__ == "__main__":
    sys.exit(main())
