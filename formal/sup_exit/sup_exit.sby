# k-induction of the TRACK exit bound of one channel supervisor

[tasks]
prove

[options]
prove: mode prove
prove: depth 4
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top tb_sup_exit tg_pkg.sv tg_mul_model.sv tg_sup_ext.sv tg_sup_chan_cfg.sv tg_sup_chan_slip.sv tg_sup_chan.sv tb_sup_exit.sv
prep -top tb_sup_exit
async2sync
chformal -remove -cover
# assertions that rely on the acquisition and event-queue handshakes are
# checked in simulation; this proof keeps the exit bound and its supporting
# properties
chformal -remove -assert tb_sup_exit/c:*a_no_load_in_look tb_sup_exit/c:*a_event_overrun tb_sup_exit/c:*a_pending_search

[files]
../../rtl/common/tg_pkg.sv
../../rtl/common/tg_assert.svh
tg_mul_model.sv
../../rtl/sup/tg_sup_ext.sv
../../rtl/sup/tg_sup_chan_cfg.sv
../../rtl/sup/tg_sup_chan_slip.sv
../../rtl/sup/tg_sup_chan.sv
tb_sup_exit.sv
