# -----------------------------------------------------------------------------
# front_agc_block.ys : AGC block capture, matching and induction
# -----------------------------------------------------------------------------

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/front/tg_front_log2.sv gold/rtl/front/tg_front_agc.sv --top tg_front_agc
hierarchy -top tg_front_agc
proc
memory
flatten
rename tg_front_agc gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/front/tg_front_log2.sv gate/rtl/front/tg_front_agc.sv --top tg_front_agc
hierarchy -top tg_front_agc
proc
memory
flatten
rename tg_front_agc gate
design -stash gate

# every register matched by name, except those that hold a block sum
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist front_agc_block.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple

# The power output follows the unmatched block sum through seven registers,
# so the induction needs a depth of at least seven cycles.
equiv_induct -seq 8
equiv_status -assert
