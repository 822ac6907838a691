[tasks]
bmc
cover

[options]
vcd off
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/rob_order/files.f --top sf_rob_order_fv
prep -top sf_rob_order_fv

[files]
rtl rtl
dv/formal dv/formal
