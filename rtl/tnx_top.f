+incdir+rtl
rtl/tnx_fifo.v
rtl/tnx_ram_sp.v
-f rtl/tnx_ctx.f
-f rtl/tnx_sched.f
-f rtl/tnx_dds.f
-f rtl/tnx_demod.f
-f rtl/tnx_vec.f
-f rtl/tnx_db.f
-f rtl/tnx_dma.f
rtl/tnx_top.v
