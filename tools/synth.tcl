if {[llength $argv] != 3} {
  puts stderr "usage: gatesyn tools/synth.tcl large|small OUT_DIR THREADS"
  exit 2
}
lassign $argv build out_dir threads
set repo [file normalize [file join [file dirname [info script]] ..]]
if {![info exists env(FLOW_HOME)]} {
  puts stderr "FLOW_HOME is not set; it must point at the flow that holds platforms/asap7"
  exit 2
}
set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]
file mkdir $out_dir

# libraries, standard cells first for the picosecond unit, macro last
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  fakeram7_256x32.lib
}
foreach lib $cell_libs {
  read_liberty [file join $lib_dir $lib]
}

# the stock flow bars these cells on asap7; the clock-gate wrapper still places its ICG by name
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# sources from the build's file list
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

set file_list [read_file_list [file join $repo rtl fmp_$build.f]]
set read_args [list -top fmp_top -define FMP_ASAP7_CELLS]
foreach name [dict get $file_list defines] {
  lappend read_args -define $name
}
foreach folder [dict get $file_list includes] {
  lappend read_args -include $folder
}
read_rtl {*}$read_args {*}[dict get $file_list files]

# settings
set_thread_count $threads
set_design_rules -same_polarity
set_keep_hierarchy -all -across
read_sdc [file join $repo pnr top.sdc]

synthesize -removed [file join $out_dir removed.tsv]

# netlist and tool reports
write_netlist -flat -paths [file join $out_dir fmp_top.v]
write_register_record -flat [file join $out_dir registers.tsv]
report_results > [file join $out_dir results.txt]
report_cell_usage > [file join $out_dir cells.txt]
report_estimate -path_count 4 > [file join $out_dir estimate.txt]
report_check_types > [file join $out_dir design_rules.txt]
report_checks -path_count 10 > [file join $out_dir worst_endpoints.txt]

# unit of a cell or pin: the top-level instance it sits in
proc unit_of {name} {
  set slash [string first "/" $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc unit_of_pin {name} {
  return [unit_of [string range $name 0 [expr {[string last "/" $name] - 1}]]]
}

# register bit without its cell tag and pin, and the word it belongs to
proc short_name {name} {
  if {[regsub {\$[^/]*/[A-Za-z0-9_]+$} $name "" name]} {
    return $name
  }
  regsub {/(CLK|CK|Q|QN|D)$} $name "" name
  return $name
}

proc word_name {name} {
  regsub -all {\[[0-9]+\]} [short_name $name] "" name
  return $name
}

# cells, registers and area by unit
set register_names [dict create]
foreach cell [all_registers -cells] {
  dict set register_names [get_full_name $cell] 1
}
set units [dict create]
proc unit_record {unit} {
  global units
  if {![dict exists $units $unit]} {
    dict set units $unit [dict create cells 0 registers 0 macros 0 area 0.0 \
        endpoints 0 failing 0 slack 1e30]
  }
  return [dict get $units $unit]
}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  set record [unit_record $unit]
  dict incr record cells
  dict set record area [expr {[dict get $record area] + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    dict incr record macros
  } elseif {[dict exists $register_names $name]} {
    dict incr record registers
  }
  dict set units $unit $record
}

# setup slack by the unit of the endpoint, output ports apart
set unit_endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend unit_endpoints [unit_of_pin [get_full_name $pin]] $pin
}
foreach port [all_outputs] {
  dict lappend unit_endpoints outputs $port
}
dict for {unit endpoints} $unit_endpoints {
  set record [unit_record $unit]
  foreach endpoint $endpoints {
    set slack [get_property $endpoint slack_max]
    if {$slack >= 1e29} {
      continue
    }
    dict incr record endpoints
    if {$slack < 0} {
      dict incr record failing
    }
    if {$slack < [dict get $record slack]} {
      dict set record slack $slack
    }
  }
  dict set units $unit $record
}

# paths of a timing report: start, end, slack and logic levels
proc read_paths {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  set paths {}
  set current {}
  foreach line [split $text "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      if {$current ne ""} {
        lappend paths $current
      }
      set current [dict create end $end slack $slack start {} cells 0]
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      dict set current start $start
    } elseif {$current ne "" && [string match "* -> *" $line]} {
      dict incr current cells
    }
  }
  if {$current ne ""} {
    lappend paths $current
  }
  return $paths
}

# the launching register or input port is no logic level
proc path_levels {path} {
  set levels [dict get $path cells]
  if {[string match "*/*" [dict get $path start]]} {
    incr levels -1
  }
  return $levels
}

set scratch [file join $out_dir scratch_paths.txt]

# worst path into each unit
set unit_paths [dict create]
dict for {unit endpoints} $unit_endpoints {
  report_checks -to $endpoints -path_count 1 > $scratch
  set paths [read_paths $scratch]
  if {[llength $paths] > 0} {
    dict set unit_paths $unit [lindex $paths 0]
  }
}

# ten worst paths, bits of one word counted once
report_checks -path_count 5000 > $scratch
set seen [dict create]
set worst_paths {}
foreach path [read_paths $scratch] {
  set key "[word_name [dict get $path start]] [word_name [dict get $path end]]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  lappend worst_paths $path
  if {[llength $worst_paths] == 10} {
    break
  }
}
file delete $scratch

# paths of the layout estimate, which the closing note of the run also quotes
set channel [open [file join $out_dir estimate.txt]]
set estimate_text [read $channel]
close $channel
set estimate_slack 1e30
set estimate_paths {}
set current {}
foreach line [split $estimate_text "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)} $line -> start end slack]} {
    set current [dict create start $start end $end slack $slack rows 0]
  } elseif {$current ne "" && [regexp {^\s+[0-9.]+\s} $line]} {
    dict incr current rows
  } elseif {$current ne "" && [string trim $line] eq ""} {
    lappend estimate_paths $current
    set current {}
  }
}
if {$current ne ""} {
  lappend estimate_paths $current
}
foreach path $estimate_paths {
  if {[dict get $path slack] < $estimate_slack} {
    set estimate_slack [dict get $path slack]
  }
}

# latches and clock gates
set latches [all_registers -level_sensitive -cells]
set clock_gates [get_cells -quiet -filter {ref_name =~ ICG*} *]

# register bits of the text without a flip-flop, by class
set removed_counts [dict create]
set channel [open [file join $out_dir removed.tsv]]
foreach line [split [read $channel] "\n"] {
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  set fields [split $line "\t"]
  dict incr removed_counts "[lindex $fields 1] ([lindex $fields 2])"
}
close $channel

# summary
set sta_slack [worst_slack -max]
set period [format %.0f [get_property [get_clocks clk] period]]
set lines {}
lappend lines "build $build, clock $period ps, ASAP7 RVT SS"
lappend lines ""
lappend lines [format "%-15s %10s %8s %9s %6s %10s %9s %8s" unit area cells registers macros "slack ps" endpoints failing]
set total_area 0.0
set total_cells 0
foreach unit [lsort [dict keys $units]] {
  set record [dict get $units $unit]
  set slack [dict get $record slack]
  set slack_text [expr {$slack >= 1e29 ? "-" : [format %.0f $slack]}]
  lappend lines [format "%-15s %10.1f %8d %9d %6d %10s %9d %8d" [string map {u_ ""} $unit] \
      [dict get $record area] [dict get $record cells] [dict get $record registers] \
      [dict get $record macros] $slack_text [dict get $record endpoints] [dict get $record failing]]
  set total_area [expr {$total_area + [dict get $record area]}]
  incr total_cells [dict get $record cells]
}
lappend lines [format "%-15s %10.1f %8d" total $total_area $total_cells]
lappend lines ""
lappend lines [format "worst setup slack, ideal clock: %.0f ps" $sta_slack]
lappend lines [format "worst setup slack, estimate of layout: %.0f ps" $estimate_slack]
lappend lines "latches: [llength $latches], clock gate cells: [llength $clock_gates]"
lappend lines ""
lappend lines "worst path into each unit"
foreach unit [lsort [dict keys $unit_paths]] {
  set path [dict get $unit_paths $unit]
  lappend lines [format "  %-14s %6.0f ps %3d levels  %s -> %s" [string map {u_ ""} $unit] \
      [dict get $path slack] [path_levels $path] [short_name [dict get $path start]] \
      [short_name [dict get $path end]]]
}
lappend lines ""
lappend lines "ten worst paths"
foreach path $worst_paths {
  lappend lines [format "  %6.0f ps %3d levels  %s -> %s" [dict get $path slack] \
      [path_levels $path] [short_name [dict get $path start]] [short_name [dict get $path end]]]
}
lappend lines ""
lappend lines "latest paths by the estimate of layout"
set seen [dict create]
foreach path $estimate_paths {
  set key "[word_name [dict get $path start]] [word_name [dict get $path end]]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  lappend lines [format "  %6.0f ps %3d levels  %s -> %s" [dict get $path slack] \
      [expr {[dict get $path rows] - 1}] [short_name [dict get $path start]] \
      [short_name [dict get $path end]]]
}
lappend lines ""
lappend lines "register bits without a flip-flop"
dict for {class count} $removed_counts {
  lappend lines [format "  %6d %s" $count $class]
}

set summary [join $lines "\n"]
set channel [open [file join $out_dir summary.txt] w]
puts $channel $summary
close $channel
puts $summary

if {$sta_slack < 0 || $estimate_slack < 0} {
  puts stderr "setup timing fails at $period ps in the $build build"
  exit 1
}
if {[llength $latches] > 0} {
  puts stderr "the $build build holds latches"
  exit 1
}
