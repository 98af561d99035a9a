rtl/common/evn_csel_add.sv
rtl/common/evn_fifo.sv
rtl/common/evn_skid.sv
rtl/common/evn_rr_arb.sv
rtl/common/evn_ram_1p.sv
rtl/common/evn_ram_1r1w.sv
rtl/common/evn_fifo_2lane.sv
