rtl/out/tg_out_pkg.sv
rtl/out/tg_out_meas.sv
rtl/out/tg_out_sym.sv
rtl/out/tg_out_event.sv
rtl/out/tg_out_arb.sv
rtl/out/tg_out_fifo.sv
rtl/out/tg_out.sv
