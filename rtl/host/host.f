rtl/host/evn_host_pkg.sv
rtl/host/evn_fetch_stream.sv
rtl/host/evn_fetch_gen.sv
rtl/host/evn_fetch_bags.sv
rtl/host/evn_fetch.sv
rtl/host/evn_ring.sv
rtl/host/evn_frontend.sv
rtl/host/evn_outwr.sv
rtl/host/evn_stats.sv
rtl/host/evn_host.sv
