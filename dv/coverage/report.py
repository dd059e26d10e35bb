#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point report
# =============================================================================
"""Read a merged Verilator coverage file and report per unit and in total.

Usage: report.py DATA [--exclusions FILE] [--target PERCENT]

Lines and branches of the files in rtl/etn_top.f are reported per file and in
total, those of rtl/etn_sva.f apart, and every cover property of dv/cover by
name. The exit status is 1 when a total is below the target, a cover point is
missed and not excluded, a cover point or a shipped file has no data, the
cover points of the modules and of the test plan table differ, an exclusion
has no reason or matches nothing, or a line of any input cannot be parsed.
"""

import argparse
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Point types and the kinds of line point that are arms of a decision
LINE_TYPES = {"line", "branch"}
ARM_KINDS = {"if", "else", "elsif", "case"}
BLOCK_KINDS = {"block"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}

RECORD = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")
COVER = re.compile(r"^\s*cover\s+property\b")


class ParseError(Exception):
    pass


def relative(path):
    full = path if os.path.isabs(path) else os.path.join(ROOT, path)
    return os.path.relpath(os.path.normpath(full), ROOT)


def file_list(name):
    files = []
    with open(os.path.join(ROOT, name)) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#") or text.startswith("//"):
                continue
            if text.startswith("-") or text.startswith("+"):
                raise ParseError(f"{name}:{number}: option in file list: {text}")
            files.append(relative(text))
    return files


def line_set(spec, fallback):
    lines = set()
    for part in spec.split(","):
        if re.fullmatch(r"\d+", part):
            lines.add(int(part))
        elif re.fullmatch(r"\d+-\d+", part):
            first, last = map(int, part.split("-"))
            lines.update(range(first, last + 1))
        else:
            raise ParseError(f"line range '{spec}'")
    return lines or {fallback}


# =============================================================================
# Coverage data
# =============================================================================
def read_points(path):
    """Points keyed by file, line, column, type and kind, summed over
    instances, with the union of their source lines."""
    points = {}
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(text)
            if not match:
                raise ParseError(f"{path}:{number}: not a coverage record: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                if "\x02" not in item:
                    raise ParseError(f"{path}:{number}: field without value: {item!r}")
                key, value = item.split("\x02", 1)
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ParseError(f"{path}:{number}: no '{key}' field")
            kind_type = fields["t"]
            kind = fields["o"]
            if kind_type not in LINE_TYPES and kind_type != "user":
                raise ParseError(f"{path}:{number}: unknown point type '{kind_type}'")
            if kind_type == "line" and kind not in ARM_KINDS | BLOCK_KINDS:
                raise ParseError(f"{path}:{number}: unknown line point '{kind}'")
            if kind_type == "branch" and kind not in BRANCH_KINDS:
                raise ParseError(f"{path}:{number}: unknown branch point '{kind}'")
            line = int(fields["l"])
            key = (relative(fields["f"]), line, fields.get("n", ""), kind_type, kind)
            lines = line_set(fields["S"], line) if "S" in fields else {line}
            point = points.setdefault(key, {"count": 0, "lines": set(), "names": set()})
            point["count"] += int(match.group(2))
            point["lines"] |= lines
            if kind_type == "user":
                point["names"].add(kind)
    return points


# =============================================================================
# Exclusions
# =============================================================================
def read_exclusions(path):
    """Rows "lines FILE FIRST[-LAST] reason", "text FILE REGEX reason",
    "function FILE NAME reason", "arm FILE REGEX KIND reason" and
    "cover NAME reason"."""
    rows = []
    if not path:
        return rows
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 3)
            kind = parts[0]
            if kind == "cover" and len(parts) >= 3:
                reason = text.split(None, 2)[2]
                rows.append({"kind": kind, "name": parts[1], "reason": reason, "where": number, "used": 0})
            elif kind == "arm" and len(text.split(None, 4)) == 5:
                parts = text.split(None, 4)
                if parts[3] not in ARM_KINDS | BRANCH_KINDS:
                    raise ParseError(f"{path}:{number}: no branch point kind '{parts[3]}'")
                rows.append({"kind": kind, "file": relative(parts[1]), "pattern": re.compile(parts[2]),
                             "point": parts[3], "reason": parts[4], "where": number, "used": 0})
            elif kind == "function" and len(parts) == 4:
                rows.append({"kind": kind, "file": relative(parts[1]), "name": parts[2], "reason": parts[3],
                             "where": number, "used": 0})
            elif kind in ("lines", "text") and len(parts) == 4:
                row = {"kind": kind, "file": relative(parts[1]), "reason": parts[3], "where": number, "used": 0}
                if kind == "lines":
                    row["lines"] = line_set(parts[2], 0)
                else:
                    row["pattern"] = re.compile(parts[2])
                rows.append(row)
            else:
                raise ParseError(f"{path}:{number}: not an exclusion row: {text}")
            if len(rows[-1]["reason"].split()) < 3:
                raise ParseError(f"{path}:{number}: exclusion without a reason")
    return rows


def excluded_lines(rows, sources):
    lines = defaultdict(set)
    for row in rows:
        text = sources.get(row["file"], [])
        if row["kind"] == "text":
            row["lines"] = {number for number, source in enumerate(text, 1) if row["pattern"].search(source)}
        elif row["kind"] == "function":
            row["lines"] = set()
            inside = False
            for number, source in enumerate(text, 1):
                if re.search(r"\bfunction\b.*\b" + re.escape(row["name"]) + r"\s*\(", source):
                    inside = True
                if inside:
                    row["lines"].add(number)
                    if re.search(r"\bendfunction\b", source):
                        inside = False
        if row["kind"] not in ("cover", "arm"):
            lines[row["file"]] |= row["lines"]
    return lines


def excluded_arm(rows, sources, path, line, kind):
    """The arm row that leaves out this one branch point, if any."""
    for row in rows:
        if row["kind"] == "arm" and row["file"] == path and row["point"] == kind:
            text = sources.get(path, [])
            if 0 < line <= len(text) and row["pattern"].search(text[line - 1]):
                return row
    return None


# =============================================================================
# Cover properties declared in the cover modules
# =============================================================================
def declared_covers():
    names = {}
    folder = os.path.join(ROOT, "dv", "cover")
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        with open(os.path.join(folder, name)) as handle:
            text = handle.read().splitlines()
        for index, line in enumerate(text):
            if COVER.match(line):
                label = LABEL.match(text[index - 1]) if index else None
                if not label:
                    raise ParseError(f"dv/cover/{name}:{index + 1}: cover property without a label")
                names[label.group(1)] = f"dv/cover/{name}"
    return names


# =============================================================================
# Cover points listed in the test plan
# =============================================================================
PLAN = os.path.join("doc", "test_plan.rst")
PLAN_SECTION = "7.3 Cover points"


def planned_covers():
    """Name and module of every row of the cover point table of the plan."""
    with open(os.path.join(ROOT, PLAN)) as handle:
        text = handle.read().splitlines()
    if PLAN_SECTION not in text:
        raise ParseError(f"{PLAN}: no section '{PLAN_SECTION}'")
    rules = 0
    names = {}
    for number, line in enumerate(text[text.index(PLAN_SECTION):], text.index(PLAN_SECTION) + 1):
        if re.fullmatch(r"=+( +=+)+", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules != 2 or not line.strip() or line[0] == " ":
            continue
        fields = line.split()
        if len(fields) < 3 or not re.fullmatch(r"\w+", fields[0]) or not re.fullmatch(r"\w+", fields[1]):
            raise ParseError(f"{PLAN}:{number}: not a cover point row: {line}")
        names[fields[0]] = fields[1]
    if rules != 3 or not names:
        raise ParseError(f"{PLAN}: cover point table of section {PLAN_SECTION} not found whole")
    return names


# =============================================================================
# Report
# =============================================================================
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(points, files, excluded, report_rows, sources):
    """Per-file line and branch counts, with exclusions applied."""
    table = {}
    for name in files:
        lines = {}
        branches = []
        arms = []
        for (path, _line, _column, kind_type, kind), point in points.items():
            if path != name or kind_type == "user":
                continue
            arm = excluded_arm(report_rows, sources, name, _line, kind)
            if arm:
                arm["used"] += 1
                continue
            kept = point["lines"] - excluded.get(name, set())
            for row in report_rows:
                if row["kind"] not in ("cover", "arm") and row["file"] == name and row["lines"] & point["lines"]:
                    row["used"] += 1
            if not kept:
                continue
            for line in kept:
                lines[line] = lines.get(line, False) or point["count"] > 0
            if (kind_type == "line" and kind in ARM_KINDS) or kind_type == "branch":
                branches.append(point["count"] > 0)
                if not point["count"]:
                    arms.append(f"{_line}:{kind}")
        missed = sorted(line for line, hit in lines.items() if not hit)
        table[name] = (sum(lines.values()), len(lines), sum(branches), len(branches), missed, arms)
    return table


def print_table(title, table):
    print(f"{title}")
    print(f"  {'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name, (lh, lt, bh, bt, _, _) in table.items():
        for i, value in enumerate((lh, lt, bh, bt)):
            totals[i] += value
        mark = "" if percent(lh, lt) >= args.target and percent(bh, bt) >= args.target else "  below"
        if not lt and not bt:
            mark = "  no points"
        print(f"  {os.path.basename(name):34} {lh:5}/{lt:<5} {percent(lh, lt):5.1f} {bh:5}/{bt:<5} {percent(bh, bt):5.1f}{mark}")
    lh, lt, bh, bt = totals
    print(f"  {'total':34} {lh:5}/{lt:<5} {percent(lh, lt):5.1f} {bh:5}/{bt:<5} {percent(bh, bt):5.1f}")
    return totals


def main():
    try:
        points = read_points(args.data)
        shipped = [name for name in file_list("rtl/etn_top.f")]
        checkers = [name for name in file_list("rtl/etn_sva.f")]
        rows = read_exclusions(args.exclusions)
        declared = declared_covers()
        planned = planned_covers()
    except (OSError, ParseError, re.error) as error:
        print(f"report.py: {error}")
        return 1

    sources = {}
    for name in shipped + checkers:
        with open(os.path.join(ROOT, name)) as handle:
            sources[name] = handle.read().splitlines()
    excluded = excluded_lines(rows, sources)
    failures = []

    # Lines and branches
    shipped_table = measure(points, shipped, excluded, rows, sources)
    totals = print_table("Shipped RTL (rtl/etn_top.f)", shipped_table)
    print()
    print_table("Bound checkers (rtl/etn_sva.f), reported apart", measure(points, checkers, excluded, rows, sources))
    lh, lt, bh, bt = totals
    if percent(lh, lt) < args.target:
        failures.append(f"shipped lines {percent(lh, lt):.1f} % below {args.target:.0f} %")
    if percent(bh, bt) < args.target:
        failures.append(f"shipped branches {percent(bh, bt):.1f} % below {args.target:.0f} %")
    if not lt:
        failures.append("no line points for the shipped RTL")

    # Lines missed, for the hole list
    if args.holes:
        print()
        print("Lines and branch arms missed")
        for name, (_, _, _, _, missed, arms) in shipped_table.items():
            if missed:
                print(f"  {name} lines: {compress(missed)}")
            if arms:
                print(f"  {name} arms: {' '.join(sorted(arms, key=lambda arm: int(arm.split(':')[0])))}")

    # Cover points
    hits = defaultdict(int)
    found = set()
    for (path, _line, _column, kind_type, kind), point in points.items():
        if kind_type == "user" and path.startswith("dv/cover/"):
            hits[kind] += point["count"]
            found.add(kind)
    waived = {row["name"]: row for row in rows if row["kind"] == "cover"}
    print()
    print("Cover points")
    for name in sorted(declared):
        if name not in found:
            state = "NO DATA"
            failures.append(f"cover point {name} has no data")
        elif hits[name]:
            state = "hit"
        elif name in waived:
            state = "missed, excluded"
            waived[name]["used"] += 1
        else:
            state = "MISSED"
            failures.append(f"cover point {name} missed")
        print(f"  {name:28} {hits.get(name, 0):10}  {state}")
    for name in sorted(found - set(declared)):
        failures.append(f"cover point {name} in the data but in no cover module")
    for name, module in sorted(planned.items()):
        if name not in declared:
            failures.append(f"cover point {name} of the test plan is in no cover module")
        elif os.path.basename(declared[name]) != module + ".sv":
            failures.append(f"cover point {name} is in {declared[name]}, the test plan gives {module}")
    for name in sorted(set(declared) - set(planned)):
        failures.append(f"cover point {name} of {declared[name]} is not in the test plan")

    for row in rows:
        if row["kind"] == "cover" and row["name"] in hits and hits[row["name"]]:
            row["used"] += 1
        if not row["used"]:
            failures.append(f"exclusion on line {row['where']} matches nothing")

    print()
    if failures:
        for text in failures:
            print(f"FAIL {text}")
        return 1
    print("coverage: PASS")
    return 0


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--holes", action="store_true", help="list the lines missed per file")
    args = parser.parse_args()
    sys.exit(main())
