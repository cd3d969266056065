rtl/sup/tg_sup_fit_pkg.sv
rtl/sup/tg_sup_bessel_rom.sv
rtl/sup/tg_sup_pair.sv
rtl/sup/tg_sup_fit_mul.sv
rtl/sup/tg_sup_fit_step.sv
rtl/sup/tg_sup_fit_norm.sv
rtl/sup/tg_sup_fit_div.sv
rtl/sup/tg_sup_fit_setup.sv
rtl/sup/tg_sup_fit.sv
rtl/sup/tg_sup_sbt.sv
rtl/sup/tg_sup_band.sv
rtl/sup/tg_sup_ext.sv
rtl/sup/tg_sup_chan_cfg.sv
rtl/sup/tg_sup_chan_slip.sv
rtl/sup/tg_sup_chan.sv
rtl/sup/tg_sup.sv
