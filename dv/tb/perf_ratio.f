dv/tb/tb_perf_ratio.sv
