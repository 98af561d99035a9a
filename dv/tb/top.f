+incdir+dv/tb
rtl/pkg/evn_pkg.sv
rtl/pkg/evn_reg_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/host/host.f
-f rtl/amap/amap.f
-f rtl/chan/sched.f
-f rtl/chan/cmdref.f
-f rtl/rob/rob.f
-f rtl/ecc/ecc.f
-f rtl/pool/pool.f
-f dv/formal/bind.f
rtl/top/evn_latency.sv
rtl/top/evn_channel.sv
rtl/top/evn_top.sv
-f dv/ddr/ddr.f
dv/model/evn_model_pkg.sv
dv/bfm/evn_bfm_pkg.sv
dv/bfm/evn_axi_host_mem.sv
dv/bfm/evn_axil_master.sv
dv/bfm/evn_axi_window_master.sv
dv/tb/tb_top.sv
