#!/usr/bin/env bash
set -uo pipefail

rows=dv/cdc/planted.txt
out=${BUILD:-build}/cdc/planted
root=$PWD
[[ -s $rows ]] || { echo "cdc planted: $rows missing or empty"; exit 1; }

trim() {
  local text=${1#"${1%%[![:space:]]*}"}
  printf '%s' "${text%"${text##*[![:space:]]}"}"
}

status=0
number=0
# Each row is file | text | replacement | expected finding, with \n for a line break. Every copy
# must fail the check of nen_fe with its expected finding.
while IFS= read -r row || [[ -n $row ]]; do
  number=$((number + 1))
  IFS='|' read -r file old new expected extra <<<"$row"
  file=$(trim "$file")
  old=$(printf '%b' "$(trim "$old")")
  new=$(printf '%b' "$(trim "$new")")
  expected=$(trim "$expected")
  if [[ -z $file || -z $old || -z $new || -z $expected || -n ${extra:-} ]]; then
    echo "cdc planted $number: unparsed line: $row"
    status=1
    continue
  fi

  # COPY AND PLANT
  dir=$out/$number
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -cf - rtl | tar -xf - -C "$dir"
  if [[ ! -f $dir/$file ]]; then
    echo "cdc planted $number: no file $file"
    status=1
    continue
  fi
  content=$(<"$dir/$file")
  rest=${content#*"$old"}
  if [[ $rest == "$content" || $rest == *"$old"* ]]; then
    echo "cdc planted $number: text not found exactly once in $file"
    status=1
    continue
  fi
  printf '%s\n' "${content/"$old"/"$new"}" >"$dir/$file"

  # CHECK
  (cd "$dir" && yosys -q -l cdc.log -p "tcl $root/dv/cdc/clock_domains.tcl rtl/nen_fe.f nen_fe") >"$dir/report" 2>&1
  result=$?
  if [[ $result -ne 0 ]] && grep -q "cdc nen_fe: FAIL" "$dir/report" &&
    grep -qF "cdc nen_fe finding: $expected" "$dir/report"; then
    echo "cdc planted $number: caught ($(grep -c '^cdc nen_fe finding:' "$dir/report") findings) in $file"
  else
    echo "cdc planted $number: NOT caught in $file, expected '$expected'"
    tail -n 5 "$dir/report"
    status=1
  fi
done <"$rows"

[[ $number -gt 0 ]] || status=1
exit $status
