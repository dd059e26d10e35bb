#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : instrumented test list, merge and report
# =============================================================================
#
# Usage: dv/coverage/run_coverage.sh OUT SEED CASES
# Runs the unit testbenches and every line of dv/tests/tests.txt from
# instrumented builds in OUT, with the case files of CASES, merges the data
# and prints the report. JOBS and SIM_JOBS pass to run_tests.sh.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${1:?OUT}
seed=${2:?SEED}
cases=${3:?CASES}
status=0

export COVERAGE=1
export ETN_COVERAGE_DIR=$out/data
rm -rf "$out/data" "$out/unit" "$out/merged.dat" "$out/annotate"
mkdir -p "$out/data" "$out/logs"
cases=$(cd "$cases" && pwd) || { echo "FAIL no case folder $3"; exit 1; }
[[ $cases == "$(cd "$out" && pwd)/cases" ]] || ln -sfn "$cases" "$out/cases"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Every run must leave a data file, known issues included
expected=$(grep -cvE '^[[:space:]]*(#|$)' dv/tests/tests.txt)
start=$SECONDS
bash dv/unit/run_units.sh "$out/unit" "$seed" > "$out/logs/unit.log" 2>&1 &
unit=$!
bash dv/tests/run_tests.sh "$out" "$seed" > "$out/logs/tests.log" 2>&1
tests=$?
wait $unit
units=$?
cat "$out/logs/unit.log" "$out/logs/tests.log"
echo "runs took $((SECONDS - start)) s"
[[ $units -eq 0 ]] || { echo "FAIL unit testbenches"; status=1; }
[[ $tests -eq 0 ]] || { echo "FAIL top-level runs"; status=1; }

written=$(find "$out/data" -name '*.dat' | wc -l)
if [[ $written -ne $expected ]]; then
  echo "FAIL $written top-level data files for $expected runs"
  status=1
fi
units_expected=$(grep -cE '^(PASS|FAIL) (bin_lane|engine)_' "$out/logs/unit.log")
units_written=$(find "$out/unit" -maxdepth 1 -name '*.dat' | wc -l)
if [[ $units_expected -eq 0 || $units_written -ne $units_expected ]]; then
  echo "FAIL $units_written unit data files for $units_expected testbench runs"
  status=1
fi

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
mapfile -t files < <(find "$out/data" "$out/unit" -maxdepth 1 -name '*.dat' | sort)
if [[ ${#files[@]} -eq 0 ]] || ! verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$out/logs/merge.log" 2>&1; then
  echo "FAIL merge of ${#files[@]} data files (see $out/logs/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$out/annotate" "$out/merged.dat" > /dev/null 2>&1

${PYTHON:-python3} dv/coverage/report.py "$out/merged.dat" --holes || status=1
exit $status
