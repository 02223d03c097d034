yosys -import

set top hdfe_top
set params $::env(HDFE_GATE_PARAMS)
set netlist $::env(HDFE_GATE_NETLIST)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# the flow's WC libraries and macros
set cell_libs {}
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$name
}
set macros {fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64}

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

foreach lib $cell_libs {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
foreach macro $macros {
  read_liberty -overwrite -setattr liberty_cell -lib $lib_dir/$macro.lib
}

# frontend as the flow runs it
set files {}
set list [open rtl/hdfe.f]
foreach line [split [read $list] "\n"] {
  if {$line ne "" && [string index $line 0] ne "+"} {
    lappend files $line
  }
}
close $list

set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top \
  -I rtl/include --disable-instance-caching=false]
foreach param $params {
  lappend slang_args -G $param
}
foreach macro $macros {
  lappend slang_args --blackboxed-module $macro
}
read_slang {*}$slang_args {*}$files

# The flow drops initial values, so no register may rely on one.
setattr -unset init
hierarchy -check -top $top

# Generic gates with the hierarchy kept. ABC is left out, because its
# liberty mapping of the accumulator's basis needs more memory than this
# machine has and doubles the cell count, and a netlist for simulation need
# not be small. FSM extraction is left out, so state registers keep their
# encoding.
synth -top $top -noabc -nofsm -booth
chformal -remove
delete t:\$print

dfflibmap {*}$lib_args {*}$dont_use
opt -purge
setundef -zero

techmap -max_iter 1 -map syn/gate_cells.v t:\$_MUX_ t:\$_NMUX_
opt_merge
techmap -map syn/gate_cells.v
opt_clean -purge
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# only library cells and macros may remain
hierarchy -check -top $top
select -assert-none t:\$*
check -assert -mapped
tee -o [file rootname $netlist].stat stat -top $top

write_verilog -noattr -nohex -nodec $netlist
