#!/usr/bin/env bash
# =============================================================================
# run_m42.sh : equivalence proof run of planted fault m42
# =============================================================================
#
# Usage: dv/formal/run_m42.sh [OUTDIR] [TASK ...]
# OUTDIR defaults to build/formal_m42. FORMAL_JOBS (2) limits the solver
# processes. Every task of dv/formal/m42.sby runs unless tasks are named
# (dv/formal/m42.rst gives the parts). The exit status is 0 only when every
# task that ran has passed and every RAM of the unit tasks that ran has a
# task of the RAM lemma.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${1:-build/formal_m42}
shift || true
selected=("$@")
jobs=${FORMAL_JOBS:-2}
table=dv/mutants/mutants.tsv
export TMPDIR=${TMPDIR:-/tmp}

for tool in yosys yosys-abc yosys-smtbmc yices-smt2 sby python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_m42.sh: missing tool $tool"
    echo "FAIL m42 not proved"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Snapshot and fault copy
# -----------------------------------------------------------------------------
# The fault is taken from its row in the mutant table, so the proof always
# covers the line that the mutant run applies. The copy of the loader is
# renamed, so that both versions elaborate side by side.
tree=$out/tree
rm -rf "$tree"
mkdir -p "$tree/dv" "$tree/mutant"
cp -r rtl "$tree/"
cp -r dv/formal "$tree/dv/"

row=$(awk -F'\t' '$1 == "m42"' "$table")
if [[ -z $row ]]; then
  echo "run_m42.sh: no row m42 in $table"
  echo "FAIL m42 not proved"
  exit 1
fi

if ! python3 - "$row" "$tree" << 'PYTHON'; then
import sys
fields = sys.argv[1].split("\t")
path, number, old, new = fields[1], int(fields[2]), fields[3], fields[4]
lines = open(sys.argv[2] + "/" + path).read().split("\n")
if path != "rtl/etn_model_loader.sv" or number > len(lines) or lines[number - 1] != old:
    sys.exit("run_m42.sh: row m42 does not match " + path + " line " + str(number))
lines[number - 1] = new
heads = [index for index, text in enumerate(lines) if text == "module etn_model_loader"]
tails = [index for index, text in enumerate(lines) if text == "endmodule : etn_model_loader"]
if len(heads) != 1 or len(tails) != 1:
    sys.exit("run_m42.sh: module name of etn_model_loader not found")
lines[heads[0]] = "module etn_model_loader_m42"
lines[tails[0]] = "endmodule : etn_model_loader_m42"
open(sys.argv[2] + "/mutant/etn_model_loader_m42.sv", "w").write("\n".join(lines))
PYTHON
  echo "FAIL m42 not proved"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
cd "$tree"
mapfile -t tasks < <(sby --dumptasks dv/formal/m42.sby)
if [[ ${#selected[@]} -gt 0 ]]; then
  tasks=("${selected[@]}")
fi
if [[ ${#tasks[@]} -eq 0 ]]; then
  echo "run_m42.sh: no task in dv/formal/m42.sby"
  echo "FAIL m42 not proved"
  exit 1
fi

# Tasks go to sby in groups, because one sby run of many tasks exceeds the
# file descriptor limit of its process loop.
start=$SECONDS
: > "$out/sby.log"
for ((first = 0; first < ${#tasks[@]}; first += 16)); do
  sby -f -j "$jobs" --prefix "$out/m42" dv/formal/m42.sby "${tasks[@]:first:16}" >> "$out/sby.log" 2>&1
done

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
for task in "${tasks[@]}"; do
  status=
  if [[ -f $out/m42_$task/status ]]; then
    read -r status _ < "$out/m42_$task/status"
  fi
  printf '%-20s %s\n' "$task" "${status:-no status (see $out/m42_$task)}"
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# Every RAM of the unit tasks is a stand-in with free read data, which the
# RAM lemma covers only for the shapes of its tasks. The shapes are read from
# the unit models, so a RAM that has no lemma task fails the run.
if ! python3 - "$out" "$(sby --dumptasks dv/formal/m42.sby | tr '\n' ' ')" "${tasks[*]}" << 'PYTHON'; then
import os
import re
import sys

out, listed, ran = sys.argv[1], sys.argv[2].split(), sys.argv[3].split()
lemmas = set()
for task in listed:
    match = re.fullmatch(r"ram_(sp|1r1w)_w(\d+)_b(\d+)", task)
    if match:
        words, width = int(match.group(2)), int(match.group(3))
        lemmas.add((match.group(1), max(1, (words - 1).bit_length()), width))
rams = set()
for task in ran:
    path = out + "/m42_" + task + "/model/design.il"
    if task.startswith(("ram_", "reach_")) or not os.path.exists(path):
        continue
    widths = {}
    for line in open(path):
        match = re.match(r"\s*wire (?:width (\d+) )?(?:(?:input|output|inout|offset|upto|signed) ?\d* )*\\(\S+)$", line)
        if match:
            widths[match.group(2)] = int(match.group(1) or 1)
    for name in widths:
        if name.endswith(".next_rdata"):
            prefix = name[: -len(".next_rdata")]
            kind = "sp" if prefix + ".ce" in widths else "1r1w"
            addr = widths.get(prefix + (".addr" if kind == "sp" else ".waddr"))
            rams.add((kind, addr, widths[prefix + ".rdata"], task))
missing = sorted(kind + " RAM of " + str(addr) + " address and " + str(width) + " data bits in " + task
                 for kind, addr, width, task in rams if (kind, addr, width) not in lemmas)
for text in missing:
    print("run_m42.sh: no RAM lemma task for the " + text)
print(str(len({ram[:3] for ram in rams})) + " RAM shapes in the unit tasks, " + str(len(missing)) + " without a lemma task")
sys.exit(1 if missing else 0)
PYTHON
  failed=$((failed + 1))
fi

echo "run time $((SECONDS - start)) s, $passed of ${#tasks[@]} tasks passed"
if [[ $failed -eq 0 ]]; then
  echo "PASS m42 proved equivalent"
else
  echo "FAIL m42 not proved, $failed tasks did not pass"
  exit 1
fi
