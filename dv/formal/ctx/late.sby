[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 70

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL tnx_ctx_formal.vh tnx_ctx_sweep.v tnx_ctx_late_formal.sv --top tnx_ctx_late_formal
prep -top tnx_ctx_late_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ctx_sweep.v
dv/formal/ctx/tnx_ctx_formal.vh
dv/formal/ctx/tnx_ctx_late_formal.sv
