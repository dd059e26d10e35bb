#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the top-level etna_sim test list
# =============================================================================
#
# Usage: dv/tests/run_tests.sh [BUILD] [SEED] [NAME_PATTERN]
# Builds and runs go side by side, at most JOBS (nproc) at a time, and the
# results are printed in list order. SIM_JOBS and SIM_OPT pass to build_sim.sh.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${1:-build}
seed=${2:-${SEED:-11}}
filter=${3:-}
list=dv/tests/tests.txt
limit=${TEST_TIMEOUT:-1800}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/tests"

# Two compile jobs for each build, because the builds share the machine. -O1
# compiles in 60 to 80 % of the -O2 time, and the runs take about as long.
export SIM_JOBS=${SIM_JOBS:-2}
export SIM_OPT=${SIM_OPT:--O1}

# The Verilator runtime files compile alike for every build, and a build made
# again from unchanged sources compiles nothing.
if command -v ccache > /dev/null; then
  mkdir -p "$build/ccache"
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$(cd "$build/ccache" && pwd)} CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1
fi

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
names=()
configs=()
flags=()
arguments=()
while read -r name config flag rest; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $filter && ! $name =~ $filter ]] && continue
  names+=("$name")
  configs+=("$config")
  flags+=("$flag")
  arguments+=("${rest//\{build\}/$build}")
done < "$list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "run_tests.sh: no test selected from $list"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Job control
# -----------------------------------------------------------------------------
# Every build and run writes its exit status to a file when it ends, through
# a rename so that a half-written file is never read. A job that dies before
# that leaves no file and is reported as failed once nothing else runs.
slot() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
    report
  done
}

build_job() {
  bash dv/tests/build_sim.sh "$build" "$1" > "$build/tests/build_$1.log" 2>&1
  echo $? > "$build/tests/$1.part"
  mv "$build/tests/$1.part" "$build/tests/$1.built"
}

run_job() {
  local i=$1 log=$build/tests/${names[$1]}.log start=$SECONDS status
  # shellcheck disable=SC2086
  # The list seed goes first, so a line that names its own seed keeps it
  timeout "$limit" "$build/sim_${configs[$i]}/etna_sim" --check --seed "$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" ${arguments[$i]} > "$log" 2>&1
  status=$?
  [[ $status -eq 124 ]] && echo "time-out after $limit s" >> "$log"
  echo "$status $((SECONDS - start))" > "$build/tests/${names[$i]}.part"
  mv "$build/tests/${names[$i]}.part" "$build/tests/${names[$i]}.status"
}

# True once the build of a configuration has ended, which is then reported
declare -A built
ready() {
  [[ -n ${built[$1]:-} ]] && return 0
  [[ -f $build/tests/$1.built || -z $(jobs -rp) ]] || return 1
  if [[ $(cat "$build/tests/$1.built" 2>/dev/null) == 0 ]]; then
    built[$1]=1
    echo "built $1"
  else
    built[$1]=0
    echo "BUILD FAILED $1 (see $build/tests/build_$1.log)"
  fi
}

# -----------------------------------------------------------------------------
# Results, in list order
# -----------------------------------------------------------------------------
passed=0
failed=0
known=0
next=0
declare -A started
report() {
  local name config log status seconds summary result
  while [[ $next -lt ${#names[@]} && -n ${started[$next]:-} ]]; do
    name=${names[$next]}
    config=${configs[$next]}
    log=$build/tests/$name.log
    if [[ -f $build/tests/$name.status ]]; then
      read -r status seconds < "$build/tests/$name.status"
    elif [[ -z $(jobs -rp) ]]; then
      status=none
      seconds=0
      echo "no exit status written" >> "$log"
    else
      return
    fi
    summary=$(grep -E '^etna_sim ' "$log" | tail -1)
    [[ -z $summary ]] && summary="no summary line, exit status $status"
    if [[ $status == 0 ]] && grep -qE '^etna_sim .*: PASS' "$log"; then
      result=PASS
      passed=$((passed + 1))
    elif [[ ${flags[$next]} == known ]]; then
      result=KNOWN
      known=$((known + 1))
    else
      result=FAIL
      failed=$((failed + 1))
    fi
    printf '%-5s %-22s %-14s %4ds  %s\n' "$result" "$name" "$config" "$seconds" "$summary"
    [[ $result != PASS ]] && grep -m 3 -E '^FAIL' "$log" | sed 's/^/        /'
    next=$((next + 1))
  done
}

# -----------------------------------------------------------------------------
# Builds, in order of first use
# -----------------------------------------------------------------------------
for name in "${names[@]}"; do
  rm -f "$build/tests/$name.status"
done
for config in $(printf '%s\n' "${configs[@]}" | awk '!seen[$0]++'); do
  rm -f "$build/tests/$config.built"
  slot
  build_job "$config" &
done

# -----------------------------------------------------------------------------
# Runs, longest first as their builds end
# -----------------------------------------------------------------------------
mapfile -t pending < <(
  for i in "${!names[@]}"; do
    crossings=0
    [[ ${arguments[$i]} =~ --crossings\ +([0-9]+) ]] && crossings=${BASH_REMATCH[1]}
    echo "$crossings $i"
  done | sort -s -k1,1nr | cut -d' ' -f2
)
while [[ ${#pending[@]} -gt 0 ]]; do
  waiting=()
  for i in "${pending[@]}"; do
    config=${configs[$i]}
    if ! ready "$config"; then
      waiting+=("$i")
      continue
    fi
    if [[ ${built[$config]} == 1 ]]; then
      slot
      run_job "$i" &
    else
      echo "build of $config failed" > "$build/tests/${names[$i]}.log"
      echo "1 0" > "$build/tests/${names[$i]}.status"
    fi
    started[$i]=1
  done
  pending=("${waiting[@]}")
  report
  [[ ${#pending[@]} -eq 0 ]] || wait -n
done

while [[ $next -lt ${#names[@]} ]]; do
  wait -n
  report
done

[[ $known -gt 0 ]] && echo "$known known issues failed and are not counted"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
