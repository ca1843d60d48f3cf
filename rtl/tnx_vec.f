rtl/tnx_vec_bfp.v
rtl/tnx_vec.v
