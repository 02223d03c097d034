[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_rtlil gold_unit.il
read_rtlil gate_unit.il
read -formal miter.sv
hierarchy -top equiv_miter
proc
flatten
# the copies share their registers, so the logic that does not differ merges
opt -fast -keepdc
prep -top equiv_miter
setundef -anyseq

[files]
gold_unit.il
gate_unit.il
miter.sv
