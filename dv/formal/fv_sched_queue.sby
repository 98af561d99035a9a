# ============================================================================
# fv_sched_queue.sby : queue entries, order and first-stage candidates
# ============================================================================

[tasks]
read
write

[options]
timeout 300
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_rdq.sv evn_sched_wrq.sv fv_sched_queue_sva.sv fv_sched_queue.sv --top fv_sched_queue
write: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ram_1r1w.sv evn_sched_age.sv evn_sched_oldest.sv evn_sched_order.sv evn_sched_rdq.sv evn_sched_wrq.sv fv_sched_queue_sva.sv fv_sched_queue.sv --top fv_sched_queue -G WRITE=1
prep -top fv_sched_queue

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/common/evn_ram_1r1w.sv
../../rtl/chan/evn_sched_age.sv
../../rtl/chan/evn_sched_oldest.sv
../../rtl/chan/evn_sched_order.sv
../../rtl/chan/evn_sched_rdq.sv
../../rtl/chan/evn_sched_wrq.sv
fv_sched_queue_sva.sv
fv_sched_queue.sv
