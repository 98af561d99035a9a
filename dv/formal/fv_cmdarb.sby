# ============================================================================
# fv_cmdarb.sby : grant rules of the command arbiter
# ============================================================================

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_fifo.sv evn_cmdarb_rank.sv evn_cmdarb_timers.sv evn_cmdarb_init.sv evn_cmdarb_rdcap.sv evn_cmdarb.sv fv_cmdarb_sva.sv fv_cmdarb.sv --top fv_cmdarb --blackboxed-module evn_cmdarb_timers --blackboxed-module evn_cmdarb_init --blackboxed-module evn_cmdarb_rdcap
cutpoint -blackbox
prep -top fv_cmdarb

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/common/evn_fifo.sv
../../rtl/chan/evn_cmdarb_rank.sv
../../rtl/chan/evn_cmdarb_timers.sv
../../rtl/chan/evn_cmdarb_init.sv
../../rtl/chan/evn_cmdarb_rdcap.sv
../../rtl/chan/evn_cmdarb.sv
fv_cmdarb_sva.sv
fv_cmdarb.sv
