rtl/front/tg_front_hb.sv
rtl/front/tg_front_log2.sv
rtl/front/tg_front_agc.sv
rtl/front/tg_front_clip.sv
rtl/front/tg_front.sv
