[tasks]
prove        lists
retire       reads
prove_small  lists
retire_small reads

[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
prove: read_slang -D FORMAL -f rtl/sf_formal.f mutant/sf_rob_segs_mutant.sv dv/formal/rob_m47/sf_rob_m47_fv.sv --top sf_rob_m47_fv
prove_small: read_slang -D FORMAL -f rtl/sf_small.f mutant/sf_rob_segs_mutant.sv dv/formal/rob_m47/sf_rob_m47_fv.sv --top sf_rob_m47_fv
lists: prep -top sf_rob_m47_fv
retire: read_slang -D FORMAL -f rtl/sf_formal.f dv/formal/rob_m47/sf_rob_m47_retire_fv.sv --top sf_rob_m47_retire_fv
retire_small: read_slang -D FORMAL -f rtl/sf_small.f dv/formal/rob_m47/sf_rob_m47_retire_fv.sv --top sf_rob_m47_retire_fv
reads: prep -top sf_rob_m47_retire_fv

[files]
rtl rtl
dv/formal dv/formal
mutant mutant
