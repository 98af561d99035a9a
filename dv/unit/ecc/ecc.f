rtl/pkg/evn_pkg.sv
-f rtl/ecc/ecc.f
dv/unit/ecc/tb_ecc.sv
