[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . hdfe_commit_engine.v hdfe_commit_formal.sv --top hdfe_commit_formal
prep -top hdfe_commit_formal

[files]
../../../rtl/include/hdfe_defs.vh
../../../rtl/hdfe_commit_engine.v
hdfe_commit_formal.sv
../hdfe_formal_env.svh
