[tasks]
order: order_set
release: release_set
wait: wait_set
cover: cover_set
release_ci: release_set
wait_ci: wait_set
cover_ci: cover_set

[options]
order_set: mode prove
release_set: mode bmc
wait_set: mode bmc
cover_set: mode cover
order: depth 8
release: depth 12
wait: depth 24
cover: depth 24
release_ci: depth 10
wait_ci: depth 22
cover_ci: depth 13
order: timeout 600
release_ci: timeout 600
wait_ci: timeout 900
cover_ci: timeout 600

[engines]
order_set: smtbmc yices
release_set: btor btormc
wait_set: btor btormc
cover_set: smtbmc yices

[script]
read_slang -D FORMAL nen_pkg.sv nen_arb_rr.sv nen_lane_sched.sv nen_lane_sched_props.sv nen_lane_sched_inv.sv nen_lane_sched_formal.sv
prep -top nen_lane_sched_formal
flatten
order_set: chformal -assert -remove */c:*a_release_kept* */c:*a_wait_bounded*
order_set: chformal -assert -remove */c:*InvPublishedSteps* */c:*InvLevelSettled* */c:*InvWithinSpan* */c:*InvPassPublished* */c:*InvOfferPublished*
release_set: chformal -assert -remove */c:*a_offer_* */c:*a_no_* */c:*a_wait_* */c:*a_done_* */c:*a_grant_* */c:*Inv*
wait_set: chformal -assert -remove */c:*a_offer_* */c:*a_no_* */c:*a_release_* */c:*a_done_* */c:*a_grant_* */c:*a_wait_only_* */c:*Inv*
cover_set: chformal -assert -remove */c:*Inv*
cover_ci: chformal -cover -remove */c:*c_wait_at_bound*

[files]
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/lane/nen_lane_sched.sv
dv/formal/nen_lane_sched_props.sv
dv/formal/nen_lane_sched_inv.sv
dv/formal/nen_lane_sched_formal.sv
