dv/ddr/evn_ddr_pkg.sv
dv/ddr/evn_ddr_model.sv
