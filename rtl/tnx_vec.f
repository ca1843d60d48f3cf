rtl/tnx_vec.v
