#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants in dv/mutants/mutants.tsv."""

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
SETTLED = ROOT / "dv/mutants/settled.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
HEADER = """\
# Deliberate test bugs. Each row is one fault applied only to a copy of rtl/
# under the mutants build folder, never to the design. Rows are never redrawn.
# A row leaves only when it does not build or its line is gone, and later
# draws only add rows.
"""

# The test that should catch each unit's rows: its own testbench where it has
# one, otherwise the top-level test that exercises it.
UNIT_TESTS = {
    "pwrmon": "top-fence_latency",
    "seq": "top-all_classes",
    "fence": "top-fence_cases",
    "wcq": "test-wcq",
    "rdma": "top-dram_error",
    "bchenc": "test-bchenc",
    "fq": "top-all_classes",
    "ckpt": "top-all_classes",
    "bchdec": "test-bchdec",
    "resume": "top-resume_damage",
    "regs": "top-smoke_dump",
}
ALIASES = {"bch_enc": "bchenc"}

# Operators in a fixed order, each a pattern on the code and its replacement.
# A lone < is a comparison, and <= is left alone because it is usually the
# non-blocking assignment.
OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", lambda m: "!="),
    ("!= to ==", r"(?<![=!])!=(?!=)", lambda m: "=="),
    ("&& to ||", r"&&", lambda m: "||"),
    ("|| to &&", r"\|\|", lambda m: "&&"),
    ("< to <=", r"(?<![<])<(?![<=])", lambda m: "<="),
    ("> to >=", r"(?<![-=>|])>(?![>=])", lambda m: ">="),
    (">= to >", r"(?<![>])>=", lambda m: ">"),
    ("+ to -", r"(?<![+])\+(?![+:=])", lambda m: "-"),
    ("1'b1 to 1'b0", r"(?<![\w'])1'b1(?!\w)", lambda m: "1'b0"),
    ("1'b0 to 1'b1", r"(?<![\w'])1'b0(?!\w)", lambda m: "1'b1"),
    ("! removed", r"!(?!=)", lambda m: ""),
    ("~ removed", r"(?<!\^)~(?![&|^])", lambda m: ""),
    ("constant +1", r"(?<![\w'])(\d+)'([dh])([0-9a-fA-F_]+)(?!\w)", None),
    ("| to &", r"(?<!\|)\|(?![|=-])", lambda m: "&"),
    ("& to |", r"(?<![&~])&(?!&)", lambda m: "|"),
    ("^ to |", r"(?<![~])\^(?!~)", lambda m: "|"),
]

# Control: a line of an if, case or loop condition, a case item label, or an
# assignment or port connection to a name holding one of these words. Data:
# every other line. Declarations are not candidates.
CONTROL_WORDS = re.compile(
    r"state|phase|mode|valid|ready|busy|done|count|cnt|ptr", re.I)
CONDITION = re.compile(
    r"^(end\s+)?(else\s+)?(if|(unique0?\s+|priority\s+)?case[zx]?|while|for)\b")
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|import|module|genvar|function|task|package|endmodule)\b")


def plus_one(match):
    width, base, digits = int(match[1]), match[2], match[3].replace("_", "")
    if base == "d" and not digits.isdigit():
        return None
    value = int(digits, 10 if base == "d" else 16) + 1
    if value >= 1 << width:
        return None
    return f"{width}'{base}{value:{'d' if base == 'd' else 'x'}}"


def unit_of(path):
    name = path.stem[len("psb_"):]
    for alias, unit in ALIASES.items():
        if name == alias or name.startswith(alias + "_"):
            return unit
    for unit in UNIT_TESTS:
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def mask(text, in_block):
    """Blank out comments and strings, keeping column positions."""
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            stop = len(text) if end < 0 else end + 2
            out.append(" " * (stop - i))
            in_block = end < 0
            i = stop
        elif text.startswith("//", i):
            out.append(" " * (len(text) - i))
            break
        elif text.startswith("/*", i):
            in_block = True
        elif text[i] == '"':
            end = text.find('"', i + 1)
            stop = len(text) if end < 0 else end + 1
            out.append(" " * (stop - i))
            i = stop
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def top_level_colon(code):
    depth = 0
    for i, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ":" and depth == 0 and code[i + 1:i + 2] != ":":
            return i
    return -1


def faults(code):
    found = []
    for name, pattern, replace in OPERATORS:
        for match in re.finditer(pattern, code):
            new = plus_one(match) if replace is None else replace(match)
            if new is not None:
                found.append((name, match.start(), match.end(), new))
    return found


def candidates(rtl):
    """Yield (unit, file, line, kind, text, faults) for every mutable line."""
    for path in sorted(rtl.glob("psb_*.sv")):
        unit = unit_of(path)
        source = path.read_text().splitlines()
        if unit is None or any(re.match(r"\s*package\b", s) for s in source):
            continue
        in_block, skip, stack = False, False, []
        depth, case_depth, previous, head = 0, 0, "", ""
        for number, text in enumerate(source, 1):
            code, in_block = mask(text, in_block)
            stripped = code.strip()

            # conditional compilation
            directive = re.match(r"`(ifndef|ifdef|else|elsif|endif)\b\s*(\w*)", stripped)
            if directive:
                word = directive[1]
                if word in ("ifdef", "ifndef"):
                    stack.append(skip)
                    skip = skip or (word == "ifndef" and directive[2] == "SYNTHESIS")
                elif word in ("else", "elsif") and stack:
                    skip = stack[-1]
                elif word == "endif" and stack:
                    skip = stack.pop()
                continue
            if not stripped:
                continue

            # statement context
            continued = depth > 0 or re.search(r"[=?&|^+\-*~!<>({,]$", previous)
            if not continued or stripped.startswith("."):
                head = stripped
            depth += sum(stripped.count(c) for c in "([{") - sum(stripped.count(c) for c in ")]}")
            case_depth += len(re.findall(r"\bcase[zx]?\b", stripped))
            case_depth -= len(re.findall(r"\bendcase\b", stripped))
            previous = stripped
            if skip or DECLARATION.match(head):
                continue

            found = faults(code)
            if not found:
                continue
            # a case item label, alone or ahead of its statement
            statement = head
            colon = top_level_colon(head)
            if case_depth > 0 and colon > 0 and not re.search(r"[?=]", head[:colon]):
                statement = head[colon + 1:].strip()
            target = re.match(r"(assign\s+)?([\w.\[\]\s:+\-]+?)\s*<?=(?!=)", statement) \
                or re.match(r"()\.(\w+)\s*\(", statement)
            control = bool(CONDITION.match(head)) or statement in ("", "begin") \
                or bool(CONDITION.match(statement)) \
                or bool(target and CONTROL_WORDS.search(target[2]))
            yield (unit, path.name, number, "control" if control else "data",
                   text, found)


def changed_lines(since, patterns):
    """(file, line) of every line added or changed in rtl/ since a revision."""
    paths = [f"rtl/{pattern}" for pattern in patterns] or ["rtl"]
    diff = subprocess.run(["git", "diff", "-U0", since, "--", *paths], cwd=ROOT,
                          text=True, capture_output=True, check=True).stdout
    changed, name = set(), None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            name = Path(text[4:]).name if text != "+++ /dev/null" else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and name:
            first, count = int(hunk[1]), int(hunk[2] or 1)
            changed.update((name, first + offset) for offset in range(count))
    return changed


def random_source(seed, path):
    """Fixed bytes for shuf, so the same seed gives the same draw."""
    with open(path, "wb") as out:
        for block in range(1 << 15):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def read_table():
    if not TABLE.exists():
        return []
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#")]
    if rows and rows[0] == COLUMNS:
        rows = rows[1:]
    return [dict(zip(COLUMNS, row)) for row in rows]


def read_settled():
    """Rows shown equivalent or waived: id to outcome, reasons in mutants.rst."""
    if not SETTLED.exists():
        return {}
    pairs = [line.split("\t")[:2] for line in SETTLED.read_text().splitlines()
             if line and not line.startswith("#")]
    settled = {row_id: outcome for row_id, outcome in pairs}
    if sum(outcome == "waived" for outcome in settled.values()) > 2:
        raise SystemExit("more than two waived rows")
    return settled


def draw(args):
    rows = read_table()
    notes = TABLE.read_text().splitlines() if TABLE.exists() else []
    if rows and not args.add:
        raise SystemExit(f"{TABLE.name} already holds {len(rows)} rows and rows are "
                         "never redrawn (--add with a new seed adds rows)")
    if f"# draw seed {args.seed}" in {line.split(",")[0] for line in notes}:
        raise SystemExit(f"seed {args.seed} was drawn before")

    # one shuffle of every candidate line not already in the table
    # Rows are matched on their lines as they are now, because the files
    # shift after a draw.
    used = {(row["file"], locate(row, ROOT / "rtl")[0]) for row in rows}
    pool = {f"{c[1]}:{c[2]}": c for c in candidates(ROOT / "rtl")
            if (c[1], c[2]) not in used}
    if args.since:
        changed = changed_lines(args.since, args.files)
        pool = {key: c for key, c in pool.items() if (c[1], c[2]) in changed}
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    source = build / f"random_{args.seed}.bin"
    random_source(args.seed, source)
    order = subprocess.run(["shuf", f"--random-source={source}"],
                           input="\n".join(sorted(pool)) + "\n", text=True,
                           capture_output=True, check=True).stdout.split()

    # the first control lines and the first data lines, half each, or
    # lines of one kind only to restore the balance after rows have left
    quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind:
        quota = {kind: args.count if kind == args.kind else 0 for kind in quota}
    taken = {"control": 0, "data": 0}
    chosen = []
    for key in order:
        kind = pool[key][3]
        if taken[kind] < quota[kind]:
            taken[kind] += 1
            chosen.append(pool[key])
    if len(chosen) < args.count:
        raise SystemExit(f"only {len(chosen)} lines fit the draw")

    # one fault per line, from the operators that apply
    lines = [f"# draw seed {args.seed}, {args.count} {args.kind or ''} rows".replace("  ", " ")]
    if args.since:
        lines[0] += f" on the lines changed since {args.since} in {' '.join(args.files) or 'rtl'}"
    if not notes:
        lines = [HEADER.rstrip("\n")] + lines + ["\t".join(COLUMNS)]
    names = [operator[0] for operator in OPERATORS]
    # ids of rows that have left are not used again
    gone = [int(m[1]) for m in re.finditer(r"^# m(\d+) left", "\n".join(notes), re.M)]
    start = 1 + max([int(row["id"][1:]) for row in rows] + gone, default=0)
    for number, (unit, name, line, kind, text, found) in enumerate(chosen, start):
        pick = random.Random(f"{args.seed}:{name}:{line}")
        operator = pick.choice(sorted({f[0] for f in found}, key=names.index))
        _, begin, end, new = pick.choice([f for f in found if f[0] == operator])
        mutated = text[:begin] + new + text[end:]
        lines.append("\t".join([f"m{number:02d}", unit, name, str(line), kind,
                                text.strip(), mutated.strip(), UNIT_TESTS[unit]]))
    with open(TABLE, "a") as out:
        out.write("\n".join(lines) + "\n")
    print(f"drew {len(chosen)} rows into {TABLE.name}")


def shadow(folder, source):
    """A private copy of the repository for one run."""
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(source, folder, symlinks=True)


def link(folder, pairs):
    """Links in a build folder to builds made elsewhere, as (name, target)."""
    for name, target in pairs:
        (folder / name).parent.mkdir(parents=True, exist_ok=True)
        (folder / name).symlink_to(Path(target).resolve())


def make(copy, build, targets, timeout, extra=()):
    """Run make on the copy with its own RTL, into the build folder given."""
    # Run make inside the copy as well as passing RTL, because some fragments
    # name rtl/ directly and would otherwise build the clean design.
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    # The copies build the top without coverage, which only the tests of the
    # design need, and with the tests' own code unoptimized, because the rows'
    # tests are short and the compile is not.
    command = ["make", "-C", str(copy), f"RTL={copy / 'rtl'}", f"BUILD={build}",
               "TOP_COVERAGE=0", "TOP_TEST_OPT=0", *extra, *targets]
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with open(build / "make.log", "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        child = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                 env=env, start_new_session=True)
        try:
            status = child.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(child.pid, signal.SIGTERM)
            try:
                child.wait(timeout=20)
            except subprocess.TimeoutExpired:
                os.killpg(child.pid, signal.SIGKILL)
                child.wait()
            return "time-out", time.time() - start
    # Some fragments print their FAIL line for a failed build too, so the
    # compiler's own messages decide first.
    log = (build / "make.log").read_text()
    seconds = time.time() - start
    if status == 0:
        return "survived", seconds
    if re.search(r"%Error: (Exiting due to|Command Failed)|^\S+:\d+:\d+: error:|build failed", log, re.M):
        return "build error", seconds
    return ("killed" if re.search(r"^\S+: FAIL", log, re.M) else "build error"), seconds


def locate(row, rtl):
    """The row's line now: its own number if it still holds the old text,
    else the line nearest to it that does, else None and the reason. Two
    lines at the same distance are a tie and count as gone."""
    path = rtl / row["file"]
    if not path.exists():
        return None, "file gone"
    source = path.read_text().splitlines()
    line = int(row["line"])
    hits = sorted((abs(n - line), n) for n, text in enumerate(source, 1)
                  if text.strip() == row["old"])
    if not hits:
        return None, "old text found on 0 lines"
    if len(hits) > 1 and hits[0][0] == hits[1][0]:
        return None, f"old text found on {len(hits)} lines, two nearest at one distance"
    return hits[0][1], ""


# Every row of a run sits in one copy of the RTL behind a select that the
# simulation reads from +mutant=<row number>, as mcy does. With no row
# selected the copy computes exactly what the design does, and with row n
# selected exactly what the design with that one line changed does. One
# build then serves every row.
SELECT = "mutant_select"
DECLARE = (f"  int unsigned {SELECT};  initial if (!$value$plusargs(\"mutant=%d\", "
           f"{SELECT})) {SELECT} = 0;")
# A package has no initial block, so there the select is a package variable
# whose initial value reads the plusarg.
PACKAGE_DECLARE = ("  function automatic int unsigned mutant_plusarg(); int unsigned v; "
                   "if (!$value$plusargs(\"mutant=%d\", v)) v = 0; return v; endfunction"
                   f"  int unsigned {SELECT} = mutant_plusarg();")


def closing(code, open_at):
    depth = 0
    for i in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[i], 0)
        if depth == 0:
            return i
    raise ValueError(f"no closing parenthesis in: {code}")


def selected(old, new, number):
    """One statement, if head or loop head that acts as new while row number is
    selected."""
    pick = f"({SELECT} == {number})"
    head = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", old)
    if head:
        other = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", new)
        if not other or other[1] != head[1]:
            raise ValueError(f"if heads differ: {old} / {new}")
        old_end, new_end = closing(old, head.end() - 1), closing(new, other.end() - 1)
        old_cond, old_rest = old[head.end():old_end], old[old_end + 1:]
        new_cond, new_rest = new[other.end():new_end], new[new_end + 1:]
        if old_rest == new_rest:
            return f"{head[1]}({pick} ? ({new_cond}) : ({old_cond})){old_rest}"
        if old_cond == new_cond:
            return f"{head[1]}({old_cond}) " + selected(old_rest.strip(), new_rest.strip(), number)
        raise ValueError(f"fault in two places: {old} / {new}")
    loop = re.match(r"for\s*\(", old)
    if loop:
        other = re.match(r"for\s*\(", new)
        if not other:
            raise ValueError(f"loop heads differ: {old} / {new}")
        old_end, new_end = closing(old, loop.end() - 1), closing(new, other.end() - 1)
        old_parts = old[loop.end():old_end].split(";")
        new_parts = new[other.end():new_end].split(";")
        if (len(old_parts) != 3 or len(new_parts) != 3 or old[old_end:] != new[new_end:]
                or [part.strip() for part in old_parts[::2]]
                != [part.strip() for part in new_parts[::2]]):
            raise ValueError(f"loop fault outside its condition: {old} / {new}")
        init, cond, step = (part.strip() for part in old_parts)
        return f"for ({init}; {pick} ? ({new_parts[1].strip()}) : ({cond}); {step}{old[old_end:]}"
    shape = r"(assign\s+)?(.+?)\s*(<=|=)(?!=)\s*(.*);$"
    old_parts, new_parts = re.match(shape, old), re.match(shape, new)
    if not old_parts or not new_parts or old_parts.group(1, 2, 3) != new_parts.group(1, 2, 3):
        raise ValueError(f"not an assignment with one right-hand side: {old} / {new}")
    target = (old_parts[1] or "") + old_parts[2]
    return f"{target} {old_parts[3]} {pick} ? ({new_parts[4]}) : ({old_parts[4]});"


def statement(source, line):
    """Masked code of the statement or if head that starts on the line, and
    the last line it takes."""
    code, last, depth = [], line - 1, 0
    while last < len(source):
        text = mask(source[last], False)[0].strip()
        code.append(text)
        depth += text.count("(") - text.count(")")
        joined = " ".join(code)
        if depth == 0 and re.search(r"(;|\bbegin)$", joined):
            return code, last + 1
        last += 1
    raise ValueError(f"statement at line {line} does not end")


def start_of(source, line):
    """The line on which the statement that holds the given line starts: the
    line itself, or, for a continuation line, the first line after the
    nearest line above that ends a statement or opens a block."""
    first = line
    while first > 1:
        above = mask(source[first - 2], False)[0].strip()
        if above == "" or re.search(r"(;|\bbegin|\bend|\belse)$", above):
            break
        first -= 1
    return first


def build_copy(rows, folder, source):
    """The copy of the repository with every row behind the select."""
    shadow(folder, source)
    spans, notes = {}, {}
    for row in rows:
        line, reason = locate(row, folder / "rtl")
        if line is None:
            notes[row["id"]] = ("line gone", reason)
            continue
        path = folder / "rtl" / row["file"]
        lines = path.read_text().splitlines()
        first = start_of(lines, line)
        code, last = statement(lines, first)
        new = list(code)
        new[line - first] = mask(row["new"], False)[0].strip()
        text = selected(" ".join(code), " ".join(new), int(row["id"][1:]))
        taken = spans.setdefault(row["file"], [])
        if any(first <= end and start <= last for start, end, _ in taken):
            raise SystemExit(f"{row['id']} shares a statement with another row")
        taken.append((first, last, text))
        notes[row["id"]] = ("", "" if line == int(row["line"]) else f"line now {line}")

    # the select is declared on the line that closes the port list, or on the
    # package line, so that line numbers stay as in the design
    listing = []
    for name, taken in spans.items():
        path = folder / "rtl" / name
        lines = path.read_text().splitlines()
        for start, end, text in taken:
            indent = lines[start - 1][:len(lines[start - 1]) - len(lines[start - 1].lstrip())]
            lines[start - 1] = indent + text
            for number in range(start, end):
                lines[number] = ""
            listing.append(f"{name}:{start}: {text}")
        module = next((n for n, text in enumerate(lines) if re.match(r"\s*module\b", text)), None)
        if module is None:
            package = next(n for n, text in enumerate(lines) if re.match(r"\s*package\b", text))
            lines[package] = lines[package].rstrip() + PACKAGE_DECLARE
        else:
            ports = next(n for n in range(module, len(lines))
                         if re.match(r"\s*\);\s*$", lines[n]))
            lines[ports] = lines[ports].rstrip() + DECLARE
        path.write_text("\n".join(lines) + "\n")
    (folder / "mutants.txt").write_text("\n".join(sorted(listing)) + "\n")
    return notes


# Build folders that a row shares with the copy's own build. The wcq and fq
# testbenches are rebuilt every time their test runs, so each row builds its own.
SHARED_BUILDS = ["top/small", "top/large", "bch/bchenc", "bch/bchdec",
                 "bch/bchdec_gf6", "bch/vectors"]


def run_row(row, copy, build, timeout):
    folder = build / "rows" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    link(folder, [(name, build / "base" / name) for name in SHARED_BUILDS
                  if (build / "base" / name).exists()])
    return make(copy, folder, [row["test"]], timeout,
                [f"SIM_ARGS=+mutant={int(row['id'][1:])}"])


def run(args):
    rows = [row for row in read_table()
            if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if args.test:
        rows = [row | {"test": args.test} for row in rows]
    if not rows:
        raise SystemExit("no rows selected")
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    settled = read_settled()
    active = [row for row in rows if row["id"] not in settled]

    # One snapshot of the repository serves every run, so that edits made
    # while the rows run cannot mix two versions of the RTL or testbench.
    skip = {".git", "build"}
    if build.resolve().is_relative_to(ROOT):
        skip.add(build.resolve().relative_to(ROOT).parts[0])
    if (build / "source").exists():
        shutil.rmtree(build / "source")
    shutil.copytree(ROOT, build / "source", symlinks=True,
                    ignore=lambda folder, names: skip & set(names) if Path(folder) == ROOT else [])
    copy = build / "copy"
    notes = build_copy(active, copy, build / "source")

    # Every test is built once and run with no row selected. One make call
    # builds each testbench once however many tests share it.
    tests = sorted({row["test"] for row in active if not notes[row["id"]][0]})
    base = build / "base"
    if base.exists():
        shutil.rmtree(base)
    link(base, [pair.split("=", 1) for pair in args.link])
    outcome, seconds = make(copy, base, tests, args.base_timeout, ["-k", f"-j{args.jobs}"])
    log = (base / "make.log").read_text()
    failed = set(re.findall(r"^make: \*\*\* \[[^\]]*: (\S+)\] Error", log, re.M))
    failed |= set(re.findall(r"^make: Target '(\S+)' not remade", log, re.M))
    baseline = {test: outcome != "time-out" and test not in failed for test in tests}
    print(f"baseline builds and runs: {outcome if outcome == 'time-out' else 'done'}, {seconds:.0f} s")
    for test, passed in baseline.items():
        print(f"baseline {test}: {'PASS' if passed else 'FAIL'}")

    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    futures = {row["id"]: pool.submit(run_row, row, copy, build, args.timeout)
                for row in active if not notes[row["id"]][0] and baseline[row["test"]]}
    results = []
    for row in rows:
        if row["id"] in settled:
            result, seconds, note = settled[row["id"]], 0.0, "not run, see mutants.rst"
        elif notes[row["id"]][0]:
            (result, note), seconds = notes[row["id"]], 0.0
        elif row["id"] in futures:
            result, seconds = futures[row["id"]].result()
            note = notes[row["id"]][1]
        else:
            result, seconds, note = "not run", 0.0, "test fails on the copy with no row selected"
        results.append(row | {"result": result, "seconds": f"{seconds:.0f}", "note": note})
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {result}"
              + (f" ({note})" if note else ""))

    # rows not run this time keep their last result
    fields = ["id", "unit", "file", "line", "kind", "test", "result", "seconds", "note"]
    table = build / "results.tsv"
    kept = {}
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            kept[line.split("\t")[0]] = line
    kept.update({r["id"]: "\t".join(r[f] for f in fields) for r in results})
    table.write_text("\n".join(["\t".join(fields)] + [kept[k] for k in sorted(kept)]) + "\n")
    counts = {name: sum(r["result"] == name for r in results)
              for name in ("killed", "equivalent", "waived", "survived", "build error",
                           "time-out", "line gone", "not run")}
    print("mutants: " + ", ".join(f"{n} {name}" for name, n in counts.items()))
    passed = counts["killed"] + counts["equivalent"] + counts["waived"] == len(results)
    print(f"mutants: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", type=int, default=2026)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--add", action="store_true")
    drawing.add_argument("--kind", choices=["control", "data"])
    drawing.add_argument("--since", help="draw only lines changed since this git revision")
    drawing.add_argument("--files", nargs="*", default=[],
                         help="with --since, rtl/ file patterns to draw from")
    running = commands.add_parser("run")
    running.add_argument("--units", nargs="*", default=[])
    running.add_argument("--ids", nargs="*", default=[])
    running.add_argument("--test", help="run the rows against this target instead of their own")
    running.add_argument("-j", "--jobs", type=int, default=3)
    running.add_argument("--timeout", type=int, default=600)
    running.add_argument("--base-timeout", type=int, default=3600,
                         help="wall-clock limit of the builds and the runs with no row selected")
    running.add_argument("--link", nargs="*", default=[],
                         help="path=target, linked into every row's build folder")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
