# -----------------------------------------------------------------------------
# chan_power_bound.ys : power-law saturation bound, register matching
# -----------------------------------------------------------------------------

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/chan/tg_chan_mul2.sv gold/rtl/chan/tg_chan_power.sv --top tg_chan_power -G TagW=3
hierarchy -top tg_chan_power
proc
memory
flatten
rename tg_chan_power gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/chan/tg_chan_mul2.sv gate/rtl/chan/tg_chan_power.sv --top tg_chan_power -G TagW=3
hierarchy -top tg_chan_power
proc
memory
flatten
rename tg_chan_power gate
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
