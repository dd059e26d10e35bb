#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : every formal proof of the project
# =============================================================================
#
# Usage: dv/formal/run_formal.sh [OUTDIR] [PROOF ...]
# OUTDIR defaults to build/formal. Every task of dv/formal/latency.sby,
# tree_path.sby, bank.sby, parity.sby, scrub_path.sby, spy_frame*.sby,
# axi_port*.sby and play_buffer*.sby runs unless proofs are named (file:task
# or m01). The m01 proof runs only when named, because make mutants runs it
# as the check of its row. FORMAL_JOBS (4) limits the solver runs at once,
# FORMAL_TIMEOUT (2700) the seconds of each proof, FORMAL_PARITY_TIMEOUT (600)
# those of each parity and scrub path proof and FORMAL_M01_TIMEOUT (1800)
# those of the m01 group. One line is printed per proof, and the exit status
# is 0 only when every proof passed.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${1:-build/formal}
shift || true
selected=("$@")
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-2700}
parity_limit=${FORMAL_PARITY_TIMEOUT:-600}
m01_limit=${FORMAL_M01_TIMEOUT:-1800}
export TMPDIR=${TMPDIR:-/tmp}

for tool in yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla btormc btorsim sby python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_formal.sh: missing tool $tool"
    echo "FAIL formal not run"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Proof list
# -----------------------------------------------------------------------------
proofs=()
shopt -s nullglob
for file in dv/formal/latency.sby dv/formal/tree_path.sby dv/formal/bank.sby \
  dv/formal/parity.sby dv/formal/scrub_path.sby dv/formal/spy_frame*.sby \
  dv/formal/axi_port*.sby dv/formal/play_buffer*.sby; do
  name=$(basename "$file" .sby)
  if ! mapfile -t tasks < <(sby --dumptasks "$file"); then
    echo "run_formal.sh: cannot read the tasks of $file"
    echo "FAIL formal not run"
    exit 1
  fi
  if [[ ${#tasks[@]} -eq 0 ]]; then
    proofs+=("$name:")
  fi
  for task in "${tasks[@]}"; do
    proofs+=("$name:$task")
  done
done
shopt -u nullglob

if [[ ${#selected[@]} -gt 0 ]]; then
  for proof in "${selected[@]}"; do
    if [[ $proof != m01 && " ${proofs[*]} " != *" $proof "* ]]; then
      echo "run_formal.sh: no proof $proof"
      echo "FAIL formal not run"
      exit 1
    fi
  done
  proofs=("${selected[@]}")
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each proof runs into its own folder with its own time limit and writes its
# run time to a file. The m01 run is a group of about 150 small proofs, so it
# starts first and takes two of the slots for its two solver processes.
run_one() {
  local proof=$1
  local dir=$out/${proof/:/_}
  local start=$SECONDS
  local status=0
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ $proof == m01 ]]; then
    FORMAL_JOBS=2 timeout "$m01_limit" bash dv/formal/run_m01.sh "$dir/work" > "$dir/run.log" 2>&1
    status=$?
  else
    local file=dv/formal/${proof%%:*}.sby
    local task=${proof#*:}
    local proof_limit=$limit
    if [[ $proof == parity:* || $proof == scrub_path:* ]]; then
      proof_limit=$parity_limit
    fi
    timeout "$proof_limit" sby -f --prefix "$dir/sby" "$file" ${task:+"$task"} > "$dir/run.log" 2>&1
    status=$?
  fi
  echo "$status $((SECONDS - start))" > "$dir/exit"
}

start=$SECONDS
pool=()
m01_pid=
for proof in "${proofs[@]}"; do
  if [[ $proof == m01 ]]; then
    run_one "$proof" &
    m01_pid=$!
    continue
  fi
  slots=$jobs
  if [[ -n $m01_pid ]] && kill -0 "$m01_pid" 2> /dev/null; then
    slots=$((jobs > 2 ? jobs - 2 : 1))
  fi
  while [[ ${#pool[@]} -ge $slots ]]; do
    wait -n "${pool[@]}"
    alive=()
    for pid in "${pool[@]}"; do
      kill -0 "$pid" 2> /dev/null && alive+=("$pid")
    done
    pool=("${alive[@]}")
  done
  run_one "$proof" &
  pool+=($!)
done
wait

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# A proof passes only with exit status 0, a PASS status from sby and a known
# engine result. Anything else, including a time-out (status 124), fails.
failed=0
printf '%-34s %-32s %-8s %s\n' proof depth result seconds
for proof in "${proofs[@]}"; do
  dir=$out/${proof/:/_}
  read -r status seconds < "$dir/exit" 2> /dev/null || { status=missing; seconds=-; }
  result=FAIL
  depth=unknown
  if [[ $proof == m01 ]]; then
    if [[ $status == 0 ]] && grep -q '^PASS m01 proved equivalent' "$dir/run.log"; then
      result=PASS
      depth="unbounded, $(grep -o '[0-9]* of [0-9]* tasks passed' "$dir/run.log")"
    fi
  else
    task=${proof#*:}
    work=$dir/sby${task:+_$task}
    verdict=
    [[ -f $work/status ]] && read -r verdict _ < "$work/status"
    depth=$(python3 - "$work" << 'PYTHON'
import re, sys
work = sys.argv[1]
try:
    config = open(work + "/config.sby").read()
    log = open(work + "/logfile.txt").read()
except OSError:
    sys.exit(1)
options = dict(re.findall(r"^(mode|depth)\s+(\S+)", config.split("[engines]")[0], re.M))
mode = options.get("mode", "")
steps = options.get("depth", "20")
if mode == "bmc" and "DONE (PASS" in log:
    print(f"bounded, {steps} steps")
elif mode == "prove" and "successful proof by k-induction" in log:
    print(f"unbounded, induction {steps} steps")
elif mode == "prove" and re.search(r"abc pdr\) returned pass", log, re.I):
    print("unbounded, pdr")
elif mode == "cover" and "DONE (PASS" in log:
    print(f"cover within {steps} steps")
else:
    sys.exit(1)
PYTHON
    ) || depth=unknown
    if [[ $status == 0 && $verdict == PASS && $depth != unknown ]]; then
      result=PASS
    fi
  fi
  if [[ $status == 124 ]]; then
    result=TIMEOUT
  fi
  if [[ $result != PASS ]]; then
    failed=$((failed + 1))
  fi
  printf '%-34s %-32s %-8s %s\n' "$proof" "$depth" "$result" "$seconds"
done

echo "run time $((SECONDS - start)) s, $((${#proofs[@]} - failed)) of ${#proofs[@]} proofs passed"
if [[ $failed -eq 0 ]]; then
  echo "PASS formal"
else
  echo "FAIL formal, $failed proofs did not pass (logs in $out)"
  exit 1
fi
