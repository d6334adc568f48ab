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

# worst slack of each path group, one per clock and one per kind of exception
foreach corner $::env(CORNERS) {
  foreach group [sta::path_group_names] {
    if {$group eq "unconstrained"} {
      continue
    }
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_group [list $group] -path_delay $delay \
        -corner $corner -sort_by_slack -group_path_count 1]
      set slack none
      if {[llength $paths] > 0} {
        set slack [get_property [lindex $paths 0] slack]
      }
      lappend lines "group_slack [string map {{ } _} $group] $corner $check $slack"
    }
  }
}

# Paths between clocks at each corner, one per endpoint. Each must be bounded by
# a maximum delay exception, because the clocks have no phase relation and a
# check between their edges has no meaning.
foreach corner $::env(CORNERS) {
  foreach source [all_clocks] {
    foreach target [all_clocks] {
      if {$source eq $target} {
        continue
      }
      set paths [find_timing_paths -from $source -to $target -path_delay max -corner $corner \
        -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1]
      set bounded 0
      foreach path $paths {
        if {[$path is_path_delay]} {
          incr bounded
        }
      }
      set slack none
      set endpoint none
      if {[llength $paths] > 0} {
        set slack [get_property [lindex $paths 0] slack]
        set endpoint [get_full_name [get_property [lindex $paths 0] endpoint]]
      }
      set hold [find_timing_paths -from $source -to $target -path_delay min -corner $corner \
        -group_path_count 1000000 -endpoint_path_count 1]
      lappend lines "crossing [get_name $source] [get_name $target] $corner [llength $paths]\
        $bounded [llength $hold] $slack $endpoint"
    }
  }
}

# Inputs whose delays must match, each to the one register that samples it.
# The delay runs from the pin to the register's D pin, and the arrival of the
# capturing clock at the same register is given beside it, because the two
# together set the sampling instant.
if {[info exists ::env(MATCHED_INPUTS)] && $::env(MATCHED_INPUTS) ne ""} {
  foreach port [get_ports $::env(MATCHED_INPUTS)] {
    set name [get_full_name $port]
    set endpoints [get_fanout -from $port -endpoints_only -flat]
    foreach endpoint $endpoints {
      lappend lines "matched_endpoint $name [get_full_name $endpoint]"
    }
    if {[llength $endpoints] != 1} {
      continue
    }
    set register [get_full_name [get_cells -of_objects $endpoints]]
    foreach corner $::env(CORNERS) {
      set delays {}
      set clocks {}
      foreach edge {rise fall} {
        set path [find_timing_paths -${edge}_from $port -to $endpoints -path_delay max \
          -corner $corner]
        if {[llength $path] != 1} {
          lappend delays none
          lappend clocks none
          continue
        }
        set points [get_property $path points]
        lappend delays [expr {[get_property [lindex $points end] arrival]
          - [get_property [lindex $points 0] arrival]}]
        set clock none
        if {![catch {get_property [$path target_clk_path] pin} pin]
            && [get_full_name [get_cells -of_objects $pin]] eq $register} {
          set clock [get_property [$path target_clk_path] arrival]
        }
        lappend clocks $clock
      }
      lappend lines "matched_delay $name $corner [join $delays] [join $clocks]"
    }
  }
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
