#!/usr/bin/env python3
"""Line and branch coverage of the rtl/ files from a merged Verilator .dat."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

REGIONS = {}


def parse_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as dat:
        for row in dat:
            if not row.startswith("C '"):
                continue
            keys, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in keys.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def expand_lines(spec, default):
    lines = set()
    for part in (spec or str(default)).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def synthesis_off_lines(name):
    # Lines from `ifndef SYNTHESIS to its `endif, both included
    lines = set()
    start = None
    with open(name, encoding="utf-8") as source:
        for number, row in enumerate(source, 1):
            text = row.strip()
            if text.startswith("`ifndef SYNTHESIS"):
                start = number
            elif start and text.startswith("`endif"):
                lines.update(range(start, number + 1))
                start = None
    return lines


def function_lines(name, function):
    # Lines of one function, from its header to endfunction
    lines = set()
    start = None
    header = re.compile(r"\bfunction\b.*\b" + re.escape(function) + r"\s*\(")
    with open(name, encoding="utf-8") as source:
        for number, row in enumerate(source, 1):
            if start is None and header.search(row):
                start = number
            elif start and row.strip().startswith("endfunction"):
                lines.update(range(start, number + 1))
                break
    return lines


def read_exclusions(path):
    # One exclusion a line: file glob, lines (a number, a range,
    # ifndef-SYNTHESIS for those regions of the file or function:<name>)
    # and a written reason
    exclusions = []
    with open(path, encoding="utf-8") as text:
        for number, row in enumerate(text, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            fields = row.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            exclusions.append((fields[0], fields[1], fields[2], number))
    return exclusions


def excluded_lines(exclusions, used, name, lines):
    hits = set()
    for glob, spec, _, number in exclusions:
        if not fnmatch.fnmatch(name, glob):
            continue
        if (name, spec) not in REGIONS:
            if spec == "ifndef-SYNTHESIS":
                REGIONS[(name, spec)] = synthesis_off_lines(name)
            elif spec.startswith("function:"):
                REGIONS[(name, spec)] = function_lines(name, spec.split(":", 1)[1])
            else:
                REGIONS[(name, spec)] = expand_lines(spec, 0)
        overlap = lines & REGIONS[(name, spec)]
        if overlap:
            used.add(number)
            hits |= overlap
    return hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    used = set()

    # Merge the points of every instance and build by file, line, column and kind
    line_hits = defaultdict(dict)
    branches = defaultdict(dict)
    covers = {}
    for point in parse_points(args.dat):
        name = point.get("f", "")
        if not name.startswith("rtl/"):
            continue
        line = int(point.get("l", 0))
        kind = point.get("t")
        if kind == "user":
            key = (name, line, point.get("o", ""))
            covers[key] = covers.get(key, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        # An implicit else has no statement lines of its own
        lines = expand_lines(point.get("S"), line)
        if kind == "branch" and not point.get("S"):
            lines = set()
        if kind == "branch":
            if excluded_lines(exclusions, used, name, {line}):
                continue
            key = (line, point.get("n", ""), point.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + point["count"]
        for number in lines - excluded_lines(exclusions, used, name, lines):
            line_hits[name][number] = line_hits[name].get(number, 0) + point["count"]

    # Per-file table
    rows = []
    for name in sorted(set(line_hits) | set(branches)):
        lines = line_hits[name]
        taken = branches[name]
        rows.append((name,
                     sum(1 for count in lines.values() if count), len(lines),
                     sum(1 for count in taken.values() if count), len(taken)))

    width = max(len(row[0]) for row in rows) if rows else 10
    print(f"{'file':<{width}}  {'lines':>18}  {'branches':>18}")
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{name:<{width}}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")

    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    print(f"{'total':<{width}}  {line_hit:>5}/{line_total:<5} {line_figure:5.1f}%"
          f"  {branch_hit:>5}/{branch_total:<5} {branch_figure:5.1f}%")

    hit_covers = sum(1 for count in covers.values() if count)
    print(f"cover properties: {hit_covers} of {len(covers)} hit")
    for (name, line, label), count in sorted(covers.items()):
        print(f"  {name}:{line} {label or 'cover'}: {count}")

    unused = [number for _, _, _, number in exclusions if number not in used]
    for number in unused:
        print(f"coverage: exclusion on line {number} of {args.exclusions} matches no point")

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as out:
            for name in sorted(line_hits):
                missed = sorted(number for number, count in line_hits[name].items() if not count)
                missed_branches = sorted((line, label) for (line, _, label), count
                                         in branches[name].items() if not count)
                if not missed and not missed_branches:
                    continue
                out.write(f"{name}\n")
                if missed:
                    out.write(f"  lines: {' '.join(str(number) for number in missed)}\n")
                if missed_branches:
                    out.write("  branches: " +
                              " ".join(f"{line}:{label}" for line, label in missed_branches) + "\n")

    if not rows:
        print("coverage: no rtl/ points in the data")
        return 1
    if line_figure >= args.target and branch_figure >= args.target and not unused:
        print(f"coverage: target met, lines {line_figure:.1f}% and branches {branch_figure:.1f}%"
              f" against {args.target:g}%")
        return 0
    print(f"coverage: below target, lines {line_figure:.1f}% and branches {branch_figure:.1f}%"
          f" against {args.target:g}%")
    return 1


if __name__ == "__main__":
    sys.exit(main())
