# k-induction of the AGC block capture fault, both copies from reset

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_rtlil front_agc_block_miter.il
read_verilog -formal -sv tb_front_agc_block.sv
prep -top tb_front_agc_block
async2sync

[files]
front_agc_block_miter.il
tb_front_agc_block.sv
