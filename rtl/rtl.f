rtl/pkg/evn_pkg.sv
rtl/pkg/evn_reg_pkg.sv
-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/amap/amap.f
-f rtl/chan/sched.f
-f rtl/chan/cmdref.f
-f rtl/rob/rob.f
-f rtl/ecc/ecc.f
-f rtl/pool/pool.f
rtl/top/evn_latency.sv
rtl/top/evn_channel.sv
rtl/top/evn_top.sv
