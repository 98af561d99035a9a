rtl/rob/evn_rob_queue.sv
rtl/rob/evn_rob.sv
