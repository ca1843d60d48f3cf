[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 70

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL tnx_ctx_formal.vh tnx_ram_sp.v tnx_ctx_div.v tnx_ctx_engine.v tnx_ctx_prep_formal.sv --top tnx_ctx_prep_formal
prep -top tnx_ctx_prep_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ram_sp.v
rtl/tnx_ctx_div.v
rtl/tnx_ctx_engine.v
dv/formal/ctx/tnx_ctx_formal.vh
dv/formal/ctx/tnx_ctx_prep_formal.sv
