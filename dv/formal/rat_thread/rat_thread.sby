[tasks]
prove
cover

[options]
vcd off
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/rat_thread/files.f --top sf_rat_thread_fv
prep -top sf_rat_thread_fv

[files]
rtl rtl
dv/formal dv/formal
