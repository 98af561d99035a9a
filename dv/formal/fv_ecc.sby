# ============================================================================
# fv_ecc.sby : single and double errors of the ECC decoder
# ============================================================================

[tasks]
prove

[options]
timeout 300
prove: mode prove
prove: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv evn_ecc_dec.sv fv_ecc.sv --top fv_ecc
prep -top fv_ecc

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/ecc/evn_ecc_dec.sv
fv_ecc.sv
