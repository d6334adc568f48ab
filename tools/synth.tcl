set out $::env(SYNTH_OUT)
set top $::env(TOP)

set_thread_count $::env(SYNTH_THREADS)
read_liberty -dont_use $::env(SYNTH_DONT_USE) {*}$::env(SLOW_LIBS)
set_design_rules -same_polarity

set sources {}
set list_dir [file dirname $::env(RTL_LIST)]
foreach line [split [read [open $::env(RTL_LIST)]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources [file join $list_dir $line]
  }
}
read_rtl -top $top -define SYNTHESIS=1 {*}$sources
link_design $top
read_sdc $::env(SDC)

# aim below the period, because the slack report that signs off synthesis
# times wires by fan-out and an ideal clock, which is slower than the estimate
# that synthesis builds against
set_layout_estimate -figures {aim 0.92}

synthesize -effort high -goal balanced -stages $out/stages

write_verilog $out/$top.v
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 5 -digits 1 > $out/timing.rpt
report_worst_slack -max -digits 1 > $out/wns.rpt
report_worst_slack -min -digits 1 > $out/whs.rpt

# worst path between each pair of clocks
foreach source [all_clocks] {
  foreach target [all_clocks] {
    if {$source ne $target} {
      report_checks -from $source -to $target -format end -group_path_count 1 -digits 1 \
        > $out/crossing_[get_name $source]_[get_name $target].rpt
    }
  }
}
