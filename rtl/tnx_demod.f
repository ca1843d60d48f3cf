rtl/tnx_demod.v
