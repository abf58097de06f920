#!/usr/bin/env python3
"""Split a hierarchical netlist into one file per module, for the gate-level runner."""
import argparse
import pathlib
import re

# Yosys names a unit module after its instance (\dpf_linker_dist$dpf_top.u_linker...), so every such name
# becomes the unit name and a number, which Yosys scripts and file names take as they are
ESCAPED = re.compile(r"\\(dpf_\w+)\$\S* ")
INSTANCE = re.compile(r"^  (\w+) +\S+ +\($")
CELL = re.compile(r"_ASAP7_75t_[RLS]$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--top", default="dpf_top")
    parser.add_argument("--macro", action="append", default=[], help="macro with a simulation model, may repeat")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    plain = {}
    instances = {}
    lines = []
    module = None
    with open(args.netlist) as netlist:
        for line in netlist:
            match = ESCAPED.search(line)
            if match:
                name = plain.setdefault(match.group(0), f"{match.group(1)}_{len(plain) + 1}")
                line = line[: match.start()] + name + " " + line[match.end() :]
            if line.startswith("module "):
                module = re.match(r"module (\w+)", line).group(1)
                instances[module] = []
                lines = []
            if module is None:
                continue
            lines.append(line)
            instance = INSTANCE.match(line)
            if instance:
                instances[module].append(instance.group(1))
            if line.startswith("endmodule"):
                (out / f"{module}.v").write_text("".join(lines))
                module = None

    if args.top not in instances:
        raise SystemExit(f"no module {args.top} in {args.netlist}")

    # Anything else instantiated must be a platform cell, or the conversion would leave it undefined
    children = {}
    for module, names in instances.items():
        children[module] = []
        for name in dict.fromkeys(names):
            if name in instances or name in args.macro:
                children[module].append(name)
            elif not CELL.search(name):
                raise SystemExit(f"{module} instantiates {name}, which is neither a module, a cell nor a macro")

    # One line per module: the module, then the modules and macros it instantiates
    for module, names in children.items():
        print(module, *names)


if __name__ == "__main__":
    main()
