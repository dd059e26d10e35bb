#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : instrumented test list, merge and report
# =============================================================================
#
# Usage: dv/coverage/run_coverage.sh OUT SEED CASES
#        dv/coverage/run_coverage.sh --digest
# Runs the unit testbenches and every line of dv/tests/tests.txt from
# instrumented builds in OUT, with the case files made in CASES, merges the
# data and prints the report. JOBS and SIM_JOBS pass to run_tests.sh.
#
# make test runs the same list from the same instrumented builds and leaves
# its counts in OUT/data with a record in OUT/runs. When that record names
# SEED and the digest of the current sources, its counts and logs are read
# and the runs are not repeated. --digest prints that digest.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# Every file that a build, a run or a case file is made from
digest() {
  find Makefile rtl dv include tools -type f ! -path '*/__pycache__/*' ! -name '*.pyc' -print0 |
    LC_ALL=C sort -z | xargs -0 sha256sum | sha256sum | cut -d' ' -f1
}

if [[ ${1:-} == --digest ]]; then
  digest
  exit
fi

out=${1:?OUT}
seed=${2:?SEED}
cases=${3:?CASES}
status=0
export COVERAGE=1
mkdir -p "$out/logs"

# -----------------------------------------------------------------------------
# Record of make test
# -----------------------------------------------------------------------------
record() {
  awk -v key="$1" '$1 == key { sub(/^[^ ]+ /, ""); print; exit }' "$out/runs"
}

reuse=0
if [[ -f $out/runs ]]; then
  if [[ $(record seed) != "$seed" ]]; then
    echo "counts of make test are for seed $(record seed), so the runs are repeated"
  elif [[ $(record sources) != "$(digest)" ]]; then
    echo "sources changed after make test, so the runs are repeated"
  else
    reuse=1
  fi
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
if [[ $reuse == 1 ]]; then
  unit_dir=$(record unit_dir)
  unit_log=$(record unit_log)
  tests_log=$(record tests_log)
  units=$(record unit)
  tests=$(record tests)
  echo "counts of make test, seed $seed, from $out/data and $unit_dir"
  cat "$unit_log" "$tests_log" || status=1
else
  rm -rf "$out/runs" "$out/data" "$out/unit"
  mkdir -p "$out/data" "$cases"
  if ! bash tools/gen_cases.sh "$cases" > "$out/logs/cases.log" 2>&1; then
    cat "$out/logs/cases.log"
    echo "FAIL case files"
    exit 1
  fi
  cases=$(cd "$cases" && pwd)
  [[ $cases == "$(cd "$out" && pwd)/cases" ]] || ln -sfn "$cases" "$out/cases"

  export ETN_COVERAGE_DIR=$out/data
  unit_dir=$out/unit
  unit_log=$out/logs/unit.log
  tests_log=$out/logs/tests.log
  start=$SECONDS
  bash dv/unit/run_units.sh "$unit_dir" "$seed" > "$unit_log" 2>&1 &
  unit=$!
  bash dv/tests/run_tests.sh "$out" "$seed" > "$tests_log" 2>&1
  tests=$?
  wait $unit
  units=$?
  cat "$unit_log" "$tests_log"
  echo "runs took $((SECONDS - start)) s"
fi
[[ $units == 0 ]] || { echo "FAIL unit testbenches"; status=1; }
[[ $tests == 0 ]] || { echo "FAIL top-level runs"; status=1; }

# Every run must leave a data file, known issues included
expected=$(grep -cvE '^[[:space:]]*(#|$)' dv/tests/tests.txt)
written=$(find "$out/data" -name '*.dat' | wc -l)
if [[ $written -ne $expected ]]; then
  echo "FAIL $written top-level data files for $expected runs"
  status=1
fi
units_expected=$(grep -cE '^(PASS|FAIL) (bin_lane|engine|bank_control)_' "$unit_log")
units_written=$(find "$unit_dir" -maxdepth 1 -name '*.dat' | wc -l)
if [[ $units_expected -eq 0 || $units_written -ne $units_expected ]]; then
  echo "FAIL $units_written unit data files for $units_expected testbench runs"
  status=1
fi

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
rm -rf "$out/merged.dat" "$out/annotate"
mapfile -t files < <(find "$out/data" "$unit_dir" -maxdepth 1 -name '*.dat' | sort)
if [[ ${#files[@]} -eq 0 ]] || ! verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$out/logs/merge.log" 2>&1; then
  echo "FAIL merge of ${#files[@]} data files (see $out/logs/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$out/annotate" "$out/merged.dat" > /dev/null 2>&1

${PYTHON:-python3} dv/coverage/report.py "$out/merged.dat" --holes || status=1
exit $status
