[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D FORMAL tnx_ctx_formal.vh tnx_ram_sp.v tnx_ctx_div.v tnx_ctx_engine.v tnx_ctx_queue_formal.sv --top tnx_ctx_queue_formal
prep -top tnx_ctx_queue_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ram_sp.v
rtl/tnx_ctx_div.v
rtl/tnx_ctx_engine.v
dv/formal/ctx/tnx_ctx_formal.vh
dv/formal/ctx/tnx_ctx_queue_formal.sv
