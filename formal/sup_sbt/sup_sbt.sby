# -----------------------------------------------------------------------------
# sup_sbt.sby : sideband test engine, no sample while busy
# -----------------------------------------------------------------------------
#
# Proof by k-induction of depth 20, with reset in the first cycle only. The
# channel stream carries the slot timing of tg_chan from a free start cycle,
# and the configuration, eligibility and sample values are free in every
# cycle. The pattern fit and the sine generator are replaced by modules with
# free outputs, so the fit may answer at any time or never.

[tasks]
prove

[options]
prove: mode prove
prove: depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top tb_sup_sbt tg_pkg.sv tg_sup_fit_pkg.sv tg_mul_model.sv tg_sincos_free.sv tg_sup_fit_free.sv tg_sup_pair.sv tg_sup_sbt.sv tb_sup_sbt.sv
prep -top tb_sup_sbt
async2sync
setundef -undriven -anyseq
chformal -remove -cover

[files]
../../rtl/common/tg_pkg.sv
../../rtl/common/tg_assert.svh
../../rtl/sup/tg_sup_fit_pkg.sv
../sup_exit/tg_mul_model.sv
tg_sincos_free.sv
tg_sup_fit_free.sv
../../rtl/sup/tg_sup_pair.sv
../../rtl/sup/tg_sup_sbt.sv
tb_sup_sbt.sv
