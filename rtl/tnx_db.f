rtl/tnx_db_atan_rom.v
rtl/tnx_db_log2_rom.v
rtl/tnx_db_cordic.v
rtl/tnx_db_log.v
rtl/tnx_db_ratio.v
rtl/tnx_db_limit.v
rtl/tnx_db.v
