# ============================================================================
# fv_sched_cause.sby : causes in one phase of the oldest request
# ============================================================================

[tasks]
bmc free
prove free
hold led
hold_reach led

[options]
bmc: timeout 300
prove: timeout 300
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 8
prove: vcd off
hold: mode bmc
hold: depth 46
hold: timeout 1800
hold_reach: mode cover
hold_reach: depth 40
hold_reach: timeout 1800
hold_reach: vcd off

[engines]
smtbmc bitwuzla

[script]
free: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_open_sva.sv fv_sched_queue_sva.sv fv_sched_cause_sva.sv fv_sched_ready.sv fv_sched_env.sv fv_sched_cause.sv --top fv_sched_cause
led: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_bank.sv evn_sched_rdq.sv evn_sched_wrq.sv evn_sched_pick.sv evn_sched.sv fv_sched_open_sva.sv fv_sched_queue_sva.sv fv_sched_cause_sva.sv fv_sched_ready.sv fv_sched_env.sv fv_sched_cause.sv fv_sched_cause_hold.sv --top fv_sched_cause_hold
free: prep -top fv_sched_cause
led: prep -top fv_sched_cause_hold
# The bounded run checks cause alone. The invariants serve the induction,
# whose base case checks them, and at every bounded step they took most of
# the solver time.
bmc: flatten
bmc: chformal -assert -remove fv_sched_cause/* fv_sched_cause/u_cause.ap_cause %d
hold: flatten
hold: chformal -assert -remove fv_sched_cause_hold/* fv_sched_cause_hold/u_harness.u_cause.ap_cause %d
# The reach run shows that the fixed prefix spends the drain hold
hold_reach: flatten
hold_reach: chformal -assert -remove fv_sched_cause_hold/*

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
fv_sched_cause_hold.sv
