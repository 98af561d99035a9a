rtl/chan/evn_sched_age.sv
rtl/chan/evn_sched_oldest.sv
rtl/chan/evn_sched_order.sv
rtl/chan/evn_sched_bank.sv
rtl/chan/evn_sched_rdq.sv
rtl/chan/evn_sched_wrq.sv
rtl/chan/evn_sched_pick.sv
rtl/chan/evn_sched.sv
