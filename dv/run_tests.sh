#!/usr/bin/env bash
set -uo pipefail

build=${BUILD:-build}/tests
seed=${SEED:-1}
limit=${TEST_TIMEOUT:-1800}
build_jobs=${BUILD_JOBS:-2}
top_build_jobs=${TOP_BUILD_JOBS:-$build_jobs}  # the shared top-level build, the longest of a run
verilator=${VERILATOR:-verilator}
# -O1 instead of the default -Os nearly halves the C++ compile of a top-level build and costs about
# a tenth in run time.
opt_fast=${OPT_FAST:--O1}
# Tests build with line, branch and cover-point coverage and write <name>.dat beside the log, so make
# coverage needs no builds of its own. COVERAGE=0 builds without.
coverage=${COVERAGE:-1}

# tb.f with every line "-f file" replaced by that file's lines
expand() {
  local line
  while IFS= read -r line || [[ -n $line ]]; do
    if [[ $line =~ ^[[:space:]]*-f[[:space:]]+([^[:space:]]+)[[:space:]]*$ && -f ${BASH_REMATCH[1]} ]]; then
      expand "${BASH_REMATCH[1]}"
    else
      printf '%s\n' "$line"
    fi
  done <"$1"
}

# Tests whose tb.f expands to the same arguments share one build, named after the first of them.
build_name() {
  local key other
  key=$(expand "dv/tb/$1/tb.f" | sha1sum)
  for other in dv/tb/*/tb.f; do
    other=${other#dv/tb/}
    other=${other%/tb.f}
    if [[ $(expand "dv/tb/$other/tb.f" | sha1sum) == "$key" ]]; then
      echo "$other"
      return
    fi
  done
  echo "$1"
}

# Tests on the shared top-level bench
top_tests() {
  local name
  for name in "$@"; do
    [[ -f dv/tb/$name/tb.f ]] && grep -q 'dv/tb/top_env/top.f' "dv/tb/$name/tb.f" && echo "$name"
  done
  return 0
}

# Verilator build of an argument file into a folder, binary V<name>
verilate() {
  local jobs=$1 name=$2 file=$3 dir=$4
  shift 4
  "$verilator" --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique -O2 \
    --timescale 1ns/1ps --build-jobs "$jobs" -MAKEFLAGS OPT_FAST="$opt_fast" -Mdir "$dir" -o "V$name" \
    "$@" -f "$file"
}

run_one() {
  local name=$1 dir=dv/tb/$1 log=$build/$1.log result=$build/$1.result
  local status start model jobs plusargs=() coverage_args=() data_args=()
  mkdir -p "$build"
  rm -f "$build/$name.dat"
  if [[ $coverage != 0 ]]; then
    coverage_args=(--coverage-line --coverage-user)
    data_args=(+verilator+coverage+file+"$build/$name.dat")
  fi
  start=$(date +%s)
  (
    if [[ -f $dir/tb.f ]]; then
      model=$(build_name "$name")
      jobs=$build_jobs
      [[ -n $(top_tests "$model") ]] && jobs=$top_build_jobs
      [[ -f $dir/plusargs ]] && read -r -d '' -a plusargs <"$dir/plusargs"
      echo "build $model ${plusargs[*]}"

      # The lock holds back the other tests of a shared build until it is made. They then
      # run Verilator again, which finds its output up to date and returns at once.
      {
        flock 9 && verilate "$jobs" "$model" "dv/tb/$model/tb.f" "$build/$model" "${coverage_args[@]}"
      } 9>"$build/$model.lock" || exit 10
      timeout "$limit" "$build/$model/V$model" +verilator+rand+reset+2 +verilator+seed+"$seed" \
        "${plusargs[@]}" "${data_args[@]}"
    elif [[ -f $dir/test.py ]]; then
      timeout "$limit" python3 "$dir/test.py"
    else
      echo "no tb.f or test.py in $dir"
      exit 10
    fi
  ) >"$log" 2>&1
  status=$?
  if ((status == 10)); then
    echo BUILD_ERROR >"$result"
  elif ((status == 124)); then
    echo TIMEOUT >"$result"
  elif ((status == 0)) && grep -qxE 'PASS[[:space:]]*' "$log"; then
    echo PASS >"$result"
  else
    echo FAIL >"$result"
  fi
  echo "$(cat "$result") $(($(date +%s) - start))" >"$result"
}

summary() {
  local passed=0 failed=0 known=0 name outcome seconds reason
  for name in "$@"; do
    read -r outcome seconds <"$build/$name.result" 2>/dev/null || outcome=MISSING
    reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' \
      dv/known_failures.txt 2>/dev/null)
    if [[ $outcome == PASS ]]; then
      passed=$((passed + 1))
      printf '%-8s %-32s %ss\n' PASS "$name" "$seconds"
      [[ -n $reason ]] && printf '%-8s %-32s %s\n' NOTE "$name" "listed as a known failure but passes"
    elif [[ -n $reason ]]; then
      known=$((known + 1))
      printf '%-8s %-32s %s (known issue: %s)\n' "$outcome" "$name" "$build/$name.log" "$reason"
    else
      failed=$((failed + 1))
      printf '%-8s %-32s %s\n' "$outcome" "$name" "$build/$name.log"
    fi
  done
  ((known > 0)) && echo "known issues still failing: $known (dv/known_failures.txt)"
  echo "$passed passed, $failed failed"
  ((failed == 0 && passed + known > 0))
}

usage() {
  echo "usage: $0 run NAME | summary NAME... | name NAME | top NAME... |" \
    "build NAME FILE DIR [VERILATOR ARG...]" >&2
  exit 2
}

case ${1:-} in
  run) run_one "$2" ;;
  summary) shift; summary "$@" ;;
  name) build_name "$2" ;;
  top) shift; top_tests "$@" ;;
  build) (($# >= 4)) || usage; shift; verilate "$build_jobs" "$@" ;;
  *) usage ;;
esac
