rtl/common/tg_pkg.sv
rtl/common/tg_math_pkg.sv
rtl/common/tg_ram_sp.sv
rtl/common/tg_sync.sv
rtl/common/tg_rst_sync.sv
rtl/common/tg_mul.sv
rtl/common/tg_sincos_table.sv
rtl/common/tg_sincos.sv
rtl/common/tg_cordic.sv
