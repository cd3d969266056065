rtl/csr/tg_csr_pkg.sv
rtl/csr/tg_csr_chan.sv
rtl/csr/tg_csr_status.sv
rtl/csr/tg_csr_irq.sv
rtl/csr/tg_csr.sv
