[tasks]
prove
cover

[options]
vcd off
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/ckpt_thread/files.f --top sf_ckpt_thread_fv
prep -top sf_ckpt_thread_fv

[files]
rtl rtl
dv/formal dv/formal
