[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/iq_pick/files.f --top sf_iq_pick_fv
prep -top sf_iq_pick_fv

[files]
rtl rtl
dv/formal dv/formal
