# -----------------------------------------------------------------------------
# csr_tone_index.ys : tone index limit of a set write, register matching
# -----------------------------------------------------------------------------

# original
read_slang -I gold/rtl/common gold/rtl/common/tg_pkg.sv gold/rtl/csr/tg_csr_pkg.sv gold/rtl/csr/tg_csr_chan.sv --top tg_csr_chan
hierarchy -top tg_csr_chan
proc
memory
flatten
rename tg_csr_chan gold
design -stash gold

# planted fault
read_slang -I gate/rtl/common gate/rtl/common/tg_pkg.sv gate/rtl/csr/tg_csr_pkg.sv gate/rtl/csr/tg_csr_chan.sv --top tg_csr_chan
hierarchy -top tg_csr_chan
proc
memory
flatten
rename tg_csr_chan gate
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
