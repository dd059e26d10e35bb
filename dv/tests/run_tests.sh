#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the top-level etna_sim test list
# =============================================================================
#
# Usage: dv/tests/run_tests.sh [BUILD] [SEED] [NAME_PATTERN]

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${1:-build}
seed=${2:-${SEED:-11}}
filter=${3:-}
list=dv/tests/tests.txt
limit=${TEST_TIMEOUT:-1800}
mkdir -p "$build/tests"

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
# Builds
# -----------------------------------------------------------------------------
declare -A built
for config in $(printf '%s\n' "${configs[@]}" | sort -u); do
  log=$build/tests/build_$config.log
  if bash dv/tests/build_sim.sh "$build" "$config" > "$log" 2>&1; then
    built[$config]=1
    echo "built $config"
  else
    built[$config]=0
    echo "BUILD FAILED $config (see $log)"
  fi
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
passed=0
failed=0
known=0
for i in "${!names[@]}"; do
  name=${names[$i]}
  config=${configs[$i]}
  flag=${flags[$i]}
  log=$build/tests/$name.log
  start=$SECONDS
  if [[ ${built[$config]} != 1 ]]; then
    echo "build of $config failed" > "$log"
    status=1
  else
    # shellcheck disable=SC2086
    timeout "$limit" "$build/sim_$config/etna_sim" ${arguments[$i]} --check --seed "$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
    status=$?
    [[ $status -eq 124 ]] && echo "time-out after $limit s" >> "$log"
  fi
  summary=$(grep -E '^etna_sim ' "$log" | tail -1)
  [[ -z $summary ]] && summary="no summary line, exit status $status"
  seconds=$((SECONDS - start))
  if [[ $status -eq 0 ]] && grep -qE '^etna_sim .*: PASS' "$log"; then
    passed=$((passed + 1))
    printf '%-5s %-22s %-14s %4ds  %s\n' PASS "$name" "$config" "$seconds" "$summary"
  elif [[ $flag == known ]]; then
    known=$((known + 1))
    printf '%-5s %-22s %-14s %4ds  %s\n' KNOWN "$name" "$config" "$seconds" "$summary"
    grep -m 3 -E '^FAIL' "$log" | sed 's/^/        /'
  else
    failed=$((failed + 1))
    printf '%-5s %-22s %-14s %4ds  %s\n' FAIL "$name" "$config" "$seconds" "$summary"
    grep -m 3 -E '^FAIL' "$log" | sed 's/^/        /'
  fi
done

[[ $known -gt 0 ]] && echo "$known known issues failed and are not counted"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
