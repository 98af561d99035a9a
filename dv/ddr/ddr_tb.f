rtl/pkg/evn_pkg.sv
-f dv/ddr/ddr.f
dv/ddr/tb_ddr.sv
