rtl/chk/sf_cfg_prop_chk.sv
dv/formal/cfg/sf_cfg_fv.sv
