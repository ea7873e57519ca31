#!/usr/bin/env python3
"""Apply one row of the mutation table to a copy of the RTL."""

import argparse
import csv
from pathlib import Path

TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def table_row(name):
    """File, line, old and new text of the named row."""
    with open(TABLE, newline="") as table:
        rows = [r for r in csv.reader(table, delimiter="\t") if r and not r[0].startswith("#")]
    picked = [r for r in rows if r[0] == name]
    if len(picked) != 1:
        raise SystemExit(f"apply_row: {len(picked)} rows named {name}")
    return picked[0][2], int(picked[0][3]), picked[0][5], picked[0][6]


def mutate(text, line, old, new):
    """The text with the row applied on its own line, or on the nearest line
    that still holds its old text, as the mutation runner finds it, and that
    line."""
    lines = text.splitlines(keepends=True)
    if line > len(lines) or lines[line - 1].strip() != old:
        hits = sorted((abs(number - line), number)
                      for number, source in enumerate(lines, 1) if source.strip() == old)
        if not hits or (len(hits) > 1 and hits[0][0] == hits[1][0]):
            raise SystemExit(f"apply_row: no one nearest line holds the row's text")
        line = hits[0][1]
    lines[line - 1] = lines[line - 1].replace(old, new)
    return "".join(lines), line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row")
    parser.add_argument("rtl", type=Path, help="the copy to change")
    args = parser.parse_args()

    file, line, old, new = table_row(args.row)
    path = args.rtl / file
    text, line = mutate(path.read_text(), line, old, new)
    path.write_text(text)
    print(f"apply_row: {args.row} applied to {path}, line {line}")


if __name__ == "__main__":
    main()
