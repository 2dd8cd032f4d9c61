#!/usr/bin/env bash
# Prove a mutant equivalent on a miter in SymbiYosys:
#   dv/mutants/miter.sh ID TOP FILELIST DEPTH HIDE [VIEW] [-- SUBMODULE...]
# Every register of both copies becomes an output except those matched by HIDE, which also drops output ports,
# so the proof shows that a hidden register reaches no other register or output. Wires seen_* of the bound
# instance u_seen in VIEW are compared as well. Submodules after -- are black boxes shared by both copies (their
# inputs are compared and their outputs are one free input), which is sound because both copies feed them alike.
set -euo pipefail

id=$1 top=$2 list=$3 depth=$4 hide=$5
shift 5
view= boxes=
if (($# > 0)) && [[ $1 != -- ]]; then
  view=$(realpath "$1")
  shift
fi
if (($# > 0)) && [[ $1 == -- ]]; then
  shift
  boxes=$*
fi
out=$(realpath -m "${BUILD:-build}/mutants/miter_$id")
source dv/mutants/copies.sh
mutant_copies "$id" "$out" "$list"

# Reset in the first step
cat >"$out/bind.sv" <<SV
module mutant_reset (
    input logic clk_i,
    input logic rst_ni
);
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);
endmodule

bind $top mutant_reset u_mutant_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
SV
[[ -z $view ]] || { echo; cat "$view"; } >>"$out/bind.sv"

hidden=
for name in $hide; do hidden+=" $top/w:$name %a %d"; done

# Registers without a reset start at zero in both copies. async2sync comes after expose, so an exposed register
# shows its reset value while the reset is asserted.
prepare() {
  cat <<YS
read_slang -D SYNTHESIS -f $1.f bind.sv --top $top --keep-hierarchy
${boxes:+blackbox $boxes}
hierarchy -top $top
proc
flatten
memory_map
opt_clean
${hide:+delete -port $(for name in $hide; do printf '%s/w:%s ' "$top" "$name"; done)}
expose -dff $top/w:*$hidden
${view:+expose $top/w:*u_seen.seen_*}
${boxes:+expose -evert $(for box in $boxes; do printf '%s/t:%s ' "$top" "$box"; done)}
setundef -zero -init
async2sync
rename $top $1
design -stash $1
YS
}

cat >"$out/$id.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
smtbmc bitwuzla

[script]
$(prepare gold)
$(prepare gate)
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -make_assert -flatten gold gate miter
hierarchy -top miter

[files]
$out/gold.f
$out/gate.f
$out/bind.sv
SBY

cd "$out"
timeout "${EQUIV_TIMEOUT:-1200}" sby -f "$id.sby" >sby.log 2>&1 || { tail -n 20 sby.log; exit 1; }
grep -q "DONE (PASS" sby.log || { tail -n 20 sby.log; exit 1; }
echo "$id EQUIVALENT (k-induction, depth $depth)"
