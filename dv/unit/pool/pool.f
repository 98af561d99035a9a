rtl/pkg/evn_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/pool/pool.f
dv/model/evn_model_pkg.sv
dv/unit/pool/tb_pool.sv
