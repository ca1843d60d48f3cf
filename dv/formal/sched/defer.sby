[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40

[engines]
# sby starts pdr with its anytime schedule (-l), which gives each property a
# time slice and starts a new pass when one runs out. How often that happens
# depends on the load of the machine, so the second -l turns the schedule off
# and the run takes the same steps on every machine.
prove: abc pdr -l
reach: smtbmc yices

[script]
read_slang --single-unit -D FORMAL tnx_sched_formal.vh tnx_sched_tone_cmp.v tnx_sched_info.v tnx_sched_claim.v tnx_sched_scan.v tnx_sched_select.v tnx_sched_slots.v tnx_sched.v tnx_sched_defer_formal.sv --top tnx_sched_defer_formal
prep -top tnx_sched_defer_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_sched_tone_cmp.v
rtl/tnx_sched_info.v
rtl/tnx_sched_claim.v
rtl/tnx_sched_scan.v
rtl/tnx_sched_select.v
rtl/tnx_sched_slots.v
rtl/tnx_sched.v
dv/formal/sched/tnx_sched_formal.vh
dv/formal/sched/tnx_sched_defer_formal.sv
