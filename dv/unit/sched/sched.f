// ============================================================================
// sched.f : scheduler unit testbench file list
// ============================================================================
rtl/pkg/evn_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/chan/sched.f
dv/unit/sched/tb_sched.sv
dv/formal/fv_sched_sva.sv
dv/formal/fv_bind_sched.sv
dv/formal/fv_sched_pick_sva.sv
dv/formal/fv_sched_queue_sva.sv
dv/formal/fv_sched_order_sva.sv
dv/formal/fv_sched_bank_sva.sv
dv/formal/fv_sched_hold_sva.sv
dv/formal/fv_sched_open_sva.sv
dv/formal/fv_sched_cause_sva.sv
dv/formal/fv_bind_sched_pick.sv
dv/formal/fv_bind_sched_queue.sv
dv/formal/fv_bind_sched_bank.sv
dv/formal/fv_bind_sched_hold.sv
dv/formal/fv_bind_sched_open.sv
dv/formal/fv_bind_sched_cause.sv
