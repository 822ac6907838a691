rtl/chk/sf_rat_thread_prop_chk.sv
dv/formal/rat_thread/sf_rat_thread_fv.sv
