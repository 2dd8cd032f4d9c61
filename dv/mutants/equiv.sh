#!/usr/bin/env bash
# Prove a mutant equivalent with eqy: dv/mutants/equiv.sh ID TOP FILELIST [SUBMODULE...]
# Submodules named after the file list are left as black boxes in both designs, which is sound because the mutant
# does not touch them and each is then a free function of its inputs in gold and gate alike.
set -euo pipefail

id=$1 top=$2 list=$3
shift 3
boxes=${*:-}
out=$(realpath -m "${BUILD:-build}/mutants/equiv_$id")
source dv/mutants/copies.sh
mutant_copies "$id" "$out" "$list"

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
