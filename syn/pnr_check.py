#!/usr/bin/env python3
"""Sign-off check of the routed blocks in a `make pnr` work folder."""

import re
import sys
from pathlib import Path

SIGNOFF_LINES = [
    (re.compile(r"^(WC|BC) (setup|hold) slack (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^(WC|BC) (setup|hold) slack at own latency [\d.]+ [\d.]+ (-?\d+(?:\.\d+)?)$"),
     "own"),
    (re.compile(r"^unrouted nets (\d+)$"), "unrouted"),
    (re.compile(r"^core area (\d+(?:\.\d+)?)$"), "core"),
    (re.compile(r"^macros (\d+)$"), "macros"),
]
SLACKS = ["WC setup", "WC hold", "BC setup", "BC hold"]
OWN_SLACKS = [f"{key} own" for key in SLACKS]


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing {path.name}")
    return path.read_text(errors="replace")


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise CheckError(f"no {what}")
    return found[-1]


def signoff(text):
    figures = {}
    for line in text.splitlines():
        for pattern, kind in SIGNOFF_LINES:
            match = pattern.match(line)
            if match:
                if kind == "slack":
                    figures[f"{match[1]} {match[2]}"] = float(match[3])
                elif kind == "own":
                    figures[f"{match[1]} {match[2]} own"] = float(match[3])
                else:
                    figures[kind] = float(match[1])
                break
        else:
            raise CheckError(f"unparsed line in 6_pnr_signoff.rpt: {line!r}")
    for key in SLACKS + OWN_SLACKS + ["unrouted", "core", "macros"]:
        if key not in figures:
            raise CheckError(f"no {key} in 6_pnr_signoff.rpt")
    return figures


def seconds(elapsed):
    total = 0.0
    for part in elapsed.split(":"):
        total = total * 60 + float(part)
    return total


def check(work, block):
    reports = work / "reports" / "asap7" / block / "base"
    logs = work / "logs" / "asap7" / block / "base"
    row = signoff(read(reports / "6_pnr_signoff.rpt"))

    stat = read(reports / "synth_stat.txt")
    row["cells"] = int(last_match(r"^\s*(\d+)\s+[\d.E+]+\s+cells$", stat, "cell count in synth_stat.txt"))

    report_log = read(logs / "6_report.log")
    row["util"] = float(last_match(r"^Design area [\d.]+ um\^2 ([\d.]+)% utilization\.$",
                                   report_log, "design area in 6_report.log"))

    route_log = read(logs / "5_2_route.log")
    row["drc"] = int(last_match(r"Number of violations = (\d+)\.?$", route_log,
                                "violation count in 5_2_route.log"))

    # A stage rerun after the last report leaves that report stale.
    report_time = (reports / "6_pnr_signoff.rpt").stat().st_mtime
    for stage in ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_2_route"]:
        if (logs / f"{stage}.log").is_file() and (logs / f"{stage}.log").stat().st_mtime > report_time:
            raise CheckError(f"6_pnr_signoff.rpt is older than {stage}.log")

    row["time"] = 0.0
    row["memory"] = 0.0
    for stage in ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_2_route",
                  "6_report"]:
        text = read(logs / f"{stage}.log")
        timing = re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.",
                            text)
        if not timing:
            raise CheckError(f"no run time in {stage}.log")
    for path in sorted(logs.glob("*.log")):
        for elapsed, memory in re.findall(
                r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.",
                path.read_text(errors="replace")):
            row["time"] += seconds(elapsed)
            row["memory"] = max(row["memory"], int(memory) / 2**20)

    # The slacks at the block's own routed tree decide. The ones against the
    # unit clock of the run are what repair aimed at, and are only shown.
    faults = []
    for key in SLACKS:
        if row[f"{key} own"] < 0:
            faults.append(f"{key} slack {row[f'{key} own']:+.1f} ps at the block's own clock latency")
    if row["unrouted"]:
        faults.append(f"{row['unrouted']:.0f} unrouted nets")
    if row["drc"]:
        faults.append(f"{row['drc']} DRC violations")
    return row, faults


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py WORK_FOLDER BLOCK...")
    work = Path(sys.argv[1])
    print("| Block | Cells | Macros | Core (µm²) | Util. | WC setup | WC hold | BC setup | "
          "BC hold | Own latency | Unrouted | DRC | Run time | Peak memory | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    failed = 0
    for block in sys.argv[2:]:
        try:
            row, faults = check(work, block)
        except CheckError as error:
            print(f"| {block} |" + " |" * 13 + f" FAIL: {error} |")
            failed += 1
            continue
        result = "PASS" if not faults else "FAIL: " + ", ".join(faults)
        failed += bool(faults)
        print(f"| {block} | {row['cells']:,} | {row['macros']:.0f} | {row['core']:,.0f} | "
              f"{row['util']:.0f}% | {row['WC setup']:+.1f} | {row['WC hold']:+.1f} | "
              f"{row['BC setup']:+.1f} | {row['BC hold']:+.1f} | "
              f"{min(row[key] for key in OWN_SLACKS):+.1f} | {row['unrouted']:.0f} | "
              f"{row['drc']} | {row['time'] / 60:.0f} min | {row['memory']:.1f} GB | {result} |")
    print(f"pnr: {'FAIL' if failed else 'PASS'} ({failed} of {len(sys.argv) - 2} blocks failing)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
