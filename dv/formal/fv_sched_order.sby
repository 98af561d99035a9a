# ============================================================================
# fv_sched_order.sby : queue age order and oldest entry per bank
# ============================================================================

[tasks]
prove

[options]
timeout 300
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv fv_sched_order_sva.sv fv_sched_order.sv --top fv_sched_order
prep -top fv_sched_order

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_sched_age.sv
../../rtl/chan/evn_sched_oldest.sv
../../rtl/chan/evn_sched_order.sv
fv_sched_order_sva.sv
fv_sched_order.sv
