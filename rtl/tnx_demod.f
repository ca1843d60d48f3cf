rtl/tnx_window_rom.v
rtl/tnx_demod_queue.v
rtl/tnx_demod_ctrl.v
rtl/tnx_demod_lane.v
rtl/tnx_demod_acc.v
rtl/tnx_demod_chan.v
rtl/tnx_demod.v
