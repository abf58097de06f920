#!/usr/bin/env python3
"""Split a hierarchical dpf_top netlist into one file per module, for the gate-level runner."""
import argparse
import pathlib
import re

# Yosys names a unit module after its instance (\dpf_linker_dist$dpf_top.u_linker...), so every such name
# becomes the unit name and a number, which Yosys scripts and file names take as they are
ESCAPED = re.compile(r"\\(dpf_\w+)\$\S* ")
INSTANCE = re.compile(r"^  (dpf_\w+) ")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    plain = {}
    children = {}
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
                children[module] = []
                lines = []
            if module is None:
                continue
            lines.append(line)
            instance = INSTANCE.match(line)
            if instance:
                children[module].append(instance.group(1))
            if line.startswith("endmodule"):
                (out / f"{module}.v").write_text("".join(lines))
                module = None

    if "dpf_top" not in children:
        raise SystemExit(f"no module dpf_top in {args.netlist}")

    # One line per module: the module, then the modules it instantiates
    for module, names in children.items():
        print(module, *dict.fromkeys(names))


if __name__ == "__main__":
    main()
