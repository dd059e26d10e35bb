#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures and pass rule after make pnr
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_TOLERANCE_PS = 1.0

FIGURE = re.compile(r"^pnr: (\S+)\s+(-?\d+(?:\.\d+)?)$")
AREA = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
DRC_COUNT = re.compile(r"Number of violations = (\d+)\.?$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")
FINISH_COUNT = re.compile(r"^(setup|hold) violation count (\d+)$")
FINISH_WORST = re.compile(r"^worst slack (max|min) (-?\d+(?:\.\d+)?)$")
PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w\\\[\]$.]+)\s*;")
DELAY_LINE = re.compile(r"^set_(input|output)_delay\s+\S+\s+.*-(min|max)\b.*\[get_ports \{(.+?)\}\]")
CLOCK_PORT = "clk"
HOLD_BUFFERS = re.compile(r"Inserted (\d+) hold buffers")
LATENCY = re.compile(r"^\s*(\d+(?:\.\d+)?)\s+(\d+(?:\.\d+)?)\s+latency$")
SKEW = re.compile(r"^\s*(\d+(?:\.\d+)?)\s+skew$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


# =============================================================================
# Flow outputs
# =============================================================================
def sta_figures(path):
    figures = {}
    area = None
    for line in read(path):
        if line.startswith("[ERROR") or line.startswith("pnr: FAIL"):
            raise ReportError(f"{path.name}: {line}")
        if line.startswith("pnr:"):
            match = FIGURE.match(line)
            if not match:
                raise ReportError(f"{path.name}: cannot parse '{line}'")
            figures[match.group(1)] = float(match.group(2))
        elif line.startswith("Design area"):
            match = AREA.match(line)
            if not match:
                raise ReportError(f"{path.name}: cannot parse '{line}'")
            area = (float(match.group(1)), float(match.group(2)))
    needed = ["cells", "macros", "physical_cells", "routed_nets", "unrouted_nets"]
    needed += [f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS for kind in ("wns", "tns")]
    missing = [name for name in needed if name not in figures]
    if missing:
        raise ReportError(f"{path.name}: no figure for {', '.join(missing)}")
    if area is None:
        raise ReportError(f"{path.name}: no design area line")
    return figures, area


def drc_count(log_path, report_path):
    counts = [int(match.group(1)) for line in read(log_path) for match in [DRC_COUNT.search(line)] if match]
    if not counts:
        raise ReportError(f"{log_path.name}: no violation count from the detailed router")
    if not any("DRT-0198" in line for line in read(log_path)):
        raise ReportError(f"{log_path.name}: detailed routing did not complete")
    listed = sum(1 for line in read(report_path) if line.startswith("violation type:"))
    if listed != counts[-1]:
        raise ReportError(f"{report_path.name} lists {listed} violations, the router log {counts[-1]}")
    return counts[-1]


def finish_figures(path):
    counts = {}
    worst = {}
    for line in read(path):
        line = line.strip()
        match = FINISH_COUNT.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
        match = FINISH_WORST.match(line)
        if match:
            worst[match.group(1)] = float(match.group(2))
    # The flow prints the worst hold slack only in some versions, so only the
    # setup figure is required
    for name, table in (("setup", counts), ("hold", counts), ("max", worst)):
        if name not in table:
            raise ReportError(f"{path.name}: no '{name}' figure")
    return counts, worst


# Every data port needs a minimum and a maximum delay in the SDC the flow wrote
def port_delays(netlist_path, sdc_path):
    ports = {}
    for line in read(netlist_path):
        match = PORT_DECL.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
        elif line.startswith("endmodule"):
            break
    if CLOCK_PORT not in ports:
        raise ReportError(f"{netlist_path.name}: no port list found")
    del ports[CLOCK_PORT]
    seen = {}
    for line in read(sdc_path):
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = DELAY_LINE.match(line)
        if not match:
            raise ReportError(f"{sdc_path.name}: cannot parse '{line}'")
        direction, min_max, names = match.groups()
        for name in names.split():
            seen.setdefault((direction, name), set()).add(min_max)
    missing = [name for name, direction in ports.items() if seen.get((direction, name)) != {"min", "max"}]
    if missing:
        raise ReportError(f"{len(missing)} ports lack a min or a max delay, first {missing[0]}")
    return len(ports)


# Insertion delay and skew of the core clock, rising edges, after clock tree
# synthesis
def clock_tree(path):
    lines = read(path)
    for index, line in enumerate(lines):
        if line.strip() == "Clock core_clock":
            latency = skew = None
            for following in lines[index + 1:index + 12]:
                match = LATENCY.match(following)
                if match and latency is None:
                    latency = (float(match.group(1)), float(match.group(2)))
                match = SKEW.match(following)
                if match and skew is None:
                    skew = float(match.group(1))
            if latency is None or skew is None:
                raise ReportError(f"{path.name}: cannot parse the latency of core_clock")
            return latency, skew
    raise ReportError(f"{path.name}: no latency report of core_clock")


# Hold buffers inserted by the repair steps, none where no step inserted any
def hold_buffers(log_folder):
    return sum(int(match.group(1)) for path in sorted(log_folder.glob("*.log"))
               for line in read(path) for match in [HOLD_BUFFERS.search(line)] if match)


def stage_times(log_folder):
    stages = []
    for path in sorted(log_folder.glob("*.log")):
        for line in read(path):
            match = ELAPSED.search(line)
            if match:
                hours, minutes, seconds, peak = match.groups()
                elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                stages.append((path.stem, elapsed, int(peak) / 1024))
                break
    if not stages:
        raise ReportError(f"no stage times in {log_folder}")
    return stages


# =============================================================================
# Report
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Print the layout figures and apply the pass rule.")
    parser.add_argument("--work", required=True, help="flow work folder")
    parser.add_argument("--design", default="etn_top")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--sta-log", default="pnr_sta.log")
    args = parser.parse_args()

    work = Path(args.work)
    logs = work / "logs" / args.platform / args.design / "base"
    reports = work / "reports" / args.platform / args.design / "base"
    results = work / "results" / args.platform / args.design / "base"

    try:
        figures, (area, utilisation) = sta_figures(logs / args.sta_log)
        drc = drc_count(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        counts, worst = finish_figures(reports / "6_finish.rpt")
        ports = port_delays(results / "6_final.v", results / "6_final.sdc")
        stages = stage_times(logs)
        (latency_min, latency_max), skew = clock_tree(logs / args.sta_log)
        buffers = hold_buffers(logs)
    except (ReportError, OSError) as error:
        print(f"pnr_report: FAIL: {error}")
        return 1

    print(f"Layout of {args.design} in {work}")
    print()
    print("Figure                        Value")
    print(f"  standard cells          {figures['cells']:>10.0f}")
    print(f"  macros                  {figures['macros']:>10.0f}")
    print(f"  tap and filler cells    {figures['physical_cells']:>10.0f}")
    print(f"  design area um2         {area:>10.1f}")
    print(f"  utilisation %           {utilisation:>10.1f}")
    print(f"  routed nets             {figures['routed_nets']:>10.0f}")
    print(f"  unrouted nets           {figures['unrouted_nets']:>10.0f}")
    print(f"  router DRC violations   {drc:>10d}")
    print(f"  ports with min and max  {ports:>10d}")
    print(f"  hold buffers inserted   {buffers:>10d}")
    print(f"  clock insertion min ps  {latency_min:>10.1f}")
    print(f"  clock insertion max ps  {latency_max:>10.1f}")
    print(f"  clock skew ps           {skew:>10.1f}")
    print()
    print("Corner  Check   WNS ps     TNS ps")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"  {corner:<5} {check:<6} {figures[f'{corner}_{check}_wns']:>8.1f} "
                  f"{figures[f'{corner}_{check}_tns']:>10.1f}")
    print()
    print("Stage                          Elapsed s  Peak MB")
    for stage, elapsed, peak in stages:
        print(f"  {stage:<28} {elapsed:>9.0f} {peak:>8.0f}")
    total = sum(elapsed for _, elapsed, _ in stages)
    print(f"  {'total':<28} {total:>9.0f} {max(peak for _, _, peak in stages):>8.0f}")
    print()

    # Pass rule
    failures = []
    if figures["routed_nets"] <= 0:
        failures.append("no routed net")
    if figures["unrouted_nets"] != 0:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            wns = figures[f"{corner}_{check}_wns"]
            tns = figures[f"{corner}_{check}_tns"]
            if wns < 0 or tns < 0:
                failures.append(f"{corner} {check} WNS {wns:.1f} ps, TNS {tns:.1f} ps")

    # The flow's own report merges the corners and must agree
    for check, min_max in (("setup", "max"), ("hold", "min")):
        merged = min(figures[f"{corner}_{check}_wns"] for corner in CORNERS)
        if min_max in worst and abs(merged - worst[min_max]) > SLACK_TOLERANCE_PS:
            failures.append(f"{check} worst slack {merged:.1f} ps differs from 6_finish.rpt {worst[min_max]:.1f} ps")
        if (merged < 0) != (counts[check] > 0):
            failures.append(f"6_finish.rpt counts {counts[check]} {check} violations, worst slack {merged:.1f} ps")

    if failures:
        for failure in failures:
            print(f"FAIL: {failure}")
        print("pnr_report: FAIL")
        return 1
    print("pnr_report: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
