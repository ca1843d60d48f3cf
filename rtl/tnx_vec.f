rtl/tnx_vec_bfp.v
rtl/tnx_vec_norm.v
rtl/tnx_vec_grid.v
rtl/tnx_vec_cal.v
rtl/tnx_vec_interp.v
rtl/tnx_vec_cmac.v
rtl/tnx_vec_correct.v
rtl/tnx_vec.v
