yosys -import

set size $::env(HDFE_BUILD)
if {$size eq "large"} {
  set params {-G NUM_ANT=4 -G NUM_LUT=12 -G NUM_COEF=40 -G NUM_LANES=64}
} else {
  set params {-G NUM_ANT=2 -G NUM_LUT=8 -G NUM_COEF=24 -G NUM_LANES=32}
}

# macro views from the platform
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64} {
  read_liberty -lib $lib_dir/$macro.lib
}

set files {}
set list [open rtl/hdfe.f]
foreach line [split [read $list] "\n"] {
  if {$line ne "" && [string index $line 0] ne "+"} {
    lappend files $line
  }
}
close $list

read_slang -D SYNTHESIS -I rtl/include --top hdfe_top {*}$params {*}$files
yosys hierarchy -check -top hdfe_top
yosys proc

# no latch may be inferred anywhere
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

yosys flatten
yosys opt_clean
yosys check -assert
yosys stat -top hdfe_top
