#!/usr/bin/env bash
set -uo pipefail

build=${BUILD:-build}/tests
seed=${SEED:-1}
limit=${TEST_TIMEOUT:-1800}
build_jobs=${BUILD_JOBS:-2}
verilator=${VERILATOR:-verilator}
coverage=${COVERAGE:-}

run_one() {
  local name=$1 dir=dv/tb/$1 log=$build/$1.log result=$build/$1.result
  local status start
  mkdir -p "$build"
  start=$(date +%s)
  (
    if [[ -f $dir/tb.f ]]; then
      "$verilator" --binary --timing --assert -Wall -Wno-fatal \
        --x-initial unique --x-assign unique -O2 --timescale 1ns/1ps \
        --build-jobs "$build_jobs" -Mdir "$build/$name" -o "V$name" ${coverage:+--coverage-line} \
        -f "$dir/tb.f" || exit 10
      timeout "$limit" "$build/$name/V$name" +verilator+rand+reset+2 +verilator+seed+"$seed" \
        ${coverage:+"+verilator+coverage+file+$build/$name.dat"}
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

case ${1:-} in
  run) run_one "$2" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: $0 run NAME | summary NAME..." >&2; exit 2 ;;
esac
