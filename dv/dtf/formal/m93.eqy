# ============================================================================
# m93.eqy
# Equivalence of mutant m93 in tnx_dtf_prep
# ============================================================================
# Run by run.sh inside the mutant copy, where gold/ holds the original file.
# The kernel generator, both windows, sine generator, 2^f table, entry store
# and sample queue are the same in both designs and are read as black boxes.

[gold]
read_verilog -sv -I rtl gold/rtl/tnx_dtf_prep.v
read_verilog -sv -lib -I rtl rtl/tnx_dtf_kernel.v rtl/tnx_dtf_window.v rtl/tnx_dtf_window_log.v rtl/tnx_sincos.v rtl/tnx_dtf_exp_rom.v rtl/tnx_fifo.v rtl/tnx_ram_sp.v
prep -top tnx_dtf_prep

[gate]
read_verilog -sv -I rtl rtl/tnx_dtf_prep.v
read_verilog -sv -lib -I rtl rtl/tnx_dtf_kernel.v rtl/tnx_dtf_window.v rtl/tnx_dtf_window_log.v rtl/tnx_sincos.v rtl/tnx_dtf_exp_rom.v rtl/tnx_fifo.v rtl/tnx_ram_sp.v
prep -top tnx_dtf_prep

[strategy sat]
use sat
depth 5
