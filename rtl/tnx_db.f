rtl/tnx_db.v
