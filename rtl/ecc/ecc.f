rtl/ecc/evn_ecc_dec.sv
rtl/ecc/evn_ecc.sv
