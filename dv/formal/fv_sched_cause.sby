# ============================================================================
# fv_sched_cause.sby : causes in one phase of the oldest request
# ============================================================================

[tasks]
bmc
prove

[options]
bmc: timeout 300
prove: timeout 300
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 8
prove: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_open_sva.sv fv_sched_queue_sva.sv fv_sched_cause_sva.sv fv_sched_ready.sv fv_sched_env.sv fv_sched_cause.sv --top fv_sched_cause
prep -top fv_sched_cause
# The bounded run checks cause alone. The invariants serve the induction,
# whose base case checks them, and at every bounded step they took most of
# the solver time.
bmc: flatten
bmc: chformal -assert -remove fv_sched_cause/* fv_sched_cause/u_cause.ap_cause %d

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
fv_sched_open_sva.sv
fv_sched_queue_sva.sv
fv_sched_cause_sva.sv
fv_sched_ready.sv
fv_sched_env.sv
fv_sched_cause.sv
