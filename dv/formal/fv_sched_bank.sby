# ============================================================================
# fv_sched_bank.sby : open rows and touched banks of the bank state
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
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_sched_bank.sv fv_sched_bank_sva.sv fv_sched_bank.sv --top fv_sched_bank
prep -top fv_sched_bank

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_sched_bank.sv
fv_sched_bank_sva.sv
fv_sched_bank.sv
