#!/usr/bin/env python3
"""Cell counts of the layout blocks in a `make synth` run.

Reads the design hierarchy of the flow's synth_stat.txt, whose counts are
per module without its submodules, and prints one line per instance path
with the cells and macros (fakeram and fakeregfile instances) of every
instance under that path added in.

usage: synth_cells.py <synth_stat.txt>
"""
import re
import sys


def main(path):
    text = open(path).read()
    start = text.index("=== design hierarchy ===")
    nodes = []  # (instance path, local count)
    for line in text[start:].splitlines()[5:]:
        m = re.match(r"^\s*(\d+)\s+\S+\s+\S+\$(\S+)$", line)
        if not m:
            if nodes and not line.strip():
                break
            continue
        nodes.append((m.group(2), int(m.group(1))))
    if not nodes:
        sys.exit(f"synth_cells: no design hierarchy rows in {path}")
    macros = {}
    module = None
    for line in text[:start].splitlines():
        m = re.match(r"^=== \S+\$(\S+) ===$", line)
        if m:
            module = m.group(1)
        m = re.match(r"^\s*(\d+)\s+[\d.E+]+\s+fake\S+$", line)
        if m and module:
            macros[module] = macros.get(module, 0) + int(m.group(1))
    for name, _ in nodes:
        under = [(sub, count) for sub, count in nodes
                 if sub == name or sub.startswith(name + ".")]
        cells = sum(count for _, count in under)
        mac = sum(macros.get(sub, 0) for sub, _ in under)
        print(f"{cells:8d} {mac:4d}  {name}")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    main(sys.argv[1])
