#!/usr/bin/env bash
# Build and run the cut search testbench for one FEATURES.
# Usage: run.sh FEATURES [SEED], from the repository root.
set -euo pipefail

features=${1:?FEATURES}
seed=${2:-1}
out=${UNIT_OUT:-build/unit}/bin_lane_f${features}

rtl=(
  rtl/etn_pkg.sv
  rtl/etn_feat_if.sv
  rtl/etn_load_if.sv
  rtl/etn_bin_if.sv
  rtl/etn_ram_sp.sv
  rtl/etn_ram_1r1w.sv
  dv/macros/*.sv
  rtl/etn_bin_lane.sv
  rtl/etn_cut_queue.sv
  rtl/etn_binning.sv
  rtl/sva/etn_bin_lane_sva.sv
  rtl/sva/etn_cut_queue_sva.sv
  rtl/sva/etn_binning_sva.sv
  dv/unit/bin_lane/etn_bin_lane_tb.sv
)

# Coverage build, with one data file per run
coverage=()
plusargs=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
  plusargs=(+verilator+coverage+file+"${out}.dat")
  rtl+=(dv/cover/etn_bin_lane_cover.sv)
fi

mkdir -p "$(dirname "${out}")"
verilator --binary --timing --assert -j 2 \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style ${VERILATOR_EXTRA:-} "${coverage[@]}" \
  --top-module etn_bin_lane_tb -GFEATURES="${features}" -GSEED="${seed}" \
  --Mdir "${out}" -o etn_bin_lane_tb "${rtl[@]}" >"${out}.build.log" 2>&1 || {
  cat "${out}.build.log"
  echo "FAIL FEATURES=${features}: build"
  exit 1
}

"${out}/etn_bin_lane_tb" +verilator+rand+reset+2 +verilator+seed+"${seed}" "${plusargs[@]}" | tee "${out}.log"
grep -q "^PASS" "${out}.log"
