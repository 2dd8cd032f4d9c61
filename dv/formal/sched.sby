[tasks]
order
release
wait
cover

[options]
~cover: mode bmc
cover: mode cover
order: depth 16
release: depth 12
wait: depth 24
cover: depth 24

[engines]
~cover: btor btormc
cover: smtbmc yices

[script]
read_slang -D FORMAL nen_pkg.sv nen_arb_rr.sv nen_lane_sched.sv nen_lane_sched_props.sv nen_lane_sched_formal.sv
prep -top nen_lane_sched_formal
flatten
order: chformal -assert -remove */c:*a_release_kept* */c:*a_wait_bounded*
release: chformal -assert -remove */c:*a_offer_* */c:*a_no_* */c:*a_wait_* */c:*a_done_* */c:*a_grant_*
wait: chformal -assert -remove */c:*a_offer_* */c:*a_no_* */c:*a_release_* */c:*a_done_* */c:*a_grant_* */c:*a_wait_only_*

[files]
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/lane/nen_lane_sched.sv
dv/formal/nen_lane_sched_props.sv
dv/formal/nen_lane_sched_formal.sv
