# -----------------------------------------------------------------------------
# chan_dec2_sat.ys : output saturation at OutMax, register matching
# -----------------------------------------------------------------------------

# The accumulators are matched registers, so every point is proven for any
# accumulator value and the coefficients are left at their default. Each
# parameter set of tg_chan and tg_chan_branch is proven on its own.

# =============================================================================
# channel filter
# =============================================================================

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/chan/tg_chan_coef_pkg.sv gold/rtl/chan/tg_chan_mul2.sv gold/rtl/chan/tg_chan_dec2_mac.sv gold/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=11 -G HalfBand=0 -G NumMul=2 -G InW=17 -G OutW=16 -G TagW=1 -G NumTerms=6
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/chan/tg_chan_coef_pkg.sv gate/rtl/chan/tg_chan_mul2.sv gate/rtl/chan/tg_chan_dec2_mac.sv gate/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=11 -G HalfBand=0 -G NumMul=2 -G InW=17 -G OutW=16 -G TagW=1 -G NumTerms=6
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gate
design -stash gate

# every register matched by name, except the overflow flags
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist chan_dec2_sat.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple
equiv_status -assert

design -reset

# =============================================================================
# first half band
# =============================================================================

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/chan/tg_chan_coef_pkg.sv gold/rtl/chan/tg_chan_mul2.sv gold/rtl/chan/tg_chan_dec2_mac.sv gold/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=7 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=2 -G NumTerms=3
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/chan/tg_chan_coef_pkg.sv gate/rtl/chan/tg_chan_mul2.sv gate/rtl/chan/tg_chan_dec2_mac.sv gate/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=7 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=2 -G NumTerms=3
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gate
design -stash gate

# every register matched by name, except the overflow flags
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist chan_dec2_sat.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple
equiv_status -assert

design -reset

# =============================================================================
# second half band
# =============================================================================

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/chan/tg_chan_coef_pkg.sv gold/rtl/chan/tg_chan_mul2.sv gold/rtl/chan/tg_chan_dec2_mac.sv gold/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=15 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=1 -G NumTerms=5
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/chan/tg_chan_coef_pkg.sv gate/rtl/chan/tg_chan_mul2.sv gate/rtl/chan/tg_chan_dec2_mac.sv gate/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=15 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=1 -G NumTerms=5
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gate
design -stash gate

# every register matched by name, except the overflow flags
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist chan_dec2_sat.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple
equiv_status -assert

design -reset

# =============================================================================
# third half band
# =============================================================================

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/common/tg_mul.sv gold/rtl/chan/tg_chan_coef_pkg.sv gold/rtl/chan/tg_chan_mul2.sv gold/rtl/chan/tg_chan_dec2_mac.sv gold/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=63 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=1 -G NumTerms=17
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/common/tg_mul.sv gate/rtl/chan/tg_chan_coef_pkg.sv gate/rtl/chan/tg_chan_mul2.sv gate/rtl/chan/tg_chan_dec2_mac.sv gate/rtl/chan/tg_chan_dec2.sv --top tg_chan_dec2 -G NumTaps=63 -G HalfBand=1 -G NumMul=1 -G InW=16 -G OutW=16 -G TagW=1 -G NumTerms=17
hierarchy -top tg_chan_dec2
proc
memory
flatten
rename tg_chan_dec2 gate
design -stash gate

# every register matched by name, except the overflow flags
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist chan_dec2_sat.unmatched gold gate equiv
hierarchy -top equiv
async2sync

# each matched point from its combinational cone
equiv_simple
equiv_status -assert
