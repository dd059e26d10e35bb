#!/usr/bin/env bash
# =============================================================================
# build_sim.sh : Verilator build of etna_sim for one configuration
# =============================================================================
#
# Usage: dv/tests/build_sim.sh [BUILD] [CONFIGURATION]
# The binary is BUILD/sim_CONFIGURATION/etna_sim (BUILD defaults to build,
# CONFIGURATION to F64_E16_D6_C4). The default configuration is also copied
# to BUILD/etna_sim. The two arguments may come in either order. SIM_JOBS (4)
# sets the Verilator and C++ jobs and SIM_OPT (-O2) the C++ optimisation of
# every file but the slow ones.
# COVERAGE=1 adds line and cover-point counting and the cover modules.

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=build
config=F64_E16_D6_C4
for arg in "$@"; do
  if [[ $arg =~ ^F[0-9]+_E[0-9]+_D[0-9]+_C[0-9]+$ ]]; then config=$arg; else build=$arg; fi
done
[[ $config =~ ^F([0-9]+)_E([0-9]+)_D([0-9]+)_C([0-9]+)$ ]]
features=${BASH_REMATCH[1]}
engines=${BASH_REMATCH[2]}
depth=${BASH_REMATCH[3]}
classes=${BASH_REMATCH[4]}
out=$build/sim_$config

# RTL file list, assertions and RAM macro models, each file once
mkdir -p "$out"
{
  if [[ -f rtl/etn_top.f ]]; then
    cat rtl/etn_top.f
    [[ -f rtl/etn_sva.f ]] && cat rtl/etn_sva.f
  else
    echo rtl/etn_pkg.sv
    ls rtl/etn_*_if.sv rtl/*.sv rtl/sva/*.sv
  fi
  if [[ -f dv/macros/macros.f ]]; then cat dv/macros/macros.f; else ls dv/macros/*.sv; fi
  # node backdoor of the C++ tests, bound into the RAM wrappers
  echo dv/tb/etn_ram_backdoor.sv
  if [[ ${COVERAGE:-0} == 1 ]]; then cat dv/cover/etn_cover.f; fi
} | awk 'NF && !seen[$0]++' > "$out/sources.f"
sources=(-f "$out/sources.f")

# Coverage build
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
fi

# The slow files hold the constructors, the reset of every variable and the
# settle code, which run once, so they compile without optimisation. They are
# half of the C++ of a build and compile in a third of the -O1 time.
opt=${SIM_OPT:--O2}
verilator --cc --exe --build -j "${SIM_JOBS:-4}" \
  --assert --x-initial unique --x-assign unique -O2 -Wno-fatal "${coverage[@]}" \
  --top-module etn_top \
  -GFEATURES="$features" -GENGINES="$engines" -GDEPTH="$depth" -GCLASSES="$classes" \
  -CFLAGS "-std=c++17 -Wall -DETN_FEATURES=$features -DETN_ENGINES=$engines -DETN_DEPTH=$depth -DETN_CLASSES=$classes -I$root/include -I$root/dv/model -I$root/dv/tb" \
  -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" \
  --Mdir "$out" -o etna_sim \
  "${sources[@]}" \
  dv/tb/etna_sim.cpp dv/tb/spy_tests.cpp dv/tb/play_tests.cpp dv/tb/mix_tests.cpp dv/tb/cover_tests.cpp dv/tb/bank_tests.cpp dv/tb/parity_tests.cpp dv/tb/parity_edge_tests.cpp dv/tb/parity_cycle_tests.cpp dv/tb/saturate_tests.cpp dv/tb/axi_mem.cpp dv/tb/axil_master.cpp dv/tb/stream_driver.cpp \
  dv/tb/checker.cpp dv/tb/model_image.cpp dv/model/etn_ref_model.cpp dv/model/etn_play_model.cpp dv/model/etn_spy_model.cpp

if [[ $config == F64_E16_D6_C4 ]]; then
  cp "$out/etna_sim" "$build/etna_sim"
fi
