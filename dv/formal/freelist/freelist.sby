[tasks]
heads
counts
free
occ
cover
heads_pdr
free_pdr
counts_pdr

[options]
heads: mode bmc
heads: depth 8
counts: mode prove
free: mode bmc
free: depth 8
occ: mode prove
cover: mode cover
cover: depth 10
heads_pdr: mode prove
free_pdr: mode prove
counts_pdr: mode prove

[engines]
heads: smtbmc boolector
counts: abc pdr
free: smtbmc boolector
occ: abc pdr
cover: smtbmc boolector
heads_pdr: abc pdr
free_pdr: abc pdr
counts_pdr: abc pdr

[script]
heads: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=1
heads_pdr: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=1
counts: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=2 -G ASSUME_HEADS=1
counts_pdr: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=2
free: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=4
free_pdr: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=4
occ: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=8
cover: read_slang -D FORMAL -f rtl/sf_formal.f -f dv/formal/freelist/files.f --top sf_freelist_fv -G CHECKS=0
prep -top sf_freelist_fv

[files]
rtl rtl
dv/formal dv/formal
