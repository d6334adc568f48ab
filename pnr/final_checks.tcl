set results $::env(RESULTS_DIR)
set out_file $::env(REPORTS_DIR)/final_checks.txt

# libraries of every corner
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# routed block with its extracted parasitics
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

set lines {}

# slack and total negative slack at each corner
foreach corner $::env(CORNERS) {
  lappend lines "setup_slack $corner [worst_slack -max -corner $corner]"
  lappend lines "hold_slack $corner [worst_slack -min -corner $corner]"
  lappend lines "setup_tns $corner [total_negative_slack -max -corner $corner]"
  lappend lines "hold_tns $corner [total_negative_slack -min -corner $corner]"
}
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
  -multiple_clock -no_clock -loops > $::env(REPORTS_DIR)/final_check_setup.rpt

# signal nets without any wire
set signal_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
lappend lines "signal_nets $signal_nets"
lappend lines "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  lappend lines "unrouted_net $name"
}

# opens by metal, antennas and design rules of the final layout
source $::env(WIRING_HOOK)
lappend lines "wiring_faults [wiring_faults]"
lappend lines "antenna_violations [check_antennas]"
drt::check_drc -output_file $::env(REPORTS_DIR)/final_drc.rpt

# written last, so that a run that stops early leaves no file
set out [open $out_file w]
puts $out [join $lines "\n"]
puts $out "complete"
close $out
