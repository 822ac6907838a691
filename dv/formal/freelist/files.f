rtl/chk/sf_freelist_prop_chk.sv
dv/formal/freelist/sf_freelist_fv.sv
