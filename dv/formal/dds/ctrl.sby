[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL tnx_dds_ctrl.v tnx_dds_ctrl_formal.sv --top tnx_dds_ctrl_formal
prep -top tnx_dds_ctrl_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_dds_ctrl.v
dv/formal/dds/tnx_dds_ctrl_formal.sv
