rtl/demod/tg_demod_pkg.sv
rtl/demod/tg_demod_resid.sv
rtl/demod/tg_demod.sv
