# Sourced by equiv.sh and miter.sh: a mutated copy of rtl/ in $out/gate, and the file list of
# each design with absolute paths in $out/gold.f and $out/gate.f.
mutant_copies() {
  local id=$1 out=$2 list=$3 row file line old new
  row=$(python3 dv/mutants/mutate.py rows doc/mutants.rst | awk -F'\t' -v id="$id" '$1 == id')
  IFS=$'\t' read -r _ _ file line old new _ <<<"$row"
  [[ -n $file ]] || { echo "$id: no such row"; return 1; }

  rm -rf "$out"
  mkdir -p "$out/gate"
  tar -cf - rtl | tar -xf - -C "$out/gate"
  python3 dv/mutants/mutate.py apply "$out/gate" "$file" "$line" "$old" "$new"

  grep -v '^//' "$list" | sed "s|^rtl/|$PWD/rtl/|" >"$out/gold.f"
  grep -v '^//' "$list" | sed "s|^rtl/|$out/gate/rtl/|" >"$out/gate.f"
}
