# opens, dead ends and loops of the routed metal, by laypnr's own check
proc layout_check_lines {} {
  return [list "wiring_faults [check_wiring]"]
}
