#!/usr/bin/env bash
# =============================================================================
# run_equiv.sh : equivalence proof of one planted fault
# =============================================================================
#
# Usage: dv/formal/run_equiv.sh ID [OUTDIR]
# OUTDIR defaults to build/formal_equiv_ID. The fault of row ID of the mutant
# table is applied to a copy of its unit, and the tasks UNIT and reach_UNIT
# of dv/formal/equiv.sby run on the harness dv/formal/etn_equiv_UNIT.sv.
# FORMAL_JOBS (2) limits the solver processes. The exit status is 0 only when
# both tasks have passed.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

id=${1:-}
if [[ -z $id ]]; then
  echo "usage: dv/formal/run_equiv.sh ID [OUTDIR]"
  echo "FAIL no fault named"
  exit 1
fi
out=${2:-build/formal_equiv_$id}
jobs=${FORMAL_JOBS:-2}
table=dv/mutants/mutants.tsv
export TMPDIR=${TMPDIR:-/tmp}

for tool in yosys yosys-abc yosys-smtbmc yices-smt2 sby python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_equiv.sh: missing tool $tool"
    echo "FAIL $id not proved"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Snapshot and fault copy
# -----------------------------------------------------------------------------
# The fault is taken from its row in the mutant table, so the proof always
# covers the line that the mutant run applies. The copy of the unit is
# renamed, so that both versions elaborate side by side.
tree=$out/tree
rm -rf "$tree"
mkdir -p "$tree/dv" "$tree/mutant"
cp -r rtl "$tree/"
cp -r dv/formal "$tree/dv/"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "run_equiv.sh: no row $id in $table"
  echo "FAIL $id not proved"
  exit 1
fi

unit=$(
  python3 - "$row" "$tree" << 'PYTHON'
import re
import sys
fields = sys.argv[1].split("\t")
path, number, old, new = fields[1], int(fields[2]), fields[3], fields[4]
match = re.fullmatch(r"rtl/etn_(\w+)\.sv", path)
if not match:
    sys.exit("run_equiv.sh: " + path + " is not a unit of rtl")
unit = match.group(1)
name = "etn_" + unit
lines = open(sys.argv[2] + "/" + path).read().split("\n")
if number > len(lines) or lines[number - 1] != old:
    sys.exit("run_equiv.sh: row " + fields[0] + " does not match " + path + " line " + str(number))
lines[number - 1] = new
heads = [index for index, text in enumerate(lines) if text == "module " + name]
tails = [index for index, text in enumerate(lines) if text == "endmodule : " + name]
if len(heads) != 1 or len(tails) != 1:
    sys.exit("run_equiv.sh: module name of " + name + " not found")
lines[heads[0]] = "module " + name + "_mutant"
lines[tails[0]] = "endmodule : " + name + "_mutant"
open(sys.argv[2] + "/mutant/" + name + "_mutant.sv", "w").write("\n".join(lines))
print(unit)
PYTHON
) || {
  echo "FAIL $id not proved"
  exit 1
}

known=$(sby --dumptasks dv/formal/equiv.sby)
if [[ ! -f dv/formal/etn_equiv_$unit.sv ]] || ! grep -qxF "$unit" <<< "$known"; then
  echo "run_equiv.sh: no harness for etn_$unit in dv/formal"
  echo "FAIL $id not proved"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proof and reachability
# -----------------------------------------------------------------------------
tasks=("$unit" "reach_$unit")
cd "$tree"
start=$SECONDS
sby -f -j "$jobs" --prefix "$out/$id" dv/formal/equiv.sby "${tasks[@]}" > "$out/sby.log" 2>&1

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
failed=0
for task in "${tasks[@]}"; do
  status=
  if [[ -f $out/${id}_$task/status ]]; then
    read -r status _ < "$out/${id}_$task/status"
  fi
  printf '%-20s %s\n' "$task" "${status:-no status (see $out/${id}_$task)}"
  [[ $status == PASS ]] || failed=$((failed + 1))
done

echo "run time $((SECONDS - start)) s"
if [[ $failed -eq 0 ]]; then
  echo "PASS $id proved equivalent"
else
  echo "FAIL $id not proved, $failed tasks did not pass"
  exit 1
fi
