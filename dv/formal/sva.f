// ============================================================================
// sva.f : design files with the bound formal checkers
// ============================================================================
-f rtl/macros/macros.f
-f rtl/rtl.f
dv/formal/fv_rob_sva.sv
dv/formal/fv_refresh_sva.sv
dv/formal/fv_sched_sva.sv
dv/formal/fv_bind.sv
