#!/usr/bin/env bash
# =============================================================================
# build_gate.sh : Verilator build of etna_sim on a gate-level netlist
# =============================================================================
#
# Usage: dv/gate/build_gate.sh NETLIST OUT CONFIGURATION
# The binary is OUT/etna_sim. CONFIGURATION (F16_E4_D4_C1) must be the one
# the netlist was synthesized for, because the harness takes its sizes from
# it. SIM_JOBS (2) sets the Verilator and C++ jobs.

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)

if [[ $# -ne 3 ]]; then
  echo "usage: $0 NETLIST OUT CONFIGURATION" >&2
  exit 2
fi
netlist=$(realpath "$1")
out=$(realpath -m "$2")
config=$3
if [[ ! $config =~ ^F([0-9]+)_E([0-9]+)_D([0-9]+)_C([0-9]+)$ ]]; then
  echo "build_gate.sh: FAIL: bad configuration $config" >&2
  exit 2
fi
features=${BASH_REMATCH[1]}
engines=${BASH_REMATCH[2]}
depth=${BASH_REMATCH[3]}
classes=${BASH_REMATCH[4]}

# Cell and macro models. The library's sequential file gives way to the
# project's flop and clock-gate models, which avoid a race in Verilator.
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v; do
  [[ $file == */asap7sc7p5t_SEQ_* ]] || models+=("$file")
done
models+=("$cells/empty.v" "$root/dv/gate/etn_gate_cells.sv")
for file in "$netlist" "${models[@]}" "$root/dv/macros/macros.f"; do
  if [[ ! -r $file ]]; then
    echo "build_gate.sh: FAIL: cannot read $file" >&2
    exit 1
  fi
done
mkdir -p "$out"
{
  echo "$netlist"
  printf '%s\n' "${models[@]}"
  sed -e '/^\s*$/d' -e "s|^|$root/|" "$root/dv/macros/macros.f"
} > "$out/sources.f"

# Harness, without the unit tests of the model
cd "$root"
harness=(dv/tb/*.cpp dv/model/etn_*.cpp)

# The cell models carry specify blocks and timescales that Verilator ignores,
# and the netlist leaves unused cell outputs open, so their warnings stay off.
opt=${SIM_OPT:--O1}
verilator --cc --exe --build -j "${SIM_JOBS:-2}" \
  --x-initial unique --x-assign unique -O2 -Wno-fatal \
  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-PINCONNECTEMPTY -Wno-PINMISSING \
  --top-module etn_top \
  -CFLAGS "$opt -std=c++17 -DETN_NO_BACKDOOR -DETN_FEATURES=$features -DETN_ENGINES=$engines -DETN_DEPTH=$depth -DETN_CLASSES=$classes -I$root/include -I$root/dv/model -I$root/dv/tb" \
  -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt OPT_GLOBAL=$opt" \
  --Mdir "$out" -o etna_sim \
  -f "$out/sources.f" \
  "${harness[@]}"
