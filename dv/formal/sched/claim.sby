[tasks]
safety
progress
safety3
progress3

[options]
mode prove

[engines]
# sby starts pdr with its anytime schedule (-l), which gives each property a
# time slice and starts a new pass when one runs out. How often that happens
# depends on the load of the machine, so the second -l turns the schedule off
# and the run takes the same steps on every machine.
abc pdr -l

[script]
safety:    read_slang --single-unit -D SAFETY tnx_sched_formal.vh tnx_sched_tone_cmp.v tnx_sched_claim.v tnx_sched_claim_formal.sv --top tnx_sched_claim_formal
progress:  read_slang --single-unit -D PROGRESS tnx_sched_formal.vh tnx_sched_tone_cmp.v tnx_sched_claim.v tnx_sched_claim_formal.sv --top tnx_sched_claim_formal
safety3:   read_slang --single-unit -D SAFETY -G SB_LAT=3 -G WAIT_LIMIT=9 tnx_sched_formal.vh tnx_sched_tone_cmp.v tnx_sched_claim.v tnx_sched_claim_formal.sv --top tnx_sched_claim_formal
progress3: read_slang --single-unit -D PROGRESS -G SB_LAT=3 -G WAIT_LIMIT=9 tnx_sched_formal.vh tnx_sched_tone_cmp.v tnx_sched_claim.v tnx_sched_claim_formal.sv --top tnx_sched_claim_formal
prep -top tnx_sched_claim_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_sched_tone_cmp.v
rtl/tnx_sched_claim.v
dv/formal/sched/tnx_sched_formal.vh
dv/formal/sched/tnx_sched_claim_formal.sv
