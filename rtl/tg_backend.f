+incdir+rtl/common
-f rtl/common/common.f
-f rtl/chan/branch.f
-f rtl/acq/acq.f
-f rtl/cloop/cloop.f
-f rtl/sup/sup.f
-f rtl/demod/demod.f
-f rtl/rng/rng.f
-f rtl/meas/meas.f
-f rtl/core/core.f
