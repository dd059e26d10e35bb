#!/usr/bin/env bash
# =============================================================================
# sweep.sh : seed sweep of top-level etna_sim runs
# =============================================================================
#
# Usage: dv/tests/sweep.sh [BUILD] [SEEDS] [NAME_PATTERN] [CONFIGURATIONS]
# Every selected line runs at every seed and at every configuration listed,
# where "own" stands for the build named on the line.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${1:-build/sweep}
seed_list=${2:-${SEEDS:-1-50}}       # such as 1-50 or 3,7,20-29
filter=${3:-}                        # regex on the line name
wanted=${4:-own}                     # own, F16_E4_D4_C1, ...
list=dv/tests/tests.txt
limit=${TEST_TIMEOUT:-1800}          # seconds for one run
jobs=${JOBS:-3}                      # builds and runs side by side
niceness=${NICE:-10}
out=${SWEEP_OUT:-$build/seeds}       # logs and results.txt

export SIM_JOBS=${SIM_JOBS:-2}
export SIM_OPT=${SIM_OPT:--O1}

# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
seeds=()
IFS=, read -r -a parts <<< "$seed_list"
for part in "${parts[@]}"; do
  if [[ $part =~ ^([0-9]+)-([0-9]+)$ ]] && ((10#${BASH_REMATCH[1]} <= 10#${BASH_REMATCH[2]})); then
    for ((seed = 10#${BASH_REMATCH[1]}; seed <= 10#${BASH_REMATCH[2]}; seed++)); do seeds+=("$seed"); done
  elif [[ $part =~ ^[0-9]+$ ]]; then
    seeds+=("$((10#$part))")
  else
    echo "sweep.sh: '$part' in '$seed_list' is not a seed or a range such as 1-50"
    exit 2
  fi
done
if [[ ${#seeds[@]} -eq 0 ]]; then
  echo "sweep.sh: no seed in '$seed_list'"
  exit 2
fi
mapfile -t seeds < <(printf '%s\n' "${seeds[@]}" | awk '!seen[$0]++')

# -----------------------------------------------------------------------------
# Runs: each selected line at each configuration
# -----------------------------------------------------------------------------
names=()
configs=()
flags=()
arguments=()
while read -r name config flag rest; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $filter && ! $name =~ $filter ]] && continue
  for target in $wanted; do
    [[ $target == own ]] && target=$config
    if [[ ! $target =~ ^F[0-9]+_E[0-9]+_D[0-9]+_C[0-9]+$ ]]; then
      echo "sweep.sh: '$target' is not a configuration such as F16_E4_D4_C1"
      exit 2
    fi
    duplicate=0
    for ((i = 0; i < ${#names[@]}; i++)); do
      [[ ${names[$i]} == "$name" && ${configs[$i]} == "$target" ]] && duplicate=1
    done
    [[ $duplicate == 1 ]] && continue
    names+=("$name")
    configs+=("$target")
    flags+=("$flag")
    arguments+=("${rest//\{build\}/$build}")
  done
done < "$list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "sweep.sh: no run selected from $list"
  exit 1
fi
mkdir -p "$out"

# RTL state, for the record of the sweep
digest=$(find rtl -type f | LC_ALL=C sort | xargs md5sum | md5sum | cut -c1-12)
if [[ $(git rev-parse --show-toplevel 2>/dev/null) == "$root" ]]; then
  head=$(git rev-parse HEAD)
  changed=$(git diff --shortstat HEAD -- rtl/ | sed "s/^ *//")
  untracked=$(git ls-files --others --exclude-standard rtl/ | wc -l)
  rtl="HEAD ${head:0:7}, ${changed:-no change}, $untracked untracked, digest $digest"
else
  head=none
  rtl="not a git work tree, digest $digest"
fi
{
  echo "sweep of $seed_list, pattern '$filter', configurations $wanted, $(date -u '+%Y-%m-%d %H:%M UTC')"
  echo "rtl: $rtl"
  if [[ $head != none ]]; then
    git diff --stat HEAD -- rtl/
    git status --short rtl/
  fi
} > "$out/rtl_state.txt"
echo "rtl: $rtl"
echo "${#names[@]} runs, ${#seeds[@]} seeds, $((${#names[@]} * ${#seeds[@]})) runs in all"

# -----------------------------------------------------------------------------
# Job control
# -----------------------------------------------------------------------------
# Every job writes its exit status through a rename, so a half-written file is
# never read. A job that leaves no file is reported as a crash.
stop() {
  local pid
  for pid in $(jobs -rp); do
    pkill -TERM -P "$pid" 2>/dev/null
    kill "$pid" 2>/dev/null
  done
  exit 130
}
trap stop INT TERM

slot() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
}

build_job() {
  nice -n "$niceness" bash dv/tests/build_sim.sh "$build" "$1" > "$out/build_$1.log" 2>&1
  echo $? > "$out/$1.part"
  mv "$out/$1.part" "$out/$1.built"
}

# Wall and CPU time in tenths of a second, because the machine is shared and
# the wall time of a run depends on the load.
run_job() {
  local i=$1 seed=$2 stem=$out/${names[$1]}_${configs[$1]}_s$2 status cpu TIMEFORMAT='%R %U %S'
  # shellcheck disable=SC2086
  { time nice -n "$niceness" timeout "$limit" "$build/sim_${configs[$i]}/etna_sim" ${arguments[$i]} --check \
      --seed "$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$stem.log" 2>&1; } 2> "$stem.time"
  status=$?
  cpu=$(tail -n 1 "$stem.time" | awk 'NF == 3 {printf "%d %d", $1 * 10, ($2 + $3) * 10}')
  echo "$status ${cpu:-0 0}" > "$stem.part"
  mv "$stem.part" "$stem.status"
}

# -----------------------------------------------------------------------------
# Builds, one for each configuration
# -----------------------------------------------------------------------------
mapfile -t targets < <(printf '%s\n' "${configs[@]}" | awk '!seen[$0]++')
for config in "${targets[@]}"; do
  rm -f "$out/$config.built"
  slot
  build_job "$config" &
done

declare -A built
ready() {
  [[ -n ${built[$1]:-} ]] && return 0
  [[ -f $out/$1.built || -z $(jobs -rp) ]] || return 1
  if [[ $(cat "$out/$1.built" 2>/dev/null) == 0 ]]; then
    built[$1]=1
    echo "built $1"
  else
    built[$1]=0
    echo "BUILD FAILED $1 (see $out/build_$1.log)"
  fi
}

# -----------------------------------------------------------------------------
# Runs, seed by seed as their builds end
# -----------------------------------------------------------------------------
for i in "${!names[@]}"; do
  for seed in "${seeds[@]}"; do
    rm -f "$out/${names[$i]}_${configs[$i]}_s$seed".{log,status,part,time}
  done
done

pending=("${!names[@]}")
while [[ ${#pending[@]} -gt 0 ]]; do
  waiting=()
  for i in "${pending[@]}"; do
    if ! ready "${configs[$i]}"; then
      waiting+=("$i")
      continue
    fi
    for seed in "${seeds[@]}"; do
      stem=$out/${names[$i]}_${configs[$i]}_s$seed
      if [[ ${built[${configs[$i]}]} == 1 ]]; then
        slot
        run_job "$i" "$seed" &
      else
        echo "build of ${configs[$i]} failed" > "$stem.log"
        echo "build 0" > "$stem.status"
      fi
    done
  done
  pending=("${waiting[@]}")
  [[ ${#pending[@]} -eq 0 ]] || wait -n
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
# A run passes on exit status 0 with a PASS summary line. Status 124 is the
# time-out of this script, and a signal, a missing summary line or an
# unreadable status file is a crash. Passes are counted and every other run
# is a failure, so a run that is never reported cannot pass.
seconds() { printf '%d.%d' $(($1 / 10)) $(($1 % 10)); }

results=$out/results.txt
: > "$results"
total_passed=0
total_known=0
table=()
for i in "${!names[@]}"; do
  name=${names[$i]}
  config=${configs[$i]}
  passed=0
  failed=0
  known=0
  longest=0
  sum=0
  cpu_sum=0
  bad=()
  for seed in "${seeds[@]}"; do
    stem=$out/${name}_${config}_s$seed
    status=none
    tenths=0
    cpu=0
    [[ -f $stem.status ]] && read -r status tenths cpu < "$stem.status"
    [[ $status =~ ^([0-9]+|build)$ ]] || status=none
    [[ $tenths =~ ^[0-9]+$ ]] || tenths=0
    [[ $cpu =~ ^[0-9]+$ ]] || cpu=0
    summary=$(grep -E '^etna_sim ' "$stem.log" 2>/dev/null | tail -1)
    if [[ $status == 0 ]] && [[ $summary =~ :\ PASS ]]; then
      result=PASS
    elif [[ $status == build ]]; then
      result=BUILD
      summary="build of $config failed"
    elif [[ $status == 124 ]]; then
      result=TIMEOUT
      summary="time-out after $limit s"
    elif [[ $status == none || $status -gt 128 || -z $summary ]]; then
      result=CRASH
      summary="exit status $status, ${summary:-no summary line}"
    else
      result=FAIL
    fi
    if [[ $result != PASS && ${flags[$i]} == known && $result != BUILD ]]; then
      result="KNOWN/$result"
      known=$((known + 1))
    fi
    printf '%s %s %s %s %s %s %s\n' "$name" "$config" "$seed" "$result" "$(seconds "$tenths")" \
      "$(seconds "$cpu")" "$summary" >> "$results"
    sum=$((sum + tenths))
    cpu_sum=$((cpu_sum + cpu))
    ((tenths > longest)) && longest=$tenths
    if [[ $result == PASS ]]; then
      passed=$((passed + 1))
      continue
    fi
    [[ $result == KNOWN/* ]] || failed=$((failed + 1))
    bad+=("$seed")
    printf '%-13s %-23s %-14s seed %-5s %s\n' "$result" "$name" "$config" "$seed" "$summary"
    grep -m 3 -E '^FAIL' "$stem.log" 2>/dev/null | sed 's/^/        /'
  done
  total_passed=$((total_passed + passed))
  total_known=$((total_known + known))
  table+=("$(printf '%-23s %-14s %5d %6d %6d %5d %7ss %7ss %7ss  %s' "$name" "$config" "${#seeds[@]}" "$passed" \
    "$failed" "$known" "$(seconds $((sum / ${#seeds[@]})))" "$(seconds "$longest")" \
    "$(seconds $((cpu_sum / ${#seeds[@]})))" "${bad[*]:-}")")
done

echo
printf '%-23s %-14s %5s %6s %6s %5s %8s %8s %8s  %s\n' run build seeds passed failed known "mean" "max" "cpu" \
  "failing seeds"
printf '%s\n' "${table[@]}"
echo
runs=$((${#names[@]} * ${#seeds[@]}))
total_failed=$((runs - total_passed - total_known))
[[ $total_known -gt 0 ]] && echo "$total_known runs of known issues failed and are not counted"
echo "$runs runs of ${#names[@]} lines over ${#seeds[@]} seeds: $total_passed passed, $total_failed failed"
[[ $total_failed -eq 0 ]]
