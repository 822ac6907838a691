[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -f rtl/sf_main.f mutant/sf_replay_mutant.sv dv/formal/replay_m29/sf_replay_m29_fv.sv --top sf_replay_m29_fv
prep -top sf_replay_m29_fv

[files]
rtl rtl
dv/formal dv/formal
mutant mutant
