#!/usr/bin/env python3
"""Apply one row of the mutation table to a copy of the RTL."""

import argparse
import csv
from pathlib import Path

TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row")
    parser.add_argument("rtl", type=Path, help="the copy to change")
    args = parser.parse_args()

    with open(TABLE, newline="") as table:
        rows = [r for r in csv.reader(table, delimiter="\t") if r and not r[0].startswith("#")]
    picked = [r for r in rows if r[0] == args.row]
    if len(picked) != 1:
        raise SystemExit(f"apply_row: {len(picked)} rows named {args.row}")
    file, line, old, new = picked[0][2], int(picked[0][3]), picked[0][5], picked[0][6]

    # the row's own line, or the one line that still holds its text
    path = args.rtl / file
    lines = path.read_text().splitlines(keepends=True)
    if line > len(lines) or lines[line - 1].strip() != old:
        hits = [number for number, text in enumerate(lines, 1) if text.strip() == old]
        if len(hits) != 1:
            raise SystemExit(f"apply_row: {len(hits)} lines of {file} hold the row's text")
        line = hits[0]
    lines[line - 1] = lines[line - 1].replace(old, new)
    path.write_text("".join(lines))
    print(f"apply_row: {args.row} applied to {path}, line {line}")


if __name__ == "__main__":
    main()
