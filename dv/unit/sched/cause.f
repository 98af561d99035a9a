// ============================================================================
// cause.f : causes-per-phase testbench file list
// ============================================================================
rtl/pkg/evn_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/chan/sched.f
dv/formal/fv_sched_open_sva.sv
dv/formal/fv_sched_queue_sva.sv
dv/formal/fv_sched_cause_sva.sv
dv/formal/fv_sched_ready.sv
dv/formal/fv_sched_env.sv
dv/formal/fv_sched_cause.sv
dv/unit/sched/tb_sched_cause.sv
