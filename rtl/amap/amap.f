rtl/amap/evn_addr_map.sv
rtl/amap/evn_amap_lane.sv
rtl/amap/evn_load.sv
rtl/amap/evn_amap.sv
