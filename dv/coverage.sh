#!/usr/bin/env bash
set -uo pipefail

exclusions=dv/coverage_exclude.txt
target=90

# Unit tests are the Verilator testbenches whose build does not reach rtl/nen_top.f.
reaches_top() {
  local list
  for list in $(awk '$1 == "-f" { print $2 }' "$1"); do
    [[ $list == rtl/nen_top.f ]] && return 0
    reaches_top "$list" && return 0
  done
  return 1
}

tests() {
  local list
  for list in dv/tb/*/tb.f; do
    reaches_top "$list" || basename "$(dirname "$list")"
  done
}

report() {
  local dir=$1 out=$1/report status=0 name data=()
  shift
  rm -rf "$out"
  mkdir -p "$out"
  for name in "$@"; do
    if [[ -s $dir/tests/$name.dat ]]; then
      data+=("$dir/tests/$name.dat")
    else
      echo "coverage: no data from $name"
      status=1
    fi
  done
  ((${#data[@]} > 0)) && verilator_coverage --write "$out/all.dat" "${data[@]}" || return 1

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
    }' "$out/all.dat" >"$out/points.dat" || return 1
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
  return $status
}

case ${1:-} in
  tests) tests ;;
  report) shift; report "$@" ;;
  *) echo "usage: $0 tests | report DIR TEST..." >&2; exit 2 ;;
esac
