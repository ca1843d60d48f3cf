[tasks]
prove

[options]
prove: mode prove

[engines]
# sby starts pdr with its anytime schedule (-l), which gives each property a
# time slice and starts a new pass when one runs out. How often that happens
# depends on the load of the machine, so the second -l turns the schedule off
# and the run takes the same steps on every machine.
abc pdr -l

[script]
read_slang -D FORMAL tnx_demod_ctrl.v tnx_demod_states_formal.sv --top tnx_demod_states_formal
prep -top tnx_demod_states_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_demod_ctrl.v
dv/formal/demod/tnx_demod_states_formal.sv
