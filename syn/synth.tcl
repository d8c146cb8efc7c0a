yosys -import

# One unit is synthesized per run. Units named in BLACKBOXES stay as cells, so
# the hierarchy is kept at unit boundaries and each unit is synthesized once.
set top $::env(TOP)
set cell [expr {[info exists ::env(CELL)] ? $::env(CELL) : $top}]
set out $::env(OUT)
set filelist [expr {[info exists ::env(FILELIST)] ? $::env(FILELIST) : "rtl/rh_qae.f"}]
set params [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]
set blackboxes [expr {[info exists ::env(BLACKBOXES)] ? $::env(BLACKBOXES) : ""}]
set clock_ps 1667
set lib_dir build/synth/lib
file mkdir $out $lib_dir

# PLATFORM LIBRARIES
# abc reads plain Liberty, so the compressed slow-corner files are unpacked
# once, through a temporary name because two runs may start together.
set flow $::env(FLOW_HOME)
set platform $flow/platforms/asap7
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set source [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] 0]
  set target $lib_dir/[file tail [string map {.gz {}} $source]]
  if {![file exists $target]} {
    set partial $target.[pid]
    if {[file extension $source] eq ".gz"} {
      exec gzip -dc $source > $partial
    } else {
      file copy -force $source $partial
    }
    file rename -force $partial $target
  }
  lappend cell_libs $target
}
set seq_lib [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_*] 0]
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set macros {}
foreach lib [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib] {
  lappend macros [file rootname [file tail $lib]]
}

# READ
# The cell libraries are read as black boxes so that checks see the outputs
# of the adder cells mapped before abc.
read_liberty -overwrite -setattr liberty_cell -lib {*}$cell_libs
# The macro models are read only for their ports, and every instance stays a
# black box, as the platform's fakeram views do in layout.
set read_args [list --top $top --ignore-assertions -D SYNTHESIS]
foreach list $filelist {
  lappend read_args -f $list
}
foreach module [concat $macros $blackboxes] {
  lappend read_args --blackboxed-module $module
}
foreach param $params {
  lappend read_args -G $param
}
read_slang {*}$read_args
hierarchy -check -top $top

# The layout flow drops initial values without a warning, so none may exist
select -assert-none w:* a:init %i

# UNITS BELOW
# Each unit cell is listed for the driver with its type and parameters. Genvars
# and local tables come along with the parameters and are left out, by case and
# by width. A unit used here with several parameter sets gets a cell type for
# each, named after the parameters that differ (rh_sort_leaf_fill_leaf3).
set children [open $out/children.txt.partial w]
set param_names {}
set variants {}
foreach module $blackboxes {
  set cells [dict create]
  foreach line [split [tee -q -s result.string dump t:$module] "\n"] {
    if {[regexp {^\s*cell \S+ \\?(\S+)$} $line -> instance]} {
      dict set cells $instance {}
    } elseif {[regexp {^\s*parameter \\(\S+) (\S+)$} $line -> name value]} {
      lappend param_names $name
      if {$name ne [string toupper $name]} {
        continue
      }
      if {[regexp {^(\d+)'([01]+)$} $value -> width bits]} {
        if {$width > 64} {
          continue
        }
        set value [expr "0b$bits"]
      } elseif {![string is entier -strict $value]} {
        error "$module: unsupported value $value of parameter $name"
      }
      dict lappend cells $instance "$name=$value"
    }
  }
  set sets [lsort -unique [dict values $cells]]
  dict for {instance params} $cells {
    set type $module
    if {[llength $sets] > 1} {
      set suffix {}
      foreach param $params {
        if {[llength [lsearch -all -exact [concat {*}$sets] $param]] < [llength $sets]} {
          lappend suffix [regsub -all {[^a-z0-9]} [string tolower $param] ""]
        }
      }
      set type ${module}_[join $suffix _]
      if {$type ni $variants} {
        copy $module $type
        lappend variants $type
      }
      chtype -set $type $top/[string map {[ \\[ ] \\] * \\* ? \\?} $instance]
    }
    puts $children "$type $module $params"
  }
}
close $children
file rename -force $out/children.txt.partial $out/children.txt

# The timer's netlist reader takes no parameters on cells
set unit_cells [lmap type [concat $blackboxes $variants] {string cat t:$type}]
foreach name [lsort -unique $param_names] {
  setparam -unset $name {*}$unit_cells
}

# The driver keys its cache by the source files named in the elaborated design
write_rtlil $out/elaborated.il

# SYNTHESIZE
# As in the platform flow: coarse synthesis without abc, Kogge-Stone carry
# chains, the platform adder cells, flops, then abc. The abc pass runs its
# default delay script once instead of the flow's five rounds, which keeps the
# largest units to a practical run time, and leaves sizing to the timing step.
synth -top $top -flatten -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
# Flops take the names of the registers they drive, so timing paths can be read
yosys rename -wire
opt -purge
extract_fa
techmap -map $platform/yoSys/cells_adders_R.v
techmap
opt -fast -purge
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_args [list -D $clock_ps -constr $out/abc.constr]
foreach lib $cell_libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped

# REPORT
if {$cell ne $top} {
  yosys rename $top $cell
}
set stat_args {}
foreach lib $cell_libs {
  lappend stat_args -liberty $lib
}
tee -q -o $out/cells.txt stat {*}$stat_args
write_verilog -noattr -nohex -nodec $out/$cell.v
