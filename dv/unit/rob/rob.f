rtl/pkg/evn_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/rob/rob.f
dv/unit/rob/tb_rob.sv
dv/formal/fv_rob_sva.sv
dv/formal/fv_bind_rob.sv
