# -----------------------------------------------------------------------------
# acq_queue.sby : look queue wait bound, unbounded proof
# -----------------------------------------------------------------------------

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/common/tg_pkg.sv rtl/acq/tg_acq_queue.sv formal/acq_queue/tg_acq_queue_formal.sv --top tg_acq_queue_formal
prep -top tg_acq_queue_formal

[files]
rtl/common/tg_pkg.sv ../../rtl/common/tg_pkg.sv
rtl/common/tg_assert.svh ../../rtl/common/tg_assert.svh
rtl/acq/tg_acq_queue.sv ../../rtl/acq/tg_acq_queue.sv
formal/acq_queue/tg_acq_queue_formal.sv tg_acq_queue_formal.sv
