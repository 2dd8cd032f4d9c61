#!/usr/bin/env bash
set -uo pipefail

exclusions=dv/coverage_exclude.txt
known=dv/known_failures.txt
target=90

# Every Verilator testbench, unit and top level, that builds RTL beyond the packages. The test.py
# benches build their own models without coverage.
tests() {
  local list
  for list in dv/tb/*/tb.f; do
    [[ -n $(files "$list" | grep '^rtl/.*\.sv$' | grep -v '_pkg\.sv$') ]] && basename "$(dirname "$list")"
  done
}

# The files of a build list: the list, every file named on its lines, the lists under -f and the
# files of every +incdir folder
files() {
  local line word
  echo "$1"
  while IFS= read -r line || [[ -n $line ]]; do
    read -r -a word <<<"${line%%//*}"
    ((${#word[@]} > 0)) || continue
    if [[ ${word[0]} == -f && -f ${word[1]:-} ]]; then
      files "${word[1]}"
    elif [[ ${word[0]} == +incdir+* ]]; then
      find "${word[0]#+incdir+}" -maxdepth 1 -type f
    elif [[ ${word[0]} != [-+]* && -f ${word[0]} ]]; then
      echo "${word[0]}"
    fi
  done <"$1"
}

known_failure() {
  awk -v n="$1" '$1 == n { found = 1 } END { exit !found }' "$known" 2>/dev/null
}

# Tests of the last make test without a result, passed without data, or older than a file of
# their build or their plusargs. A current failure is not run again.
stale() {
  local dir=$1 name outcome sources
  shift
  for name in "$@"; do
    outcome=
    read -r outcome _ 2>/dev/null <"$dir/$name.result"
    if [[ -z $outcome || ($outcome == PASS && ! -s $dir/$name.dat) ]]; then
      echo "$name"
      continue
    fi
    sources=$(files "dv/tb/$name/tb.f" | sort -u)
    [[ -f dv/tb/$name/plusargs ]] && sources+=$'\n'dv/tb/$name/plusargs
    sources+=$'\n'$(sed -n 's|/[^/]*\.c$||p' <<<"$sources" | sort -u | xargs -r -I{} find {} -maxdepth 1 -name '*.h')
    if [[ -n $(find $sources -maxdepth 0 -newer "$dir/$name.result" -print -quit) ]]; then
      echo "$name"
    fi
  done
}

report() {
  local dir=$1 out=$2 status=0 name outcome data=()
  shift 2
  rm -rf "$out"
  mkdir -p "$out"
  for name in "$@"; do
    outcome=
    read -r outcome _ 2>/dev/null <"$dir/$name.result"
    if [[ -s $dir/$name.dat ]]; then
      data+=("$dir/$name.dat")
    elif [[ -n $outcome && $outcome != PASS ]] && known_failure "$name"; then
      echo "coverage: no data from $name, a known failure"
    else
      echo "coverage: no data from $name"
      status=1
    fi
  done
  ((${#data[@]} > 0)) && verilator_coverage --write "$out/all.dat" "${data[@]}" || return 1
  echo "coverage: data of ${#data[@]} of $# tests merged"

  # Points of rtl/ that no exclusion names, merged over instances
  awk -v exclusions="$exclusions" '
    function exclude(path, from, to, checked) {
      count++
      file[count] = path
      first[count] = from
      last[count] = to
      check[count] = checked
    }
    BEGIN {
      while ((getline entry < exclusions) > 0) {
        if (entry ~ /^[[:space:]]*(#|$)/) continue
        split(entry, field, " ")
        if (field[2] !~ /^(all|assertions|[0-9]+(-[0-9]+)?|\/.+\/)$/ || entry !~ /^[^ ]+ [^ ]+ +[^ ]/) {
          print "coverage: exclusion without a range and reason: " entry > "/dev/stderr"
          bad = 1
          exit
        }
        if (system("test -e " field[1])) {
          print "coverage: exclusion of a missing file: " entry > "/dev/stderr"
          bad = 1
          exit
        }
        split(field[2], range, "-")
        if (field[2] == "all") exclude(field[1], 0, 1e9, 0)
        else if (field[2] ~ /^[0-9]/) exclude(field[1], range[1], 2 in range ? range[2] : range[1], 1)
        else {
          # sections from an ASSERTIONS banner to its `endif, or lines matching /regex/
          pattern = substr(field[2], 2, length(field[2]) - 2)
          lister = "find " field[1] " -name \"*.sv\" | sort"
          while ((lister | getline path) > 0) {
            line = banner = 0
            while ((getline text < path) > 0) {
              line++
              if (field[2] != "assertions") {
                if (text ~ pattern) exclude(path, line, line, 0)
              } else if (text ~ /\/\/ ASSERTIONS/) banner = line
              else if (banner && text ~ /^`endif/) {
                exclude(path, banner, line, 0)
                banner = 0
              }
            }
            close(path)
          }
          close(lister)
        }
      }
    }
    !/^C / { print; next }
    {
      n = split($0, part, "\001")
      for (i = 2; i <= n; i++) {
        split(part[i], pair, "\002")
        key[pair[1]] = pair[2]
      }
      if (key["f"] !~ /^rtl\//) next
      for (i = 1; i <= count; i++) {
        if (key["f"] == file[i] && key["l"] >= first[i] && key["l"] <= last[i]) {
          used[i] = 1
          next
        }
      }
      sub(/\001h\002[^\047]*/, "")
      match($0, /\001page\002[^\001]*/)
      page = substr($0, RSTART, RLENGTH)
      sub(/__.*/, "", page)
      print substr($0, 1, RSTART - 1) page substr($0, RSTART + RLENGTH)
    }
    END {
      for (i = 1; i <= count && !bad; i++) {
        if (check[i] && !used[i]) {
          print "coverage: exclusion " file[i] " " first[i] "-" last[i] " names no point" > "/dev/stderr"
          bad = 1
        }
      }
      exit bad
    }' "$out/all.dat" >"$out/points.dat" || status=1
  verilator_coverage --write "$out/rtl.dat" "$out/points.dat" || return 1

  # Per-file table, worst first
  awk '
    /^C / {
      n = split($0, part, "\001")
      for (i = 2; i <= n; i++) {
        split(part[i], pair, "\002")
        key[pair[1]] = pair[2]
      }
      if (key["t"] != "line" && key["t"] != "branch") next
      files[key["f"]] = 1
      total[key["f"], key["t"]]++
      hit[key["f"], key["t"]] += $NF > 0
    }
    function percent(f, t) {
      return total[f, t] ? sprintf("%5.1f%% %5d/%-5d", 100 * hit[f, t] / total[f, t], hit[f, t], total[f, t]) \
        : sprintf("%18s", "-")
    }
    END {
      for (f in files) {
        covered = hit[f, "line"] + hit[f, "branch"]
        points = total[f, "line"] + total[f, "branch"]
        printf "%7.3f %-40s %s  %s\n", 100 * covered / points, f, percent(f, "line"), percent(f, "branch")
      }
    }' "$out/rtl.dat" | sort -n | cut -c9- >"$out/files.txt"
  printf '%-40s %-18s  %s\n' "File" "Lines" "Branches"
  cat "$out/files.txt"

  # Every RTL file is measured or excluded
  for name in $(find rtl -name '*.sv' | sort); do
    grep -qF "f"$'\002'"$name"$'\001' "$out/all.dat" || awk -v f="$name" '$1 == f && $2 == "all" { found = 1 }
      END { exit !found }' "$exclusions" || { echo "coverage: no points and no exclusion for $name"; status=1; }
  done

  # Totals from verilator_coverage
  verilator_coverage --annotate "$out/annotate" --annotate-min 1 --annotate-points "$out/rtl.dat" >/dev/null || status=1
  verilator_coverage --report summary "$out/rtl.dat" >"$out/summary.txt" || return 1
  awk -v target="$target" '
    $1 == "line" || $1 == "branch" {
      found[$1] = 1
      points = $0
      sub(/.*\( */, "", points)
      sub(/\).*/, "", points)
      gsub(/ /, "", points)
      split(points, count, "/")
      printf "rtl/ %s coverage %s %s points (target %d%%)\n", $1, $3, points, target
      if (count[2] == 0 || count[1] < target / 100 * count[2]) low = 1
    }
    END { exit !(found["line"] && found["branch"]) || low }' "$out/summary.txt" || status=1
  echo "annotated sources in $out/annotate"

  # Cover points of rtl/ and dv/cover/, hits summed over instances, with the tests that hit each
  for name in "${data[@]}"; do
    awk -v test="$(basename "$name" .dat)" '
      /^C / {
        n = split($0, part, "\001")
        for (i = 2; i <= n; i++) {
          split(part[i], pair, "\002")
          key[pair[1]] = pair[2]
        }
        if (key["t"] == "user" && key["f"] ~ /^(rtl|dv\/cover)\//) hits[key["o"] " " key["f"] ":" key["l"]] += $NF
      }
      END { for (point in hits) print point, test, hits[point] }' "$name"
  done >"$out/cover_tests.txt"
  if [[ ! -s $out/cover_tests.txt ]]; then
    echo "coverage: no cover points in the data"
    return 1
  fi
  # every labelled cover statement of rtl/ and dv/cover/ must be in the data
  grep -rhoE --include='*.sv' '^[[:space:]]*Cover[A-Za-z0-9_]*[[:space:]]*:' rtl dv/cover | tr -d ' :' | sort -u |
    while read -r name; do
      awk -v n="$name" '$1 == n { found = 1 } END { exit !found }' "$out/cover_tests.txt" ||
        echo "$name - - 0" >>"$out/cover_tests.txt"
    done
  printf '\n%-28s %-36s %9s  %s\n' "Cover point" "Where" "Hits" "Tests that hit it"
  awk -v known="$known" '
    BEGIN {
      while ((getline entry < known) > 0) {
        split(entry, field, " ")
        reason[field[1]] = substr(entry, length(field[1]) + 2)
      }
    }
    {
      point = $1 " " $2
      total[point] += $4
      if ($4 > 0) tests[point] = tests[point] (tests[point] == "" ? "" : ", ") $3 " " $4
    }
    END {
      for (point in total) {
        split(point, field, " ")
        line = sprintf("%-28s %-36s %9d  %s", field[1], field[2] == "-" ? "not in the data" : field[2],
          total[point], tests[point])
        if (total[point] == 0 && field[1] in reason) line = line "never hit, known issue: " reason[field[1]]
        else if (total[point] == 0) line = line "NEVER HIT"
        print line
      }
    }' "$out/cover_tests.txt" | LC_ALL=C sort -b -k2,2 -k1,1 >"$out/cover.txt"
  cat "$out/cover.txt"
  if grep -q "NEVER HIT$" "$out/cover.txt"; then
    echo "coverage: cover points never hit and not listed in $known"
    status=1
  fi
  return $status
}

case ${1:-} in
  tests) tests ;;
  stale) shift; stale "$@" ;;
  report) shift; report "$@" ;;
  *) echo "usage: $0 tests | stale DATA_DIR TEST... | report DATA_DIR REPORT_DIR TEST..." >&2; exit 2 ;;
esac
