# opens by metal alone, which the router's own check offers
proc wiring_faults {} {
  return [check_wiring]
}
