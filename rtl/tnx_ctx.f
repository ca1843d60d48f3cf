rtl/tnx_ctx.v
