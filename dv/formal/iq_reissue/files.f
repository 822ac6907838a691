rtl/chk/sf_iq_reissue_prop_chk.sv
dv/formal/iq_reissue/sf_iq_reissue_fv.sv
