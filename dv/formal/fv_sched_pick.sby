# ============================================================================
# fv_sched_pick.sby : offers of the second pick stage
# ============================================================================

[tasks]
prove

[options]
timeout 300
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_sched_pick.sv fv_sched_pick_sva.sv fv_sched_pick.sv --top fv_sched_pick
prep -top fv_sched_pick

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_sched_pick.sv
fv_sched_pick_sva.sv
fv_sched_pick.sv
