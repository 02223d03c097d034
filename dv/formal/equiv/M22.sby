[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil gold_unit.il
read_rtlil gate_unit.il
read -formal miter.sv
hierarchy -top equiv_miter
proc
flatten
# merging the registers of both copies gives them one power-up state
opt_expr -keepdc
opt_merge
opt_clean
prep -top equiv_miter
techmap
opt -fast
setundef -anyseq

[files]
gold_unit.il
gate_unit.il
miter.sv
