rtl/tnx_dds.v
rtl/tnx_dds_ctrl.v
rtl/tnx_dds_phase.v
rtl/tnx_dds_ramp.v
rtl/tnx_dds_dither.v
rtl/tnx_dds_lane.v
rtl/tnx_ramp_rom.v
rtl/tnx_sincos.v
rtl/tnx_sincos_rom.v
