#!/usr/bin/env bash
set -uo pipefail

table=${MUTANT_TABLE:-doc/mutants.rst}
units=${MUTANT_UNITS:-}
out=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
export TEST_TIMEOUT=${MUTANT_TIMEOUT:-900} BUILD_JOBS=1 COVERAGE=0

rows=$(python3 dv/mutants/mutate.py rows "$table" |
  awk -F'\t' -v units=" $units " -v ids=" $* " \
    'index(units, " " $2 " ") && (ids == "  " || index(ids, " " $1 " "))')
if [[ -z $rows ]]; then
  echo "no mutant rows for the admitted units (${units:-none})"
  echo "0 killed, 0 survived"
  exit 0
fi

# The unmutated tree must pass every test that a row names. A pass recorded
# after the last source change is taken as it is.
stale=()
for test in $(cut -f7 <<<"$rows" | sort -u); do
  result=${BUILD:-build}/tests/$test.result
  if ! grep -qs '^PASS' "$result" || [[ -n $(find rtl dv Makefile -newer "$result" -type f | head -n 1) ]]; then
    stale+=("$test")
  fi
done
if ((${#stale[@]} > 0)); then
  make --no-print-directory test T="${stale[*]}" || { echo "a mutant test fails on the unmutated tree"; exit 1; }
fi

one() {
  local id=$1 file=$3 line=$4 old=$5 new=$6 test=$7 copy=$out/$1 outcome seconds
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if ! python3 dv/mutants/mutate.py apply "$copy" "$file" "$line" "$old" "$new" 2>"$copy.log"; then
    echo "$id GONE"
    return
  fi
  (cd "$copy" && BUILD=build dv/run_tests.sh run "$test")
  read -r outcome seconds <"$copy/build/tests/$test.result"
  cp "$copy/build/tests/$test.log" "$copy.log"
  rm -rf "$copy"
  case $outcome in
    PASS) echo "$id SURVIVED" ;;
    FAIL) echo "$id KILLED" ;;
    BUILD_ERROR) echo "$id NO_BUILD" ;;
    *) echo "$id $outcome" ;;
  esac
}
export -f one
export out

results=$(while IFS=$'\t' read -r -a row; do printf '%s\0' "${row[@]}"; done <<<"$rows" |
  xargs -0 -n 7 -P "$jobs" bash -c 'one "$@"' _)

# Text after the row id in a list file, empty when the id is not listed
lookup() { awk -v id="$1" '$1 == id { $1 = ""; sub(/^ +/, ""); print }' "$2"; }

killed=0 survived=0 waived=0 proved=0 unmet=0 status=0
while IFS=$'\t' read -r id unit file line old new test; do
  outcome=$(awk -v id="$id" '$1 == id { print $2 }' <<<"$results")
  case $outcome in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      known=$(lookup "$id" dv/mutants/known_survivors.txt)
      reason=$(lookup "$id" dv/mutants/waived.txt)
      method=$(lookup "$id" dv/mutants/proved.txt)
      if [[ -n $method ]]; then
        proved=$((proved + 1))
        outcome="SURVIVED (proved equivalent: $method)"
      elif [[ -n $known ]]; then
        unmet=$((unmet + 1))
        outcome="SURVIVED (known issue: $known)"
      elif [[ -n $reason ]]; then
        waived=$((waived + 1))
        outcome="SURVIVED (waived: $reason)"
      else
        survived=$((survived + 1))
        status=1
      fi
      ;;
    NO_BUILD | GONE) outcome="$outcome, not a kill, the row leaves the table" ;;
    *)
      outcome="$outcome, not a kill"
      status=1
      ;;
  esac
  printf '%-5s %-18s %s:%s %s\n' "$id" "$test" "$file" "$line" "$outcome"
done <<<"$rows"

if ((waived > 2)); then
  echo "more than two waived survivors"
  status=1
fi
((unmet > 0)) && echo "known surviving mutants, unmet: $unmet (dv/mutants/known_survivors.txt)"
echo "$killed killed, $survived survived, $waived waived, $proved proved equivalent, logs in $out/<id>.log"
exit $status
