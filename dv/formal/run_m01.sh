#!/usr/bin/env bash
# =============================================================================
# run_m01.sh : equivalence proof run of planted fault m01
# =============================================================================
#
# Usage: dv/formal/run_m01.sh [OUTDIR] [TASK ...]
# OUTDIR defaults to build/formal_m01. FORMAL_JOBS (2) limits the solver
# processes. Every task of dv/formal/m01.sby runs unless tasks are named.
# The exit status is 0 only when every task that ran has passed.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${1:-build/formal_m01}
shift || true
selected=("$@")
jobs=${FORMAL_JOBS:-2}
table=dv/mutants/mutants.tsv
export TMPDIR=${TMPDIR:-/tmp}

for tool in yosys yosys-abc yosys-smtbmc yices-smt2 sby python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_m01.sh: missing tool $tool"
    echo "FAIL m01 not proved"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Snapshot and fault copy
# -----------------------------------------------------------------------------
# The fault is taken from its row in the mutant table, so the proof always
# covers the line that the mutant run applies.
tree=$out/tree
rm -rf "$tree"
mkdir -p "$tree/dv" "$tree/mutant"
cp -r rtl "$tree/"
cp -r dv/macros dv/formal "$tree/dv/"

row=$(awk -F'\t' '$1 == "m01"' "$table")
if [[ -z $row ]]; then
  echo "run_m01.sh: no row m01 in $table"
  echo "FAIL m01 not proved"
  exit 1
fi

if ! python3 - "$row" "$tree" << 'PYTHON'; then
import sys
fields = sys.argv[1].split("\t")
path, number, old, new = fields[1], int(fields[2]), fields[3], fields[4]
lines = open(sys.argv[2] + "/" + path).read().split("\n")
if path != "rtl/etn_score_reduce.sv" or lines[number - 1] != old:
    sys.exit("run_m01.sh: row m01 does not match " + path + " line " + str(number))
lines[number - 1] = new
for index, text in enumerate(lines):
    if text == "module etn_score_reduce":
        lines[index] = "module etn_score_reduce_m01"
    elif text == "endmodule : etn_score_reduce":
        lines[index] = "endmodule : etn_score_reduce_m01"
if "module etn_score_reduce_m01" not in lines or "endmodule : etn_score_reduce_m01" not in lines:
    sys.exit("run_m01.sh: module name of etn_score_reduce not found")
open(sys.argv[2] + "/mutant/etn_score_reduce_m01.sv", "w").write("\n".join(lines))
PYTHON
  echo "FAIL m01 not proved"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
cd "$tree"
mapfile -t tasks < <(sby --dumptasks dv/formal/m01.sby)
if [[ ${#selected[@]} -gt 0 ]]; then
  tasks=("${selected[@]}")
fi
if [[ ${#tasks[@]} -eq 0 ]]; then
  echo "run_m01.sh: no task in dv/formal/m01.sby"
  echo "FAIL m01 not proved"
  exit 1
fi

# Tasks go to sby in groups, because one sby run of every task exceeds the
# file descriptor limit of its process loop.
start=$SECONDS
: > "$out/sby.log"
for ((first = 0; first < ${#tasks[@]}; first += 16)); do
  sby -f -j "$jobs" --prefix "$out/m01" dv/formal/m01.sby "${tasks[@]:first:16}" >> "$out/sby.log" 2>&1
done

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
for task in "${tasks[@]}"; do
  status=
  if [[ -f $out/m01_$task/status ]]; then
    read -r status _ < "$out/m01_$task/status"
  fi
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    printf '%-26s %s\n' "$task" "${status:-no status (see $out/m01_$task)}"
  fi
done

echo "run time $((SECONDS - start)) s, $passed of ${#tasks[@]} tasks passed"
if [[ $failed -eq 0 ]]; then
  echo "PASS m01 proved equivalent"
else
  echo "FAIL m01 not proved, $failed tasks did not pass"
  exit 1
fi
