rtl/rng/tg_rng_select.sv
rtl/rng/tg_rng_div.sv
rtl/rng/tg_rng_cordic.sv
rtl/rng/tg_rng_corr.sv
rtl/rng/tg_rng_polar.sv
rtl/rng/tg_rng_aid.sv
rtl/rng/tg_rng_ref.sv
rtl/rng/tg_rng_chain.sv
rtl/rng/tg_rng.sv
