# ============================================================================
# fv_sched.sby : scheduler age-cap progress proof
# ============================================================================

[tasks]
prove_read
prove_write
prove_hold
prove_offer
prove_grants
bmc_low bmc_high: bmc
cover

[options]
timeout 300
prove_read: mode prove
prove_read: depth 10
prove_write: mode prove
prove_write: depth 10
prove_hold: mode prove
prove_hold: depth 6
prove_offer: mode prove
prove_offer: depth 6
prove_grants: mode prove
prove_grants: depth 6
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 24

[engines]
~bmc: smtbmc yices
bmc: abc bmc3

[script]
prove_read: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=9
prove_write: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=10
prove_hold: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=4
prove_offer: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=16
prove_grants: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=32
bmc_low: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=8 -G CAP_MIN=0 -G CAP_MAX=1
bmc_high: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=8 -G CAP_MIN=2 -G CAP_MAX=4
cover: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched_ready.sv fv_sched.sv --top fv_sched -G CHECKS=0
prep -top fv_sched

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/common/evn_ram_1r1w.sv
../../rtl/chan/evn_sched_age.sv
../../rtl/chan/evn_sched_oldest.sv
../../rtl/chan/evn_sched_order.sv
../../rtl/chan/evn_sched_bank.sv
../../rtl/chan/evn_sched_rdq.sv
../../rtl/chan/evn_sched_wrq.sv
../../rtl/chan/evn_sched_pick.sv
../../rtl/chan/evn_sched.sv
fv_sched_sva.sv
fv_sched_ready.sv
fv_sched.sv
