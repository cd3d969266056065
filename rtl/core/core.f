rtl/core/tg_core.sv
