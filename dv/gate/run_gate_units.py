#!/usr/bin/env python3
# =============================================================================
# run_gate_units.py : reset from X on each unit netlist in Icarus
# =============================================================================

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CONTROLS = os.path.join(ROOT, "dv", "gate", "unit_controls.txt")
BENCH = os.path.join(ROOT, "dv", "gate", "etn_gate_unit_tb.sv")
MACROS = os.path.join(ROOT, "dv", "macros", "macros.f")
STAGES = {"routed": "6_final.v", "synth": "1_2_yosys.v"}
STAGE_NAMES = {"routed": "routed", "synth": "synthesized"}
MAX_CONTROL_WIDTH = 64

# Output names that the control rule takes, to catch a list that lags the RTL
CONTROL_NAME = re.compile(r"(valid|ready|_req|_we|_start|_done|_err|_skip|_miss|_take|_wr|"
                          r"^irq|_locked|_busy|_ok|_src|_source|_shown|_en|_run)$")

DECLARATION = re.compile(r"^(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(.+)$")
IDENTIFIER = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")


class UnitError(Exception):
    pass


# =============================================================================
# Control list
# =============================================================================
def read_controls(path):
    """Unit name to a list of (output, reset, after), in list order."""
    units = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) != 4 or any(f not in ("-", "0", "1") for f in fields[2:]):
                raise UnitError(f"{path}:{number}: cannot parse '{line.rstrip()}'")
            unit, output, reset, after = fields
            entries = units.setdefault(unit, [])
            if output == "none":
                if entries:
                    raise UnitError(f"{path}:{number}: 'none' beside outputs of {unit}")
                continue
            if any(entry[0] == output for entry in entries):
                raise UnitError(f"{path}:{number}: {unit} {output} listed twice")
            entries.append((output, reset, after))
    return units


# =============================================================================
# Netlist ports
# =============================================================================
def read_ports(netlist, module):
    """Ports of the module in header order, as (name, direction, width)."""
    header = re.compile(r"^\s*module\s+" + re.escape(module) + r"\s*\(")
    with open(netlist) as handle:
        lines = handle.readlines()
    start = next((i for i, line in enumerate(lines) if header.match(line)), None)
    if start is None:
        raise UnitError(f"module {module} not found in {netlist}")

    # Header port list up to the closing parenthesis
    text = ""
    index = start
    while ");" not in text:
        if index >= len(lines):
            raise UnitError(f"unterminated header of {module}")
        text += lines[index]
        index += 1
    names = [n.strip() for n in text.split("(", 1)[1].split(")", 1)[0].split(",")]

    # Declarations up to endmodule, one statement a line or across lines
    ports = {}
    statement = ""
    for line in lines[index:]:
        stripped = line.strip()
        if stripped.startswith("endmodule"):
            break
        if not statement and not re.match(r"^(input|output|inout)\b", stripped):
            continue
        statement += " " + stripped
        if not statement.rstrip().endswith(";"):
            continue
        match = DECLARATION.match(statement.strip().rstrip(";").strip())
        if not match:
            raise UnitError(f"cannot parse declaration '{statement.strip()}' in {module}")
        direction, msb, lsb, rest = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        if msb is not None and int(lsb) != 0:
            raise UnitError(f"port range [{msb}:{lsb}] in {module} is not [N:0]")
        for name in (n.strip() for n in rest.split(",")):
            if not IDENTIFIER.match(name):
                raise UnitError(f"port '{name}' of {module} is not a plain name")
            ports[name] = (direction, width)
        statement = ""
    if statement:
        raise UnitError(f"unterminated declaration '{statement.strip()}' in {module}")

    if sorted(names) != sorted(ports):
        missing = sorted(set(names) ^ set(ports))
        raise UnitError(f"header and declarations of {module} differ: {' '.join(missing)}")
    if any(direction == "inout" for direction, _ in ports.values()):
        raise UnitError(f"{module} has an inout port")
    if ports.get("clk") != ("input", 1):
        raise UnitError(f"{module} has no one-bit clk input")
    if "rst_n" in ports and ports["rst_n"] != ("input", 1):
        raise UnitError(f"rst_n of {module} is not a one-bit input")
    return [(name, ports[name][0], ports[name][1]) for name in names]


# =============================================================================
# Generated part of the testbench
# =============================================================================
def width_text(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def literal(width, value):
    return "64'h0" if value == "0" else f"64'h{(1 << width) - 1:x}"


def write_ports(path, unit, ports, controls):
    inputs = [p for p in ports if p[1] == "input" and p[0] not in ("clk", "rst_n")]
    outputs = [p for p in ports if p[1] == "output"]
    widths = {name: width for name, _, width in ports}
    listed = {name for name, _, _ in controls}
    data = [p for p in outputs if p[0] not in listed]
    name_width = max([len(name) for name, _, _ in ports] + [1])

    lines = [f'  localparam string UnitName = "etn_{unit}";',
             f"  localparam int ControlCount = {len(controls)};", ""]

    lines.append("  // Unit ports")
    for name, _, width in ports:
        if name not in ("clk", "rst_n"):
            lines.append(f"  logic {width_text(width):<10}{name};")
    lines.append("")

    lines.append(f"  etn_{unit} u_unit (")
    connections = [f"      .{name:<{name_width}} ({name})" for name, _, _ in ports]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    lines.append("  task automatic drive_unknown();")
    lines += [f"    {name:<{name_width}} = 'x;" for name, _, _ in inputs]
    lines += ["  endtask", ""]

    lines.append("  task automatic drive_idle();")
    lines += [f"    {name:<{name_width}} = '0;" for name, _, _ in inputs]
    lines += ["  endtask", ""]

    lines.append("  function automatic void check_reset();")
    for index, (name, reset, _) in enumerate(controls):
        if reset != "-":
            want = literal(widths[name], reset)
            lines.append(f'    expect_value({index}, "{name}", {widths[name]}, 64\'({name}), '
                         f'{want}, "in reset");')
    lines += ["  endfunction", ""]

    lines.append("  function automatic void check_after();")
    for index, (name, _, after) in enumerate(controls):
        if after == "-":
            lines.append(f'    expect_known({index}, "{name}", {widths[name]}, 64\'({name}));')
        else:
            want = literal(widths[name], after)
            lines.append(f'    expect_value({index}, "{name}", {widths[name]}, 64\'({name}), '
                         f'{want}, "after reset");')
    lines += ["  endfunction", ""]

    # Notes only, never a failure
    lines.append("  function automatic void note_reset_unknown();")
    for name, reset, _ in controls:
        if reset == "-":
            lines.append(f'    if ($isunknown({name})) $display("NOTE {name} is X in the last '
                         f'reset cycle");')
    lines += ["  endfunction", ""]

    lines.append("  function automatic void note_data_unknown();")
    for name, _, width in data:
        lines.append(f'    if ($isunknown({name})) $display("NOTE data output {name} '
                     f'({width} bits) holds X after reset");')
    lines += ["  endfunction", ""]

    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# =============================================================================
# One unit
# =============================================================================
def check_list(unit, ports, controls):
    """The listed outputs exist and fit, and no output the rule takes is left out."""
    outputs = {name: width for name, direction, width in ports if direction == "output"}
    for name, _, _ in controls:
        if name not in outputs:
            raise UnitError(f"listed output {name} is not an output of etn_{unit}")
        if outputs[name] > MAX_CONTROL_WIDTH:
            raise UnitError(f"listed output {name} is wider than {MAX_CONTROL_WIDTH} bits")
    listed = {name for name, _, _ in controls}
    unlisted = [name for name in outputs if name not in listed and CONTROL_NAME.search(name)]
    if unlisted:
        raise UnitError("outputs named like controls but not listed: " + " ".join(unlisted))


def run_unit(unit, netlist, stage, controls, out, sources, timeout):
    result = {"unit": unit, "netlist": STAGE_NAMES[stage], "cycles": "-", "checks": "-",
              "result": "FAIL", "notes": []}
    folder = os.path.join(out, unit)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if not os.path.isfile(netlist):
        result["netlist"] = "missing"
        result["notes"].append(f"no {STAGES[stage]} under the layout folder")
        return result

    try:
        ports = read_ports(netlist, f"etn_{unit}")
        check_list(unit, ports, controls)
    except UnitError as error:
        result["notes"].append(str(error))
        return result
    if not any(name == "rst_n" for name, _, _ in ports):
        result["notes"].append("no rst_n port")
    write_ports(os.path.join(folder, "etn_gate_unit_ports.svh"), unit, ports, controls)

    # Build and run
    vvp = os.path.join(folder, "sim.vvp")
    build = ["iverilog", "-g2012", "-o", vvp, "-s", "etn_gate_unit_tb", "-I", folder, BENCH,
             netlist] + sources
    sim = ["vvp", "-n", vvp]
    for step, command, log in (("build", build, "build.log"), ("run", sim, "sim.log")):
        start = time.monotonic()
        try:
            with open(os.path.join(folder, log), "w") as handle:
                status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            result["notes"].append(f"Icarus {step} timed out after {timeout} s")
            return result
        result[step + "_seconds"] = time.monotonic() - start
        if status != 0:
            result["notes"].append(f"Icarus {step} exit status {status}, see {unit}/{log}")
            return result

    with open(os.path.join(folder, "sim.log")) as handle:
        log = handle.read().splitlines()
    final = [line for line in log if line.startswith("etn_gate_unit_tb: ")]
    if len(final) != 1:
        result["notes"].append(f"no result line in {unit}/sim.log")
        return result
    line = final[0]
    counts = re.search(r"(\d+) checks in (\d+) cycles", line)
    failed = re.search(r"(\d+) of (\d+) checks failed in (\d+) cycles", line)
    unchecked = re.search(r"NO CHECK, .*, (\d+) cycles", line)
    if line.startswith("etn_gate_unit_tb: PASS") and counts:
        result.update(result="PASS", checks=counts.group(1), cycles=counts.group(2))
    elif line.startswith("etn_gate_unit_tb: NO CHECK") and unchecked and not controls:
        result.update(result="NOT CHECKED", checks="0", cycles=unchecked.group(1))
        result["notes"].append("no control output")
    elif failed:
        result.update(checks=failed.group(2), cycles=failed.group(3))
    else:
        result["notes"].append(line)
    result["notes"] += [text[5:] for text in log if text.startswith("FAIL output ")]
    result["notes"] += [text[5:] for text in log if text.startswith("NOTE ")]
    return result


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Reset from X on each unit netlist")
    parser.add_argument("units", nargs="*", help="units to run, every listed unit if none")
    parser.add_argument("--pnr", default=os.path.join(ROOT, "build", "pnr"),
                        help="layout folder holding NAME/results/asap7/etn_NAME/base")
    parser.add_argument("--stage", choices=sorted(STAGES), default="routed",
                        help="routed (6_final.v) or synth (1_2_yosys.v)")
    parser.add_argument("--netlist", help="netlist file, for a single unit")
    parser.add_argument("--controls", default=CONTROLS, help="control output list")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "gate_units"))
    parser.add_argument("--timeout", type=int, default=900, help="seconds per Icarus step")
    args = parser.parse_args()

    def fail(text):
        print(f"run_gate_units.py: FAIL: {text}")
        return 1

    try:
        controls = read_controls(args.controls)
    except (OSError, UnitError) as error:
        return fail(str(error))
    units = args.units or list(controls)
    unknown = [unit for unit in units if unit not in controls]
    if unknown:
        return fail(f"units not in the control list: {' '.join(unknown)}")
    if args.netlist and len(units) != 1:
        return fail("--netlist needs exactly one unit")
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            return fail(f"{tool} is not on PATH")
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    cells = os.path.join(flow, "platforms", "asap7", "verilog", "stdcell")
    sources = sorted(glob.glob(os.path.join(cells, "*RVT*.v"))) + [os.path.join(cells, "empty.v")]
    try:
        with open(MACROS) as handle:
            sources += [os.path.join(ROOT, text.strip()) for text in handle if text.strip()]
    except OSError as error:
        return fail(str(error))
    for path in sources + [BENCH]:
        if not os.path.isfile(path):
            return fail(f"cannot read {path}")

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    results = []
    for unit in units:
        if args.netlist:
            netlist = os.path.abspath(args.netlist)
        else:
            netlist = os.path.join(os.path.abspath(args.pnr), unit, "results", "asap7",
                                   f"etn_{unit}", "base", STAGES[args.stage])
        result = run_unit(unit, netlist, args.stage, controls[unit], out, sources, args.timeout)
        if args.netlist:
            stage = [s for s, f in STAGES.items() if f == os.path.basename(netlist)]
            result["netlist"] = STAGE_NAMES[stage[0]] if stage else os.path.basename(netlist)
        seconds = result.get("build_seconds", 0) + result.get("run_seconds", 0)
        print(f"{unit:<14} {result['netlist']:<12} {result['cycles']:>6} {result['checks']:>6} "
              f"{result['result']:<12} {seconds:6.1f} s", flush=True)
        for note in result["notes"]:
            print(f"  {note}")
        results.append(result)

    # Summary
    lines = [f"{'unit':<14} {'netlist':<12} {'cycles':>6} {'checks':>6} result"]
    for r in results:
        lines.append(f"{r['unit']:<14} {r['netlist']:<12} {r['cycles']:>6} {r['checks']:>6} "
                     f"{r['result']}")
        lines += [f"  {note}" for note in r["notes"]]
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    failed = [r["unit"] for r in results if r["result"] not in ("PASS", "NOT CHECKED")]
    unchecked = [r["unit"] for r in results if r["result"] == "NOT CHECKED"]
    if unchecked:
        print(f"run_gate_units.py: not checked, no control output: {' '.join(unchecked)}")
    if failed:
        print(f"run_gate_units.py: FAIL: {' '.join(failed)}")
        return 1
    if len(unchecked) == len(results):
        print("run_gate_units.py: FAIL: no unit was checked")
        return 1
    print(f"run_gate_units.py: PASS, {len(results) - len(unchecked)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
