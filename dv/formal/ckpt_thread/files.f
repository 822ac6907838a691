rtl/chk/sf_ckpt_thread_prop_chk.sv
dv/formal/ckpt_thread/sf_ckpt_thread_fv.sv
