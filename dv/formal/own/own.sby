[tasks]
pulse
lut
lut_write
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 14
pulse: depth 8
lut: depth 12
lut_write: depth 12

[engines]
smtbmc yices

[script]
pulse: read_slang -I . hdfe_commit_engine.v hdfe_dpd_lut_port.v hdfe_cfr_pulse_mem.v hdfe_ram_sp.v hdfe_own_formal.sv --top hdfe_own_formal
cover: read_slang -I . hdfe_commit_engine.v hdfe_dpd_lut_port.v hdfe_cfr_pulse_mem.v hdfe_ram_sp.v hdfe_own_formal.sv --top hdfe_own_formal
lut: read_slang -D OWN_LUT -I . hdfe_commit_engine.v hdfe_dpd_lut_port.v hdfe_cfr_pulse_mem.v hdfe_ram_sp.v hdfe_own_formal.sv --top hdfe_own_formal
lut_write: read_slang -D OWN_LUT_WRITE -I . hdfe_commit_engine.v hdfe_dpd_lut_port.v hdfe_cfr_pulse_mem.v hdfe_ram_sp.v hdfe_own_formal.sv --top hdfe_own_formal
prep -top hdfe_own_formal
setundef -undriven -anyseq

[files]
../../../rtl/include/hdfe_defs.vh
../../../rtl/hdfe_commit_engine.v
../../../rtl/hdfe_dpd_lut_port.v
../../../rtl/hdfe_cfr_pulse_mem.v
hdfe_ram_sp.v
hdfe_own_formal.sv
../hdfe_formal_env.svh
