[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL tnx_ramp_rom.v tnx_dds_ramp.v tnx_dds_dither.v tnx_dds_lane.v tnx_dds_lane_formal.sv --top tnx_dds_lane_formal
prep -top tnx_dds_lane_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ramp_rom.v
rtl/tnx_dds_ramp.v
rtl/tnx_dds_dither.v
rtl/tnx_dds_lane.v
dv/formal/dds/tnx_dds_lane_formal.sv
