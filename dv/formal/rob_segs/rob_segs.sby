[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/sf_formal.f dv/formal/rob_segs/sf_rob_segs_fv.sv --top sf_rob_segs_fv
prep -top sf_rob_segs_fv

[files]
rtl rtl
dv/formal dv/formal
