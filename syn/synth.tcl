yosys -import

set top $::env(TOP)
set filelist [expr {[info exists ::env(FILELIST)] ? $::env(FILELIST) : "rtl/$top.f"}]
set params [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]
set clock_ps 1667
set out build/synth/$top
set lib_dir build/synth/lib
file mkdir $out $lib_dir

# PLATFORM LIBRARIES
# abc reads plain Liberty, so the compressed slow-corner files are unpacked once
set platform $::env(FLOW_HOME)/platforms/asap7
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set source [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] 0]
  set target $lib_dir/[file rootname [file tail $source]]
  if {[file extension $source] ne ".gz"} {
    set target $lib_dir/[file tail $source]
    file copy -force $source $target
  } elseif {![file exists $target]} {
    exec gzip -dc $source > $target
  }
  lappend cell_libs $target
}
set seq_lib [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_*] 0]

set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34
  fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}

# READ
# The macro models are read only for their ports; every instance stays a black box.
set read_args [list --top $top --ignore-assertions]
foreach list $filelist {
  lappend read_args -f $list
}
foreach macro $macros {
  lappend read_args --blackboxed-module $macro
}
foreach param $params {
  lappend read_args -G $param
}
read_slang {*}$read_args
hierarchy -check -top $top

# SYNTHESIZE
synth -top $top -flatten
opt_clean -purge
dfflibmap -liberty $seq_lib
# A driver and load for abc turn on its buffering and sizing, as in the platform flow
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_args [list -D $clock_ps -constr $out/abc.constr]
foreach lib $cell_libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# REPORT
set stat_args {}
foreach lib $cell_libs {
  lappend stat_args -liberty $lib
}
tee -q -o $out/cells.txt stat {*}$stat_args
write_verilog -noattr -noexpr $out/$top.v
