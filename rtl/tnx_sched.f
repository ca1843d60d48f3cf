+incdir+rtl
rtl/tnx_sched_tone_cmp.v
rtl/tnx_sched_info.v
rtl/tnx_sched_claim.v
rtl/tnx_sched_scan.v
rtl/tnx_sched_select.v
rtl/tnx_sched_slots.v
rtl/tnx_sched.v
