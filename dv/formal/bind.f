// ============================================================================
// bind.f : formal checkers bound into the design
// ============================================================================
dv/formal/fv_rob_sva.sv
dv/formal/fv_refresh_sva.sv
dv/formal/fv_sched_sva.sv
dv/formal/fv_sched_timers_sva.sv
dv/formal/fv_sched_refresh_sva.sv
dv/formal/fv_sched_pick_sva.sv
dv/formal/fv_sched_queue_sva.sv
dv/formal/fv_sched_order_sva.sv
dv/formal/fv_sched_bank_sva.sv
dv/formal/fv_sched_hold_sva.sv
dv/formal/fv_sched_open_sva.sv
dv/formal/fv_sched_cause_sva.sv
dv/formal/fv_cmdarb_sva.sv
dv/formal/fv_bind_rob.sv
dv/formal/fv_bind_refresh.sv
dv/formal/fv_bind_sched.sv
dv/formal/fv_bind_sched_timers.sv
dv/formal/fv_bind_sched_refresh.sv
dv/formal/fv_bind_sched_pick.sv
dv/formal/fv_bind_sched_queue.sv
dv/formal/fv_bind_sched_bank.sv
dv/formal/fv_bind_sched_hold.sv
dv/formal/fv_bind_sched_open.sv
dv/formal/fv_bind_sched_cause.sv
dv/formal/fv_bind_cmdarb.sv
