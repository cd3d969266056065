rtl/common/tg_pkg.sv
rtl/common/tg_ram_sp.sv
rtl/common/tg_sync.sv
rtl/common/tg_rst_sync.sv
