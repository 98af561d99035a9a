// ============================================================================
// tb_top_gates.f : top testbench around the synthesized netlist
// ============================================================================
// The netlist and the cell models are added by the make target
+incdir+dv/tb
+define+EVN_GATES
rtl/pkg/evn_pkg.sv
rtl/pkg/evn_reg_pkg.sv
-f rtl/macros/macros.f
-f dv/ddr/ddr.f
dv/model/evn_model_pkg.sv
dv/bfm/evn_bfm_pkg.sv
dv/bfm/evn_axi_host_mem.sv
dv/bfm/evn_axil_master.sv
dv/bfm/evn_axi_window_master.sv
dv/tb/tb_top.sv
