#!/usr/bin/env bash
# Lint the event input and the binning at one FEATURES with Verilator and slang.
# Usage: lint.sh FEATURES, from the repository root.
set -euo pipefail

features=${1:?FEATURES}

common=(
  rtl/etn_pkg.sv
  rtl/etn_csr_if.sv
  rtl/etn_time_if.sv
  rtl/etn_feat_if.sv
  rtl/etn_meta_if.sv
  rtl/etn_load_if.sv
  rtl/etn_bin_if.sv
  rtl/etn_ram_sp.sv
  rtl/etn_ram_1r1w.sv
  dv/macros/*.sv
)
event_in=(
  rtl/etn_event_in.sv
  rtl/sva/etn_event_in_sva.sv
  dv/unit/event_in/etn_event_in_lint.sv
)
binning=(
  rtl/etn_bin_lane.sv
  rtl/etn_binning.sv
  rtl/sva/etn_bin_lane_sva.sv
  rtl/sva/etn_binning_sva.sv
  dv/unit/bin_lane/etn_binning_lint.sv
)

verilator --lint-only -Wall --top-module etn_event_in_lint -GFEATURES="${features}" \
  rtl/lint/waivers.vlt "${common[@]}" "${event_in[@]}"
verilator --lint-only -Wall --top-module etn_binning_lint -GFEATURES="${features}" \
  rtl/lint/waivers.vlt "${common[@]}" "${binning[@]}"
slang -q --top etn_event_in_lint -G FEATURES="${features}" "${common[@]}" "${event_in[@]}"
slang -q --top etn_binning_lint -G FEATURES="${features}" "${common[@]}" "${binning[@]}"
echo "PASS lint FEATURES=${features}"
