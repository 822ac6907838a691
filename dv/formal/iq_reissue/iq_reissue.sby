[tasks]
bmc
cover

[options]
vcd off
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/iq_reissue/files.f --top sf_iq_reissue_fv
prep -top sf_iq_reissue_fv

[files]
rtl rtl
dv/formal dv/formal
