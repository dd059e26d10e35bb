#!/usr/bin/env bash
# Build and run the engine unit testbench for one FEATURES and DEPTH.
# Usage: run.sh FEATURES DEPTH [SEED], from the repository root.
set -euo pipefail

features=${1:?FEATURES}
depth=${2:?DEPTH}
seed=${3:-1}
out=${UNIT_OUT:-build/unit}/engine_tb_f${features}_d${depth}

rtl=(
  rtl/etn_pkg.sv
  rtl/etn_time_if.sv
  rtl/etn_bin_if.sv
  rtl/etn_bank_if.sv
  rtl/etn_load_if.sv
  rtl/etn_ram_sp.sv
  rtl/etn_ram_1r1w.sv
  rtl/etn_clock_gate.sv
  dv/macros/*.sv
  rtl/etn_and_or3.sv
  rtl/etn_bin_select.sv
  rtl/etn_tree_level.sv
  rtl/etn_engine.sv
  rtl/etn_bin_bank.sv
  rtl/sva/etn_bin_bank_sva.sv
  rtl/sva/etn_engine_sva.sv
  rtl/sva/etn_tree_level_sva.sv
  dv/tb/etn_ram_backdoor.sv
  dv/unit/engine/etn_engine_tb.sv
  dv/unit/engine/node_access.cpp
)

# Coverage build, with one data file per run
coverage=()
plusargs=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
  plusargs=(+verilator+coverage+file+"${out}.dat")
fi

mkdir -p "$(dirname "${out}")"
verilator --binary --timing --assert -j 2 \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style ${VERILATOR_EXTRA:-} "${coverage[@]}" \
  --top-module etn_engine_tb -GFEATURES="${features}" -GDEPTH="${depth}" \
  -CFLAGS "-std=c++17 -I$(pwd)/dv/tb" \
  --Mdir "${out}" -o etn_engine_tb "${rtl[@]}" >"${out}.build.log" 2>&1 || {
  cat "${out}.build.log"
  echo "FAIL FEATURES=${features} DEPTH=${depth}: build"
  exit 1
}

"${out}/etn_engine_tb" +verilator+rand+reset+2 +verilator+seed+"${seed}" +seed="${seed}" "${plusargs[@]}" | tee "${out}.log"
grep -q "^PASS" "${out}.log"
