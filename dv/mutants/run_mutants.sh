#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : runs each planted fault on its own copy
# =============================================================================
#
# Usage: dv/mutants/run_mutants.sh [OUTDIR] [ID ...]
# OUTDIR defaults to build/mutants. MUTANT_JOBS (nproc copies at once),
# MUTANT_BUILD_JOBS (2 compile jobs for each copy), SEED (11) and
# MUTANT_TIMEOUT (2700 s for each build or run) and FORMAL_TIMEOUT (5400 s for
# each proof) may be set. A waiver column that starts with "known:" marks a
# survivor with no killing test yet. It is reported as known with its reason
# and does not fail the run. A waiver column of the form "equivalent:
# dv/formal/SCRIPT, ..." names a proof script, which is run in place of the
# test and must exit with status 0.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${1:-build/mutants}
shift || true
selected=("$@")
jobs=${MUTANT_JOBS:-$(nproc)}
build_jobs=${MUTANT_BUILD_JOBS:-2}
seed=${SEED:-11}
limit=${MUTANT_TIMEOUT:-2700}
proof_limit=${FORMAL_TIMEOUT:-5400}
table=dv/mutants/mutants.tsv
start_time=$SECONDS

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# A fault copy differs from its baseline copy in one line, so most of its C++
# is the same. Paths under OUT are hashed relative to the build folder, so
# every copy hits the objects of its baseline.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
else
  echo "ccache not found, so every fault build compiles in full"
fi

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
ids=()
declare -A file_of line_of old_of new_of class_of test_of waiver_of
unparsed=()
if [[ ! -f $table ]]; then
  echo "run_mutants.sh: $table not found"
  echo "0 passed, 0 failed"
  exit 1
fi
while IFS= read -r row; do
  [[ -z $row || $row == \#* ]] && continue
  IFS=$'\t' read -r -a fields <<< "$row"
  if [[ ${#fields[@]} -ne 8 || ! ${fields[2]} =~ ^[0-9]+$ ]]; then
    unparsed+=("${row%%$'\t'*}")
    continue
  fi
  id=${fields[0]}
  if [[ ${#selected[@]} -gt 0 ]] && ! printf '%s\n' "${selected[@]}" | grep -qxF "$id"; then
    continue
  fi
  ids+=("$id")
  file_of[$id]=${fields[1]}
  line_of[$id]=${fields[2]}
  old_of[$id]=${fields[3]}
  new_of[$id]=${fields[4]}
  class_of[$id]=${fields[5]}
  test_of[$id]=${fields[6]}
  waiver_of[$id]=${fields[7]}
done < "$table"

for id in "${selected[@]}"; do
  [[ -n ${file_of[$id]:-} ]] || unparsed+=("$id")
done

waivers=$(grep -v '^#' "$table" | awk -F'\t' 'NF == 8 && $8 != "-" && $8 !~ /^known:/ && $8 !~ /^equivalent: dv\/formal\//' | wc -l)
if [[ $waivers -gt 2 ]]; then
  echo "run_mutants.sh: $waivers waived rows, at most 2 are allowed"
  echo "0 passed, 0 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Snapshot of the tree
# -----------------------------------------------------------------------------
# Every copy is taken from one snapshot, so the baselines and the faults see
# the same sources even while the work tree changes.
rm -rf "$out/tree"
mkdir -p "$out/tree"
cp -r rtl dv include tools "$out/tree/"

tests=()
for id in "${ids[@]}"; do
  printf '%s\n' "${tests[@]}" | grep -qxF "${test_of[$id]}" || tests+=("${test_of[$id]}")
done

if printf '%s\n' "${tests[@]}" | grep -qF '{build}'; then
  echo "generating cases"
  if ! (cd "$out/tree" && bash tools/gen_cases.sh "$out/cases") > "$out/cases.log" 2>&1; then
    echo "run_mutants.sh: case generation failed (see $out/cases.log)"
    echo "0 passed, 0 failed"
    exit 1
  fi
fi

# -----------------------------------------------------------------------------
# One test in one copy
# -----------------------------------------------------------------------------
# run_test COPY TEST RESULT writes "pass", "fail", "no build", "time-out" or
# "error" and a detail line to RESULT/verdict, and its logs to RESULT.
verdict() {
  printf '%s\t%s\n' "$2" "$3" > "$1/verdict"
  echo "$((SECONDS - job_start))" > "$1/seconds"
}

run_test() {
  local dir=$1 test=$2 result=$3 log=$3/test.log status
  local -a words
  read -r -a words <<< "$test"
  mkdir -p "$result"

  case ${words[0]} in
    unit)
      local script=dv/unit/${words[1]}/run.sh
      if [[ ! -f $dir/$script ]]; then
        verdict "$result" error "$script not found"
        return
      fi
      mkdir -p "$dir/build/event" "$dir/build/engine" "$dir/unit"
      # The unit model is compiled without optimisation to keep the build
      # short, because its run is only a few hundred cycles.
      (cd "$dir" && UNIT_OUT="$dir/unit" \
        VERILATOR_EXTRA="--build-jobs $build_jobs -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0" \
        timeout "$limit" bash "$script" "${words[@]:2}" "$seed") > "$log" 2>&1
      status=$?
      if [[ $status -eq 124 ]]; then
        verdict "$result" time-out "after $limit s"
      elif grep -qE '^FAIL .*: build$' "$log"; then
        verdict "$result" "no build" "$(grep -m 1 -E '%Error' "$log")"
      elif [[ $status -eq 0 ]] && grep -q '^PASS' "$log"; then
        verdict "$result" pass "$(grep -m 1 '^PASS' "$log")"
      else
        verdict "$result" fail "$(grep -m 1 -E 'FAIL|Error|Assertion|%Fatal' "$log" || echo "exit status $status")"
      fi
      ;;

    list | sim)
      local build=${words[1]} arguments
      if [[ ${words[0]} == list ]]; then
        local entry
        entry=$(awk -v name="${words[2]}" '$1 == name' "$dir/dv/tests/tests.txt")
        read -r -a words <<< "$entry"
        if [[ -z $entry || ${words[1]} != "$build" ]]; then
          verdict "$result" error "no line ${test#list $build } at $build in tests.txt"
          return
        fi
        arguments=$(sed -E 's/^[^ ]+ +[^ ]+ +[^ ]+ +//' <<< "$entry")
      else
        arguments=${test#sim $build }
      fi
      arguments=${arguments//\{build\}/$out}

      # -O1 compiles in 60 to 80 % of the -O2 time, and these short runs
      # need no more.
      (cd "$dir" && SIM_JOBS=$build_jobs SIM_OPT=-O1 \
        timeout "$limit" bash dv/tests/build_sim.sh "$dir/build" "$build") > "$result/build.log" 2>&1
      status=$?
      if [[ $status -eq 124 ]]; then
        verdict "$result" time-out "build after $limit s"
        return
      elif [[ $status -ne 0 ]]; then
        verdict "$result" "no build" "$(grep -m 1 -E '%Error|error:' "$result/build.log")"
        return
      fi

      # shellcheck disable=SC2086
      (cd "$dir" && timeout "$limit" "$dir/build/sim_$build/etna_sim" $arguments --check --seed "$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$seed") > "$log" 2>&1
      status=$?
      if [[ $status -eq 124 ]]; then
        verdict "$result" time-out "run after $limit s"
      elif [[ $status -eq 2 ]] && grep -q '^usage' "$log"; then
        verdict "$result" error "$(grep -m 1 '^etna_sim:' "$log")"
      elif [[ $status -eq 0 ]] && grep -qE '^etna_sim .*: PASS' "$log"; then
        verdict "$result" pass "$(grep -E '^etna_sim ' "$log" | tail -1)"
      elif [[ $status -gt 128 ]]; then
        verdict "$result" fail "simulator ended by signal $((status - 128))"
      else
        verdict "$result" fail "$(grep -m 1 -E '^FAIL' "$log" || echo "exit status $status")"
      fi
      ;;

    *)
      verdict "$result" error "unknown test kind '${words[0]}'"
      ;;
  esac
}

# -----------------------------------------------------------------------------
# Baseline and fault jobs
# -----------------------------------------------------------------------------
# Baseline tests at one top-level build share one unmutated copy, so that
# build is made once. Each unit test has a copy of its own.
baseline() {
  local key=$1 dir=$out/copy_$1 index job_start
  shift
  rm -rf "$dir"
  cp -r "$out/tree" "$dir"
  for index in "$@"; do
    job_start=$SECONDS
    rm -rf "$out/baseline_$index"
    run_test "$dir" "${tests[$index]}" "$out/baseline_$index"
    touch "$out/warm_$key"
  done
}

mutant() {
  local id=$1 dir=$out/$1 job_start=$SECONDS
  rm -rf "$dir"
  cp -r "$out/tree" "$dir"

  # A proof script applies the fault to its own copy of the tree
  if [[ ${waiver_of[$id]} =~ ^equivalent:\ (dv/formal/[^,]+) ]]; then
    local script=${BASH_REMATCH[1]} status
    (cd "$dir" && timeout "$proof_limit" bash "$script" "$dir/formal") > "$dir/test.log" 2>&1
    status=$?
    if [[ $status -eq 0 ]]; then
      verdict "$dir" proved "$(tail -1 "$dir/test.log")"
    elif [[ $status -eq 124 ]]; then
      verdict "$dir" time-out "proof after $proof_limit s"
    else
      verdict "$dir" "not proved" "$(tail -1 "$dir/test.log")"
    fi
    return
  fi
  # The fault build starts once its baseline is built, to reuse its objects
  local key=${key_of[${test_of[$id]}]}
  while [[ ! -e $out/warm_$key ]] && kill -0 "${baseline_pid[$key]}" 2> /dev/null; do
    sleep 5
  done

  local where
  where=$(python3 -c 'import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    print("file not found")
    sys.exit(1)
if number > len(lines) or lines[number - 1] != old:
    moved = [str(index + 1) for index, text in enumerate(lines) if text == old]
    print("text now at line " + ", ".join(moved) if moved else "text not in file")
    sys.exit(1)
lines[number - 1] = new
open(path, "w").write("\n".join(lines))' "$dir/${file_of[$id]}" "${line_of[$id]}" "${old_of[$id]}" "${new_of[$id]}")
  if [[ $? -ne 0 ]]; then
    verdict "$dir" "line gone" "$where"
    return
  fi
  run_test "$dir" "${test_of[$id]}" "$dir"
}

running=0
launch() {
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
  "$@" &
  running=$((running + 1))
}

declare -A group_of key_of baseline_pid
groups=()
for index in "${!tests[@]}"; do
  read -r kind build _ <<< "${tests[$index]}"
  key=$index
  [[ $kind == list || $kind == sim ]] && key=$build
  [[ -n ${group_of[$key]:-} ]] || groups+=("$key")
  group_of[$key]+=" $index"
  key_of[${tests[$index]}]=$key
done

rm -f "$out"/warm_*
for key in "${groups[@]}"; do
  # shellcheck disable=SC2086
  launch baseline "$key" ${group_of[$key]}
  baseline_pid[$key]=$!
done
for id in "${ids[@]}"; do
  launch mutant "$id"
done
wait

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
declare -A baseline_of
for index in "${!tests[@]}"; do
  result=$(cut -f1 "$out/baseline_$index/verdict" 2>/dev/null || echo error)
  baseline_of[${tests[$index]}]=$result
  if [[ $result != pass ]]; then
    echo "baseline ${tests[$index]}: $result, $(cut -f2 "$out/baseline_$index/verdict" 2>/dev/null)"
  fi
done

killed=0
proved=0
survived=0
waived=0
known=0
not_run=0
for id in "${ids[@]}"; do
  result=$(cut -f1 "$out/$id/verdict" 2>/dev/null || echo error)
  detail=$(cut -f2- "$out/$id/verdict" 2>/dev/null || echo "no verdict written")
  case $result in
    fail) result=killed ;;
    pass) result=survived ;;
  esac
  if [[ $result == proved ]]; then
    proved=$((proved + 1))
  elif [[ ($result == killed || $result == survived) && ${baseline_of[${test_of[$id]}]} != pass ]]; then
    detail="baseline of ${test_of[$id]} did not pass"
    result="no baseline"
  fi
  case $result in
    proved) ;;
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ ${waiver_of[$id]} == known:* ]]; then
        result=known
        detail=${waiver_of[$id]}
        known=$((known + 1))
      elif [[ ${waiver_of[$id]} != - ]]; then
        result=waived
        detail=${waiver_of[$id]}
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || echo 0)
  printf '%-4s %-11s %-8s %-28s %-40s %4ss  %s\n' "$id" "$result" "${class_of[$id]}" \
    "${file_of[$id]#rtl/}:${line_of[$id]}" "${test_of[$id]}" "$seconds" "${detail:0:100}"
done

for id in "${unparsed[@]}"; do
  echo "$id  unparsed row or unknown id"
  not_run=$((not_run + 1))
done

echo "run time $((SECONDS - start_time)) s, seed $seed"
[[ $proved -gt 0 ]] && echo "$proved proved equivalent by their proof scripts"
[[ $waived -gt 0 ]] && echo "$waived survived and waived as equivalent"
[[ $known -gt 0 ]] && echo "$known survived as known and are not counted"
[[ $not_run -gt 0 ]] && echo "$not_run not run (line gone, no build, time-out, no baseline or error)"
echo "$((killed + proved)) passed, $survived failed"
[[ $survived -eq 0 && $not_run -eq 0 ]]
