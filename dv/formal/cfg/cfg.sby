[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/cfg/files.f --top sf_cfg_fv
prep -top sf_cfg_fv

[files]
rtl rtl
dv/formal dv/formal
