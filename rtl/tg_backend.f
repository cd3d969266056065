+incdir+rtl/common
-f rtl/common/common.f
-f rtl/chan/branch.f
-f rtl/acq/acq.f
-f rtl/cloop/cloop.f
-f rtl/sup/sup.f
rtl/front/tg_front_log2.sv
-f rtl/demod/demod.f
-f rtl/rng/rng.f
-f rtl/meas/meas.f
-f rtl/core/core.f
