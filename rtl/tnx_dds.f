rtl/tnx_dds.v
