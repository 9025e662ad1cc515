# Count of opens and dead ends by metal, from the router's own wiring check, which OpenROAD lacks.
proc wiring_faults {} {
  return [check_wiring]
}
