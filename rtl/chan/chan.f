rtl/chan/tg_chan_coef_pkg.sv
rtl/chan/tg_chan_mul2.sv
rtl/chan/tg_chan_nco.sv
rtl/chan/tg_chan_lane.sv
rtl/chan/tg_chan_comb.sv
rtl/chan/tg_chan_dec2_mac.sv
rtl/chan/tg_chan_dec2.sv
rtl/chan/tg_chan_dec2_ram.sv
rtl/chan/tg_chan_power.sv
rtl/chan/tg_chan_loop.sv
rtl/chan/tg_chan_branch.sv
rtl/chan/tg_chan.sv
