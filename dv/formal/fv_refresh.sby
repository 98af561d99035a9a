# ============================================================================
# fv_refresh.sby : refresh deadline and forced-refresh bound proof
# ============================================================================

[tasks]
prove_all_bank
prove_per_bank
power_all_bank
power_per_bank
cover

[options]
timeout 300
prove_all_bank: mode prove
prove_all_bank: depth 34
prove_per_bank: mode prove
prove_per_bank: depth 34
power_all_bank: mode prove
power_all_bank: depth 34
power_per_bank: mode prove
power_per_bank: depth 33
cover: mode cover
cover: depth 48

[engines]
cover: smtbmc yices
prove_all_bank: smtbmc --basecase --syn yices
prove_all_bank: smtbmc --induction --syn bitwuzla
prove_per_bank: smtbmc --basecase --syn yices
prove_per_bank: smtbmc --induction --syn bitwuzla
power_all_bank: smtbmc --basecase --syn yices
power_all_bank: smtbmc --induction --syn bitwuzla
power_per_bank: smtbmc --basecase --syn yices
power_per_bank: smtbmc --induction --syn bitwuzla

[script]
prove_all_bank: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv --top fv_refresh -G MODES=1
prove_per_bank: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv --top fv_refresh -G MODES=6
power_all_bank: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv --top fv_refresh -G MODES=1 -G POWER=1
power_per_bank: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv --top fv_refresh -G MODES=6 -G POWER=1
cover: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv --top fv_refresh -G MODES=7 -G POWER=1
prep -top fv_refresh

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_refresh_ledger.sv
../../rtl/chan/evn_refresh_pick.sv
../../rtl/chan/evn_refresh_power.sv
../../rtl/chan/evn_refresh.sv
fv_refresh_sva.sv
fv_refresh.sv
