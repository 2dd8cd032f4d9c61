#!/usr/bin/env bash
set -euo pipefail

count=30
seed=nenana
table=doc/mutants.rst
while getopts n:s:t: option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) table=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
(($# > 0)) || { echo "usage: $0 [-n COUNT] [-s SEED] [-t TABLE] UNIT..." >&2; exit 2; }

mutate=dv/mutants/mutate.py
random_source() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null; }

# Test of each file, from the longest matching path prefix
test_of() {
  awk -v file="$1" 'index(file, $1) == 1 && length($1) > best { best = length($1); test = $2 }
    END { print test }' dv/mutants/tests.txt
}

# Lines already in the table are not drawn again
taken=$(python3 $mutate rows "$table" | awk -F'\t' '{ print $3 "\t" $5 }')
last=$(python3 $mutate rows "$table" | awk -F'\t' '{ sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }')

candidates=$(python3 $mutate candidates "$@" | while IFS=$'\t' read -r kind file line; do
  text=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  grep -qxF "$file"$'\t'"$text" <<<"$taken" || printf '%s\t%s\t%s\n' "$kind" "$file" "$line"
done)

draw() {
  grep "^$1"$'\t' <<<"$candidates" | shuf -n "$2" --random-source=<(random_source "$seed-$1-$last") || true
}

id=$last
{ draw control $((count / 2)); draw datapath $((count - count / 2)); } | sort -t$'\t' -k2,2 -k3,3n |
  while IFS=$'\t' read -r kind file line; do
    operator=$(python3 $mutate operators "$file" "$line" |
      shuf -n 1 --random-source=<(random_source "$seed-$file-$line"))
    old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
    new=$(python3 $mutate mutate "$file" "$line" "$operator")
    unit=${file#rtl/}
    id=$((id + 1))
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${unit%%/*}" "$file" "$line" "$old" "$new" "$(test_of "$file")"
  done | python3 $mutate append "$table"

echo "$table: $(python3 $mutate rows "$table" | wc -l) rows"
