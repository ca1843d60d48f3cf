[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL tnx_demod_ctrl.v tnx_demod_states_formal.sv --top tnx_demod_states_formal
prep -top tnx_demod_states_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_demod_ctrl.v
dv/formal/demod/tnx_demod_states_formal.sv
