[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. bft_sched_dieq.v gate.v miter.sv --top miter
prep -top miter

[files]
bft_defs.vh
bft_sched_defs.vh
bft_sched_dieq.v
gate.v
miter.sv
