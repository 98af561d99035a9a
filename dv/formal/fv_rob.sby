# ============================================================================
# fv_rob.sby : reorder-buffer release order and loss proof
# ============================================================================

[tasks]
bmc
cover
reuse
reuse_bmc
prove

[options]
timeout 300
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12
reuse: mode cover
reuse: depth 24
reuse_bmc: mode bmc
reuse_bmc: depth 22
prove: mode prove
prove: depth 1

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
reuse: smtbmc yices
reuse_bmc: smtbmc yices
prove: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv evn_ram_1r1w.sv evn_fifo.sv evn_rob_queue.sv evn_rob.sv fv_rob_sva.sv fv_rob.sv --top fv_rob
cover: read_slang -D SYNTHESIS -D FORMAL evn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv evn_ram_1r1w.sv evn_fifo.sv evn_rob_queue.sv evn_rob.sv fv_rob_sva.sv fv_rob.sv --top fv_rob
reuse: read_slang -D SYNTHESIS -D FORMAL -D FV_TRACK -D FV_REUSE evn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv evn_ram_1r1w.sv evn_fifo.sv evn_rob_queue.sv evn_rob.sv fv_rob.sv --top fv_rob
reuse_bmc: read_slang -D SYNTHESIS -D FORMAL -D FV_TRACK -D FV_REUSE -D FV_INVARIANTS evn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv evn_ram_1r1w.sv evn_fifo.sv evn_rob_queue.sv evn_rob.sv fv_rob.sv --top fv_rob
prove: read_slang -D SYNTHESIS -D FORMAL -D FV_TRACK -D FV_INVARIANTS evn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv evn_ram_1r1w.sv evn_fifo.sv evn_rob_queue.sv evn_rob.sv fv_rob.sv --top fv_rob
prep -top fv_rob
flatten
bmc: memory_map fv_rob/u_rob.g_part* fv_rob/u_rob.u_out* fv_rob/u_check.data_mem_r
cover: memory_map fv_rob/u_rob.g_part* fv_rob/u_rob.u_out* fv_rob/u_check.data_mem_r
reuse: memory_map
reuse_bmc: memory_map
prove: memory_map
opt -fast
opt_clean

[files]
../../rtl/pkg/evn_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/common/evn_ram_1r1w.sv
../../rtl/common/evn_fifo.sv
../../rtl/rob/evn_rob_queue.sv
../../rtl/rob/evn_rob.sv
fv_rob_sva.sv
fv_rob.sv
