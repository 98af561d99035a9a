rtl/pool/evn_pool_pkg.sv
rtl/pool/evn_pool_queue.sv
rtl/pool/evn_pool_in.sv
rtl/pool/evn_pool_prep.sv
rtl/pool/evn_pool_acc_slice.sv
rtl/pool/evn_pool_acc.sv
rtl/pool/evn_pool_round.sv
rtl/pool/evn_pool_out.sv
rtl/pool/evn_pool.sv
