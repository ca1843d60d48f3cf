rtl/tnx_ctx_axil.v
rtl/tnx_ctx_check.v
rtl/tnx_ctx_regs.v
rtl/tnx_ctx_regmap.v
rtl/tnx_ctx_div.v
rtl/tnx_ctx_engine.v
rtl/tnx_ctx_sweep.v
rtl/tnx_ctx_list.v
rtl/tnx_ctx_counters.v
rtl/tnx_ctx.v
