# ============================================================================
# fv_sched.sby : scheduler age-cap progress proof
# ============================================================================

[tasks]
bmc
cover

[options]
timeout 1200
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_sva.sv fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/common/evn_ram_1r1w.sv
../../rtl/chan/evn_sched_age.sv
../../rtl/chan/evn_sched_oldest.sv
../../rtl/chan/evn_sched_bank.sv
../../rtl/chan/evn_sched_rdq.sv
../../rtl/chan/evn_sched_wrq.sv
../../rtl/chan/evn_sched_pick.sv
../../rtl/chan/evn_sched.sv
fv_sched_sva.sv
fv_sched.sv
