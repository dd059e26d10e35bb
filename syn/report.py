#!/usr/bin/env python3
# =============================================================================
# report.py : standard cells per unit after synthesis
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

CELL_LIMIT = 60_000
EXIT_UNREAD = 1
EXIT_MISS = 2
EXIT_UNCHECKED = 3
DEFAULT_ENGINES = 16
DEFAULT_DEPTH = 6
MACRO_PATTERN = re.compile(r"^(fakeram|fakeregfile)")
SEQUENTIAL_PATTERN = re.compile(r"^(DFF|SDF|DHL|DLL|ICG)")

# Table rows, in order, keyed by the module name of each top-level instance
UNITS = [
    ("etn_event_in", "etn_event_in"),
    ("etn_binning", "etn_binning"),
    ("etn_bin_bank", "etn_bin_bank"),
    ("etn_engine", "engines"),
    ("etn_score_reduce", "etn_score_reduce"),
    ("etn_decision", "etn_decision"),
    ("etn_latency_seq", "etn_latency_seq"),
    ("etn_model_loader", "etn_model_loader"),
    ("etn_spy", "etn_spy"),
    ("etn_playback", "etn_playback"),
    ("etn_axi_port", "etn_axi_port"),
    ("etn_regs", "etn_regs"),
]

SECTION = re.compile(r"^=== (.+) ===$")
COUNT_LINE = re.compile(r"^\s*(\d+|-)\s+(\S+)\s+(\S.*?)\s*$")
HIERARCHY_TOP = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$")
AREA_LINE = re.compile(r"^(Chip area for (top )?module '.+': [0-9.]+|of which used for sequential elements: .*)$")
HEADER_LABELS = {
    "wires", "wire bits", "public wires", "public wire bits",
    "ports", "port bits", "memories", "memory bits", "processes",
}


class ReportError(Exception):
    pass


# =============================================================================
# Parsing
# =============================================================================
class Module:
    def __init__(self, name):
        self.name = name
        self.cells = None
        self.types = {}
        self.subs = {}


def base_name(module):
    name = module.lstrip("\\")
    if name.startswith("$paramod"):
        name = name.split("\\")[1]
    return name.split("$")[0]


def parse_module(name, lines, start):
    module = Module(name)
    in_subs = False
    index = start
    while index < len(lines):
        line = lines[index]
        text = line.strip()
        if SECTION.match(text) or text.startswith("Chip area for"):
            break
        index += 1
        if not text or text.startswith("+") or text.startswith("|"):
            continue
        match = COUNT_LINE.match(line)
        if not match:
            raise ReportError(f"{name}: cannot parse line {index}: {text!r}")
        label = match.group(3)
        if module.cells is None and label in HEADER_LABELS:
            continue
        if match.group(1) == "-":
            raise ReportError(f"{name}: no count on line {index}: {text!r}")
        count = int(match.group(1))
        if label == "cells":
            module.cells = count
        elif label == "submodules":
            in_subs = True
        elif in_subs:
            module.subs[label] = module.subs.get(label, 0) + count
        elif module.cells is not None:
            module.types[label] = module.types.get(label, 0) + count
        else:
            raise ReportError(f"{name}: unexpected line {index}: {text!r}")
    # A module holding only submodules has no local cell line
    if module.cells is None and module.subs and not module.types:
        module.cells = 0
    if module.cells is None:
        raise ReportError(f"{name}: no cell count")
    if sum(module.types.values()) != module.cells:
        raise ReportError(
            f"{name}: cell types add up to {sum(module.types.values())}, "
            f"section says {module.cells}"
        )
    return module, index


def parse_stat(path):
    lines = path.read_text().splitlines()
    modules = {}
    top = None
    top_total = None
    index = 0
    while index < len(lines):
        text = lines[index].strip()
        match = SECTION.match(text)
        if not match:
            # Yosys preamble before the first section, area lines after each
            if modules and text and not AREA_LINE.match(text):
                raise ReportError(f"{path}: cannot parse line {index + 1}: {text!r}")
            index += 1
            continue
        name = match.group(1)
        if name == "design hierarchy":
            for line in lines[index + 1 :]:
                found = HIERARCHY_TOP.match(line)
                if found:
                    top_total, top = int(found.group(1)), found.group(2)
                    break
            break
        module, index = parse_module(name, lines, index + 1)
        modules[name] = module
    if not modules:
        raise ReportError(f"{path}: no module sections")
    if top is None:
        raise ReportError(f"{path}: no design hierarchy section")
    if top not in modules:
        raise ReportError(f"{path}: top module {top} has no section")
    return modules, top, top_total


# =============================================================================
# Counting
# =============================================================================
class Tally:
    def __init__(self):
        self.cells = 0
        self.sequential = 0
        self.macros = {}

    def add(self, other, times=1):
        self.cells += other.cells * times
        self.sequential += other.sequential * times
        for kind, count in other.macros.items():
            self.macros[kind] = self.macros.get(kind, 0) + count * times

    @property
    def macro_count(self):
        return sum(self.macros.values())


def local_tally(module):
    tally = Tally()
    for kind, count in module.types.items():
        if MACRO_PATTERN.match(kind):
            tally.macros[kind] = tally.macros.get(kind, 0) + count
        else:
            tally.cells += count
            if SEQUENTIAL_PATTERN.match(kind):
                tally.sequential += count
    return tally


def tally_of(name, modules, memo, stack=()):
    if name in memo:
        return memo[name]
    if name in stack:
        raise ReportError(f"hierarchy loop at {name}")
    if name not in modules:
        raise ReportError(f"submodule {name} has no section")
    module = modules[name]
    tally = local_tally(module)
    for sub, count in module.subs.items():
        tally.add(tally_of(sub, modules, memo, stack + (name,)), count)
    memo[name] = tally
    return tally


def count_below(name, modules, wanted):
    total = 0
    for sub, count in modules[name].subs.items():
        total += count if base_name(sub) == wanted else 0
        total += count * count_below(sub, modules, wanted)
    return total


# =============================================================================
# Output
# =============================================================================
def shown(path, root):
    try:
        return path.resolve().relative_to(Path(root).resolve())
    except ValueError:
        return path


def row(label, tally, note=""):
    macros = tally.macro_count
    line = f"  {label:<28} {tally.cells:>9,} {tally.sequential:>10,} {macros:>7}"
    return f"{line}  {note}" if note else line


def main():
    parser = argparse.ArgumentParser(description="Standard cells per unit")
    parser.add_argument("--work", required=True, help="flow WORK_HOME")
    parser.add_argument("--root", required=True, help="project root")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="etn_top")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    work = Path(args.work)
    reports = work / "reports" / args.platform / args.design / args.variant
    results = work / "results" / args.platform / args.design / args.variant
    stat_path = reports / "synth_stat.txt"
    netlist = results / "1_2_yosys.v"

    try:
        for needed in (stat_path, netlist):
            if not needed.is_file():
                raise ReportError(f"missing {needed}")
        modules, top, top_total = parse_stat(stat_path)
        memo = {}
        whole = tally_of(top, modules, memo)
        if top_total is not None and whole.cells + whole.macro_count != top_total:
            raise ReportError(
                f"units add up to {whole.cells + whole.macro_count} cells, "
                f"design hierarchy says {top_total}"
            )

        # Units of the top level
        unit_tally = {label: Tally() for _, label in UNITS}
        unit_seen = {label: 0 for _, label in UNITS}
        labels = dict(UNITS)
        rest = Tally()
        rest.add(local_tally(modules[top]))
        one_engine = None
        for sub, count in sorted(modules[top].subs.items()):
            label = labels.get(base_name(sub))
            if label is None:
                rest.add(memo[sub], count)
                continue
            unit_tally[label].add(memo[sub], count)
            unit_seen[label] += count
            if label == "engines" and (one_engine is None or "[0]" in sub):
                one_engine = (sub, memo[sub])
        missing = [label for label, seen in unit_seen.items() if seen == 0]
        if missing:
            raise ReportError(f"no instance of {', '.join(missing)} under {top}")
    except (OSError, ReportError) as error:
        print(f"report.py: FAIL: {error}", file=sys.stderr)
        return EXIT_UNREAD

    engines = unit_seen["engines"]
    depth = count_below(one_engine[0], modules, "etn_tree_level")

    print(f"Standard cells per unit, {top}, from {shown(stat_path, args.root)}")
    print("Cell counts are after Yosys and ABC mapping, before placement buffering.")
    print("Sequential cells (flip-flops, latches, clock gates) are part of the cells.")
    print(f"Build found in the netlist: {engines} engines of {depth} levels")
    print()
    print(f"  {'unit':<28} {'cells':>9} {'sequential':>10} {'macros':>7}")
    print(f"  {'-' * 28} {'-' * 9} {'-' * 10} {'-' * 7}")
    for _, label in UNITS:
        if label == "engines":
            print(row(f"engines (all {engines})", unit_tally[label]))
            instance = one_engine[0].split("$", 1)[-1]
            print(row("engine (one)", one_engine[1], instance))
        else:
            print(row(label, unit_tally[label]))
    print(row("rest", rest))
    print(f"  {'-' * 28} {'-' * 9} {'-' * 10} {'-' * 7}")
    print(row("total", whole))
    print()

    print("RAM macros (not counted as standard cells)")
    for kind, count in sorted(whole.macros.items()):
        print(f"  {kind:<28} {count:>9}")
    print(f"  {'total':<28} {whole.macro_count:>9}")
    print()

    if engines != DEFAULT_ENGINES or depth != DEFAULT_DEPTH:
        print(
            f"NOT CHECKED: the {CELL_LIMIT:,} cell limit applies to the default build "
            f"({DEFAULT_ENGINES} engines, depth {DEFAULT_DEPTH})"
        )
        return EXIT_UNCHECKED
    verdict = "PASS" if whole.cells <= CELL_LIMIT else "MISS"
    print(f"{verdict}: {whole.cells:,} standard cells against a limit of {CELL_LIMIT:,}")
    return 0 if verdict == "PASS" else EXIT_MISS


if __name__ == "__main__":
    sys.exit(main())
