rtl/chk/sf_rob_prop_chk.sv
rtl/chk/sf_rob_thread_prop_chk.sv
dv/formal/rob_order/sf_rob_order_fv.sv
