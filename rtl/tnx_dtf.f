+incdir+rtl
rtl/tnx_fifo.v
rtl/tnx_ram_sp.v
rtl/tnx_ctx_div.v
rtl/tnx_sincos_rom.v
rtl/tnx_sincos.v
rtl/tnx_db_atan_rom.v
rtl/tnx_db_log2_rom.v
rtl/tnx_db_cordic.v
rtl/tnx_db_log.v
rtl/tnx_dtf_window_rom.v
rtl/tnx_dtf_exp_rom.v
rtl/tnx_dtf_window.v
rtl/tnx_dtf_window_log_rom.v
rtl/tnx_dtf_window_log.v
rtl/tnx_dtf_kernel.v
rtl/tnx_dtf_prep.v
rtl/tnx_dtf_post.v
rtl/tnx_dtf_regs_queue.v
rtl/tnx_dtf_regs.v
rtl/tnx_dtf_fetch.v
rtl/tnx_dtf_wr.v
rtl/tnx_dtf_buffer.v
rtl/tnx_dtf_twiddle_rom.v
rtl/tnx_dtf_twiddle.v
rtl/tnx_dtf_cmul.v
rtl/tnx_dtf_twiddle_mul.v
rtl/tnx_dtf_product_mul.v
rtl/tnx_dtf_bfly.v
rtl/tnx_dtf_seq.v
rtl/tnx_dtf_fft.v
rtl/tnx_dtf.v
