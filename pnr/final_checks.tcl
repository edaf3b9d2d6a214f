# figures for the runner's checks, one "name value" a line in unit_checks.txt

proc unit_check_lines {} {
  set lines {}

  # slack by corner
  foreach corner $::env(CORNERS) {
    lappend lines [format "setup_%s %.1f" $corner [worst_slack -max -corner $corner]]
    lappend lines [format "hold_%s %.1f" $corner [worst_slack -min -corner $corner]]
  }

  # signal nets with more than one pin and no wire
  set block [ord::get_db_block]
  set signal_nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  lappend lines "signal_nets $signal_nets"
  lappend lines "unrouted_nets $unrouted"

  # checks of the router's own, where the tool settings name them
  if {[info exists ::env(LAYOUT_CHECKS_TCL)] && $::env(LAYOUT_CHECKS_TCL) ne ""} {
    source $::env(LAYOUT_CHECKS_TCL)
    lappend lines {*}[layout_check_lines]
  }

  # the router's own rule check of the finished layout
  set drc_file [file join $::env(REPORTS_DIR) 6_route_drc_final.rpt]
  drt::check_drc -output_file $drc_file
  lappend lines "drc_report $drc_file"

  # standard cells and macros, area in square micrometres
  set cells 0
  set macros 0
  set area 0.0
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
      continue
    }
    if {[$master isBlock]} {
      incr macros
    } else {
      incr cells
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  }
  lappend lines "cells $cells"
  lappend lines "macros $macros"
  lappend lines [format "area %.1f" $area]
  set die [$block getDieArea]
  lappend lines [format "die_area %.1f" [expr {double([$die dx]) * [$die dy] / ($units * $units)}]]
  set core [$block getCoreArea]
  lappend lines [format "core_area %.1f" [expr {double([$core dx]) * [$core dy] / ($units * $units)}]]
  return $lines
}

# cells on a path after its startpoint, buffers and hold cells included
proc path_cells {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      lappend cells [get_full_name [get_property $pin instance]]
    }
  }
  set count [llength [lsort -unique $cells]]
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr count -1
  }
  return $count
}

# worst endpoints by corner, one line each: slack, cells, startpoint, endpoint
proc worst_path_lines {} {
  set lines {}
  foreach corner $::env(CORNERS) {
    foreach {kind delay} {setup max hold min} {
      lappend lines "$kind $corner"
      foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 10 \
                            -endpoint_path_count 1] {
        lappend lines [format "  %8.1f %3d %s -> %s" [get_property $path_end slack] [path_cells $path_end] \
                           [get_full_name [get_property $path_end startpoint]] \
                           [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }
  return $lines
}

set channel [open [file join $::env(REPORTS_DIR) worst_paths.txt] w]
puts $channel [join [worst_path_lines] "\n"]
close $channel

set channel [open [file join $::env(REPORTS_DIR) unit_checks.txt] w]
puts $channel [join [unit_check_lines] "\n"]
close $channel
