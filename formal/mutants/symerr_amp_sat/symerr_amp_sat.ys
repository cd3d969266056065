# -----------------------------------------------------------------------------
# symerr_amp_sat.ys : amplitude saturation at 0xFFFF, register matching
# -----------------------------------------------------------------------------

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/cloop/tg_cloop_pkg.sv gold/rtl/cloop/tg_cloop_pick.sv gold/rtl/cloop/tg_cloop_symerr.sv --top tg_cloop_symerr
hierarchy -top tg_cloop_symerr
proc
memory
flatten
rename tg_cloop_symerr gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/cloop/tg_cloop_pkg.sv gate/rtl/cloop/tg_cloop_pick.sv gate/rtl/cloop/tg_cloop_symerr.sv --top tg_cloop_symerr
hierarchy -top tg_cloop_symerr
proc
memory
flatten
rename tg_cloop_symerr gate
design -stash gate

# every register matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple
equiv_status -assert
