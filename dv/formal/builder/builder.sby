[tasks]
ready
release
cover

[options]
ready: mode prove
release: mode prove
cover: mode cover
cover: depth 240

[engines]
ready: abc pdr
release: abc pdr
cover: smtbmc yices

[script]
# the FP32 power table and datapath are blackboxes with free outputs, because the properties must hold for any values and timing they produce
ready: read_slang -I . hdfe_lut_builder.v hdfe_lut_builder_dp.v hdfe_lut_builder_pow.v hdfe_fp_mul.v hdfe_fp_add.v hdfe_ram_1r1w.v hdfe_builder_formal.sv --top hdfe_builder_formal --blackboxed-module hdfe_lut_builder_dp --blackboxed-module hdfe_lut_builder_pow
release: read_slang -D BUILDER_RELEASE -I . hdfe_lut_builder.v hdfe_lut_builder_dp.v hdfe_lut_builder_pow.v hdfe_fp_mul.v hdfe_fp_add.v hdfe_ram_1r1w.v hdfe_builder_formal.sv --top hdfe_builder_formal --blackboxed-module hdfe_lut_builder_dp --blackboxed-module hdfe_lut_builder_pow
cover: read_slang -D BUILDER_COVER -G NUM_LUT=1 -I . hdfe_lut_builder.v hdfe_lut_builder_dp.v hdfe_lut_builder_pow.v hdfe_fp_mul.v hdfe_fp_add.v hdfe_ram_1r1w.v hdfe_builder_formal.sv --top hdfe_builder_formal --blackboxed-module hdfe_lut_builder_dp --blackboxed-module hdfe_lut_builder_pow
cutpoint -blackbox
prep -top hdfe_builder_formal
setundef -undriven -anyseq

[files]
../../../rtl/include/hdfe_defs.vh
../../../rtl/hdfe_lut_builder.v
../../../rtl/hdfe_lut_builder_dp.v
../../../rtl/hdfe_lut_builder_pow.v
../../../rtl/hdfe_fp_mul.v
../../../rtl/hdfe_fp_add.v
hdfe_ram_1r1w.v
hdfe_builder_formal.sv
