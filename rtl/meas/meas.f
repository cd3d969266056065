rtl/meas/tg_meas_pps.sv
rtl/meas/tg_meas_sched.sv
rtl/meas/tg_meas_rec.sv
rtl/meas/tg_meas_dds.sv
rtl/meas/tg_meas.sv
