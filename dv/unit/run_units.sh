#!/usr/bin/env bash
# =============================================================================
# run_units.sh : unit testbenches and reference model self-tests
# =============================================================================
# Usage: run_units.sh OUTDIR SEED, from the repository root.
set -uo pipefail

export UNIT_OUT=${1:?OUTDIR}
seed=${2:?SEED}
mkdir -p "${UNIT_OUT}"

# The models are compiled without C++ optimisation, which halves the engine
# builds. Their runs still take well under a minute.
export VERILATOR_EXTRA=${VERILATOR_EXTRA:-"-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"}

passed=0
failed=0

names=()
pids=()

# Runs go side by side, and each is waited for by its own id
start() {
  local name=$1
  shift
  "$@" >"${UNIT_OUT}/${name}.out" 2>&1 &
  names+=("${name}")
  pids+=($!)
}

# Binning lane
for features in 16 40 64; do
  start "bin_lane_f${features}" bash dv/unit/bin_lane/run.sh "${features}" "${seed}"
done

# Tree engine
for config in "16 4" "32 5" "64 6" "64 8"; do
  set -- ${config}
  start "engine_f$1_d$2" bash dv/unit/engine/run.sh "$1" "$2" "${seed}"
done

# Bank control
for config in "16 4 4" "64 16 6"; do
  set -- ${config}
  start "bank_control_f$1_e$2_d$3" bash dv/unit/bank_control/run.sh "$1" "$2" "$3"
done

# Reference model self-tests
model_test() {
  local name=$1
  shift
  g++ -std=c++17 -O1 -Wall -Idv/model "$@" -o "${UNIT_OUT}/${name}" && "${UNIT_OUT}/${name}"
}
start ref_model model_test test_ref_model dv/model/test_ref_model.cpp dv/model/etn_ref_model.cpp \
  dv/model/etn_play_model.cpp
start spy_model model_test test_spy_model dv/model/test_spy_model.cpp dv/model/etn_spy_model.cpp

for index in "${!pids[@]}"; do
  name=${names[${index}]}
  if wait "${pids[${index}]}"; then
    echo "PASS ${name}"
    passed=$((passed + 1))
  else
    echo "FAIL ${name} (log ${UNIT_OUT}/${name}.out)"
    tail -20 "${UNIT_OUT}/${name}.out"
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
