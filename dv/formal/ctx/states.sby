[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL tnx_ram_sp.v tnx_ctx_div.v tnx_ctx_engine.v tnx_ctx_check.v tnx_ctx_regs.v tnx_ctx_regmap.v tnx_ctx_states_formal.sv --top tnx_ctx_states_formal
prep -top tnx_ctx_states_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ram_sp.v
rtl/tnx_ctx_div.v
rtl/tnx_ctx_engine.v
rtl/tnx_ctx_check.v
rtl/tnx_ctx_regs.v
rtl/tnx_ctx_regs.vh
rtl/tnx_ctx_regmap.v
dv/formal/ctx/tnx_ctx_states_formal.sv
