rtl/cloop/tg_cloop_pkg.sv
rtl/cloop/tg_cloop_gain_rom.sv
rtl/cloop/tg_cloop_shift_rom.sv
rtl/cloop/tg_cloop_recip_rom.sv
rtl/cloop/tg_cloop_snr_rom.sv
rtl/cloop/tg_cloop_bank.sv
rtl/cloop/tg_cloop_pick.sv
rtl/cloop/tg_cloop_hist.sv
rtl/cloop/tg_cloop_snr.sv
rtl/cloop/tg_cloop_symind.sv
rtl/cloop/tg_cloop_sym.sv
rtl/cloop/tg_cloop_symerr.sv
rtl/cloop/tg_cloop_disc.sv
rtl/cloop/tg_cloop_filt.sv
rtl/cloop/tg_cloop.sv
