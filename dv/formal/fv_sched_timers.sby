# ============================================================================
# fv_sched_timers.sby : ready-bit bounds of the command timers
# ============================================================================

[tasks]
prove
no_refresh

[options]
timeout 300
mode prove
depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_cmdarb_rank.sv evn_cmdarb_timers.sv fv_sched_timers_sva.sv fv_sched_timers.sv --top fv_sched_timers
no_refresh: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_cmdarb_rank.sv evn_cmdarb_timers.sv fv_sched_timers_sva.sv fv_sched_timers.sv --top fv_sched_timers -G REFRESH=0
prep -top fv_sched_timers

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/chan/evn_cmdarb_rank.sv
../../rtl/chan/evn_cmdarb_timers.sv
fv_sched_timers_sva.sv
fv_sched_timers.sv
