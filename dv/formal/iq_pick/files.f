rtl/chk/sf_iq_age_prop_chk.sv
rtl/chk/sf_iq_pick_prop_chk.sv
dv/formal/iq_pick/sf_iq_pick_fv.sv
