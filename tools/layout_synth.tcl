if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/layout_synth.tcl FILE_LIST MODULE SDC OUT_DIR THREADS LIBS \[NAME=VALUE ..\]"
  exit 2
}
lassign $argv file_list_path module sdc out_dir threads libs
set parameters [lrange $argv 6 end]
file mkdir $out_dir

# standard cells first for the picosecond unit, macro last
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

proc read_file_list {path} {
  set dir [file dirname $path]
  set result [dict create files {} defines {} includes {}]
  set channel [open $path]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> folder]} {
      dict lappend result includes [file normalize [file join $dir $folder]]
    } elseif {[regexp {^\+define\+(.+?)\+?$} $line -> name]} {
      dict lappend result defines $name
    } else {
      dict lappend result files [file normalize [file join $dir $line]]
    }
  }
  return $result
}

set file_list [read_file_list $file_list_path]
set read_args [list -top $module -define FMP_ASAP7_CELLS]
foreach name [dict get $file_list defines] {
  lappend read_args -define $name
}
foreach folder [dict get $file_list includes] {
  lappend read_args -include $folder
}
foreach parameter $parameters {
  lappend read_args -parameter $parameter
}
read_rtl {*}$read_args {*}[dict get $file_list files]

set_thread_count $threads
set_design_rules -same_polarity
read_sdc $sdc

# the stages guide the equivalence check of the routed netlist
synthesize -stages [file join $out_dir stages]

write_netlist -flat [file join $out_dir $module.v]
report_cell_usage -flat > [file join $out_dir cells.txt]
report_checks -path_count 5 > [file join $out_dir worst_paths.txt]
set channel [open [file join $out_dir summary.txt] w]
puts $channel "cells [llength [get_cells *]]"
puts $channel [format "slack %.1f" [worst_slack -max]]
close $channel
