rtl/demod/tg_demod_pkg.sv
rtl/demod/tg_demod_recip.sv
rtl/demod/tg_demod_resid.sv
rtl/demod/tg_demod_subc.sv
rtl/demod/tg_demod_sync_dump.sv
rtl/demod/tg_demod_sync_loop.sv
rtl/demod/tg_demod_sync.sv
rtl/demod/tg_demod_qarm.sv
rtl/demod/tg_demod_soft.sv
rtl/demod/tg_demod_snr.sv
rtl/demod/tg_demod.sv
