rtl/acq/tg_acq_pkg.sv
rtl/acq/tg_acq_twiddle.sv
rtl/acq/tg_acq_bessel.sv
rtl/acq/tg_acq_queue.sv
rtl/acq/tg_acq_bfly.sv
rtl/acq/tg_acq_fft.sv
rtl/acq/tg_acq_engine.sv
rtl/acq/tg_acq_keep.sv
rtl/acq/tg_acq_pm.sv
rtl/acq/tg_acq_lines.sv
rtl/acq/tg_acq_erase.sv
rtl/acq/tg_acq_fraction.sv
rtl/acq/tg_acq_cands.sv
rtl/acq/tg_acq_probe.sv
rtl/acq/tg_acq_template.sv
rtl/acq/tg_acq_returns.sv
rtl/acq/tg_acq_carrier.sv
rtl/acq/tg_acq_search.sv
rtl/acq/tg_acq_seqmul.sv
rtl/acq/tg_acq_seqdiv.sv
rtl/acq/tg_acq_window.sv
rtl/acq/tg_acq_fit.sv
rtl/acq/tg_acq_setup.sv
rtl/acq/tg_acq.sv
