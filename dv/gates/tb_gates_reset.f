// ============================================================================
// tb_gates_reset.f : reset check around the synthesized netlist
// ============================================================================
// The netlist and the cell models are added by the make target
+define+EVN_GATES
rtl/pkg/evn_pkg.sv
-f rtl/macros/macros.f
dv/gates/tb_gates_reset.sv
