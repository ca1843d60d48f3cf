[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 100

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D FORMAL tnx_ctx_div.v tnx_dtf_regs_queue.v tnx_dtf_regs.v tnx_dtf_queue_formal.sv --top tnx_dtf_queue_formal
prep -top tnx_dtf_queue_formal
memory_map
opt -fast

[files]
rtl/tnx_dtf_defs.vh
rtl/tnx_ctx_div.v
rtl/tnx_dtf_regs_queue.v
rtl/tnx_dtf_regs.v
dv/dtf/formal/tnx_dtf_queue_formal.sv
