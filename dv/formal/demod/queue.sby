[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL tnx_demod_queue.v tnx_demod_queue_formal.sv --top tnx_demod_queue_formal
prep -top tnx_demod_queue_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_demod_queue.v
dv/formal/demod/tnx_demod_queue_formal.sv
