# ============================================================================
# fv_sched_refresh.sby : refresh holds on the scheduler
# ============================================================================

[tasks]
forced
fair
fair_power

[options]
timeout 300
mode prove
forced: depth 34
fair: depth 34
fair_power: depth 12

[engines]
smtbmc yices
forced: smtbmc bitwuzla
fair: smtbmc bitwuzla

[script]
forced: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv fv_sched_refresh_sva.sv fv_sched_refresh.sv --top fv_sched_refresh -G MODES=2 -G CHECKS=3
fair: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv fv_sched_refresh_sva.sv fv_sched_refresh.sv --top fv_sched_refresh -G MODES=7 -G FAIR=1 -G CHECKS=3
fair_power: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_refresh_ledger.sv evn_refresh_pick.sv evn_refresh_power.sv evn_refresh.sv fv_refresh_sva.sv fv_refresh.sv fv_sched_refresh_sva.sv fv_sched_refresh.sv --top fv_sched_refresh -G MODES=3 -G POWER=1 -G FAIR=1 -G CHECKS=12
hierarchy -top fv_sched_refresh
chformal -assert2assume fv_sched_refresh/u_env.*
prep -top fv_sched_refresh

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_refresh_ledger.sv
../../rtl/chan/evn_refresh_pick.sv
../../rtl/chan/evn_refresh_power.sv
../../rtl/chan/evn_refresh.sv
fv_refresh_sva.sv
fv_refresh.sv
fv_sched_refresh_sva.sv
fv_sched_refresh.sv
