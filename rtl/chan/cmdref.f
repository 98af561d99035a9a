rtl/chan/evn_cmdarb_rank.sv
rtl/chan/evn_cmdarb_timers.sv
rtl/chan/evn_cmdarb_init.sv
rtl/chan/evn_cmdarb_rdcap.sv
rtl/chan/evn_cmdarb_check.sv
rtl/chan/evn_cmdarb.sv
rtl/chan/evn_refresh_ledger.sv
rtl/chan/evn_refresh_pick.sv
rtl/chan/evn_refresh_power.sv
rtl/chan/evn_refresh.sv
