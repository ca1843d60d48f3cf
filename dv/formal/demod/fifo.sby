[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL tnx_fifo.v tnx_demod_fifo_formal.sv --top tnx_demod_fifo_formal
prep -top tnx_demod_fifo_formal
memory_map
opt -fast

[files]
rtl/tnx_fifo.v
dv/formal/demod/tnx_demod_fifo_formal.sv
