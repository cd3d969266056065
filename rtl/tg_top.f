+incdir+rtl/common
-f rtl/common/common.f
-f rtl/front/front.f
-f rtl/chan/chan.f
-f rtl/acq/acq.f
-f rtl/cloop/cloop.f
-f rtl/sup/sup.f
-f rtl/demod/demod.f
-f rtl/rng/rng.f
-f rtl/meas/meas.f
-f rtl/core/core.f
-f rtl/csr/csr.f
-f rtl/out/out.f
rtl/top/tg_top.sv
