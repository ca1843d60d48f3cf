rtl/tnx_sched.v
