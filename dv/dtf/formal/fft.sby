[tasks]
roles
progress
reach

[options]
roles: mode prove
roles: depth 20
progress: mode prove
progress: depth 20
reach: mode cover
reach: depth 80

[engines]
smtbmc yices

[script]
roles: read_slang -D FORMAL -D HELPERS tnx_fifo.v tnx_ram_sp.v tnx_dtf_twiddle_rom.v tnx_dtf_buffer.v tnx_dtf_twiddle.v tnx_dtf_cmul.v tnx_dtf_twiddle_mul.v tnx_dtf_product_mul.v tnx_dtf_bfly.v tnx_dtf_seq.v tnx_dtf_fft.v tnx_dtf_fft_formal.sv --top tnx_dtf_fft_formal
progress: read_slang -D FORMAL -D HELPERS -D PROGRESS tnx_fifo.v tnx_ram_sp.v tnx_dtf_twiddle_rom.v tnx_dtf_buffer.v tnx_dtf_twiddle.v tnx_dtf_cmul.v tnx_dtf_twiddle_mul.v tnx_dtf_product_mul.v tnx_dtf_bfly.v tnx_dtf_seq.v tnx_dtf_fft.v tnx_dtf_fft_formal.sv --top tnx_dtf_fft_formal
reach: read_slang -D FORMAL -D SMALL tnx_fifo.v tnx_ram_sp.v tnx_dtf_twiddle_rom.v tnx_dtf_buffer.v tnx_dtf_twiddle.v tnx_dtf_cmul.v tnx_dtf_twiddle_mul.v tnx_dtf_product_mul.v tnx_dtf_bfly.v tnx_dtf_seq.v tnx_dtf_fft.v tnx_dtf_fft_formal.sv --top tnx_dtf_fft_formal
prep -top tnx_dtf_fft_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_dtf_defs.vh
rtl/tnx_fifo.v
rtl/tnx_ram_sp.v
rtl/tnx_dtf_twiddle_rom.v
rtl/tnx_dtf_buffer.v
rtl/tnx_dtf_twiddle.v
rtl/tnx_dtf_cmul.v
rtl/tnx_dtf_twiddle_mul.v
rtl/tnx_dtf_product_mul.v
rtl/tnx_dtf_bfly.v
rtl/tnx_dtf_seq.v
rtl/tnx_dtf_fft.v
dv/dtf/formal/tnx_dtf_fft_formal.sv
