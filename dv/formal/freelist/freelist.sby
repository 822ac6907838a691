[tasks]
heads
counts
free
occ
cover

[options]
heads: mode bmc
counts: mode bmc
free: mode bmc
occ: mode bmc
cover: mode cover
heads: depth 8
counts: depth 8
free: depth 8
occ: depth 12
cover: depth 10

[engines]
smtbmc boolector

[script]
heads: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=1
counts: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=2
free: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=4
occ: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=8
cover: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=0
prep -top sf_freelist_fv

[files]
rtl rtl
dv/formal dv/formal
