[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL tnx_sched_slots.v tnx_sched_slots_formal.sv --top tnx_sched_slots_formal
prep -top tnx_sched_slots_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_sched_slots.v
dv/formal/sched/tnx_sched_slots_formal.sv
