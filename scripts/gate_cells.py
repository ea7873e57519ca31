#!/usr/bin/env python3
"""Give every module of a netlist its own copy of the standard cells it uses, for Verilator.

Verilator's inlining takes time that grows with the square of the instance
count of each cell, and the whole netlist has around 50,000 instances of each
of its most common cells. Renaming a module's cells to a copy of their own
(XNOR2x2_ASAP7_75t_R becomes XNOR2x2_ASAP7_75t_R_m7 in module 7) keeps every
count small. Only the cell names change, and the logic stays as synthesized.
"""

import argparse
import re

MODULE = re.compile(r"^module\s+(\S+)")
INSTANCE = re.compile(r"^(\s+)(\w+_ASAP7_75t_R)(\s)")


def read_models(paths):
    models = {}
    for path in paths:
        with open(path, encoding="utf-8") as cells:
            text = cells.read()
        for match in re.finditer(r"^module\s+(\w+)\b.*?^endmodule", text, re.S | re.M):
            models[match.group(1)] = match.group(0)
    return models


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("out_netlist")
    parser.add_argument("out_cells")
    parser.add_argument("cells", nargs="+", help="cell model files")
    args = parser.parse_args()

    models = read_models(args.cells)
    copies = set()
    module = -1
    with open(args.netlist, encoding="utf-8") as netlist, \
            open(args.out_netlist, "w", encoding="utf-8") as out:
        for line in netlist:
            if MODULE.match(line):
                module += 1
            instance = INSTANCE.match(line)
            if instance and instance.group(2) in models:
                copies.add((instance.group(2), module))
                line = (f"{instance.group(1)}{instance.group(2)}_m{module}{instance.group(3)}"
                        f"{line[instance.end():]}")
            out.write(line)

    with open(args.out_cells, "w", encoding="utf-8") as out:
        for name, index in sorted(copies):
            out.write(re.sub(rf"^module\s+{name}\b", f"module {name}_m{index}", models[name],
                             count=1))
            out.write("\n\n")
    print(f"{len(copies)} cell copies over {module + 1} modules")


if __name__ == "__main__":
    main()
