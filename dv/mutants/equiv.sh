#!/usr/bin/env bash
# Prove a mutant equivalent with eqy: dv/mutants/equiv.sh ID TOP FILELIST [SUBMODULE...]
# Submodules named after the file list are left as black boxes in both designs, which is sound because the mutant
# does not touch them and each is then a free function of its inputs in gold and gate alike.
set -euo pipefail

id=$1 top=$2 list=$3
shift 3
boxes=${*:-}
out=$(realpath -m "${BUILD:-build}/mutants/equiv_$id")
here=$PWD
row=$(python3 dv/mutants/mutate.py rows doc/mutants.rst | awk -F'\t' -v id="$id" '$1 == id')
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

rm -rf "$out"
mkdir -p "$out/gate"
tar -cf - rtl | tar -xf - -C "$out/gate"
python3 dv/mutants/mutate.py apply "$out/gate" "$file" "$line" "$old" "$new"

absolute() { grep -v '^//' "$1" | sed "s|^rtl/|$2/rtl/|"; }
absolute "$list" "$here" >"$out/gold.f"
absolute "$list" "$out/gate" >"$out/gate.f"

cat >"$out/$id.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS -f $out/gold.f --top $top --keep-hierarchy
${boxes:+blackbox $boxes}
prep -top $top
memory_map -rom-only

[gate]
read_slang -D SYNTHESIS -f $out/gate.f --top $top --keep-hierarchy
${boxes:+blackbox $boxes}
prep -top $top
memory_map -rom-only

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
EQY

cd "$out"
timeout "${EQUIV_TIMEOUT:-2400}" eqy -j "${EQUIV_JOBS:-$(nproc)}" -f "$id.eqy" >eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
grep -q "Successfully proved designs equivalent" "$id/logfile.txt" || { tail -n 20 "$id/logfile.txt"; exit 1; }
echo "$id EQUIVALENT"
