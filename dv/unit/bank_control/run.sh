#!/usr/bin/env bash
# =============================================================================
# run.sh : bank control unit testbench for one build
# =============================================================================
# Usage: run.sh FEATURES ENGINES DEPTH, from the repository root.
set -euo pipefail

features=${1:?FEATURES}
engines=${2:?ENGINES}
depth=${3:?DEPTH}
out=${UNIT_OUT:-build/unit}/bank_control_tb_f${features}_e${engines}_d${depth}

rtl=(
  rtl/etn_pkg.sv
  rtl/etn_time_if.sv
  rtl/etn_feat_if.sv
  rtl/etn_meta_if.sv
  rtl/etn_model_bank_if.sv
  rtl/etn_csr_if.sv
  rtl/etn_play_if.sv
  rtl/etn_ram_1r1w.sv
  rtl/etn_clock_gate.sv
  dv/macros/*.sv
  rtl/etn_event_in.sv
  rtl/etn_axil_sub.sv
  rtl/etn_regs.sv
  rtl/sva/etn_event_in_sva.sv
  rtl/sva/etn_model_bank_sva.sv
  rtl/sva/etn_regs_sva.sv
  dv/unit/bank_control/etn_bank_control_tb.sv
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
  --top-module etn_bank_control_tb -GFEATURES="${features}" -GENGINES="${engines}" \
  -GDEPTH="${depth}" --Mdir "${out}" -o etn_bank_control_tb "${rtl[@]}" >"${out}.build.log" 2>&1 || {
  cat "${out}.build.log"
  echo "FAIL FEATURES=${features} ENGINES=${engines} DEPTH=${depth}: build"
  exit 1
}

"${out}/etn_bank_control_tb" +verilator+rand+reset+2 "${plusargs[@]}" | tee "${out}.log"
grep -q "^PASS" "${out}.log"
