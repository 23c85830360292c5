# OpenSTA timing of a synthesized Abacus-HCE netlist at the ASAP7 slow corner (pre-placement:
# ideal clocks, wire load none; data pins only, as resets are unbuffered before placement).
# Inputs (environment): SYN_TOP, SYN_OUT_DIR, SYN_LIBS. Called by syn/synth_unit.sh.
# RAM macro stubs written by synth.tcl (SYN_OUT_DIR/ram) are read with the cell libraries.
# With two clocks, reports per capture clock as well (timing_*_<clock>.rpt, summary lines
# "clock <name> ...").
set top $::env(SYN_TOP)
set out_dir $::env(SYN_OUT_DIR)
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach lib [lsort [glob -nocomplain $out_dir/ram/*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc [file join [file dirname [info script]] hce.sdc]
# Clocks stay ideal before placement: the clock tree is built in layout. A propagated clock
# would time the unbuffered clock net behind each cluster's clock-gating cell (one cell driving
# every flop of the cluster) as a clock latency of tens of nanoseconds.
# Before placement the resets are unbuffered nets: time data pins only (recovery and removal
# of the asynchronous resets are timed after reset-tree buffering in the layout flow).
set reset_ports [get_ports -quiet {rst_ni *rst_ni *resetn*}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
# At the top level the domain resets are the output flops of the reset synchronizers in
# u_reset: the same unbuffered nets, so their paths are not timed here either (this includes
# arst_no into the eclk reset synchronizer, a reset of the other domain).
set reset_flops [get_cells -quiet {u_reset/arst_no$* u_reset/arst_port_no$* u_reset/erst_no$*}]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}
report_checks -path_delay max -group_path_count 5 -sort_by_slack -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 > $out_dir/timing_max.rpt
report_checks -path_delay max -group_path_count 40 -format end > $out_dir/timing_endpoints.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out_dir/timing_min.rpt
report_tns > $out_dir/summary.rpt
report_wns >> $out_dir/summary.rpt
report_worst_slack -max >> $out_dir/summary.rpt
report_worst_slack -min >> $out_dir/summary.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $out_dir/summary.rpt
if {[llength [all_clocks]] > 1} {
  # Constraint check: unclocked flops, unconstrained endpoints, ports without delays, loops.
  set f [open $out_dir/check_sta.rpt w]
  puts $f "check_setup -verbose (nothing below this line: no problem found)"
  close $f
  check_setup -verbose >> $out_dir/check_sta.rpt
  set summary [open $out_dir/summary.rpt a]
  set names [list]
  foreach clk [all_clocks] {
    lappend names [get_name $clk]
  }
  foreach name [lsort $names] {
    set clk [get_clocks $name]
    # Paths under the crossing max delays form the group "path delay"; sorted by slack, the
    # first path is the worst of every group captured by the clock.
    report_checks -path_delay max -to $clk -group_path_count 5 -sort_by_slack \
      -format full_clock_expanded -fields {slew cap input_pins} -digits 1 \
      > $out_dir/timing_max_$name.rpt
    report_checks -path_delay max -to $clk -group_path_count 40 -sort_by_slack -format end \
      > $out_dir/timing_endpoints_$name.rpt
    report_checks -path_delay min -to $clk -group_path_count 5 -sort_by_slack -digits 1 \
      > $out_dir/timing_min_$name.rpt
    # Worst slack per capture clock, and its TNS: the sum of the negative slacks of the worst
    # path to each violating endpoint.
    set setup [find_timing_paths -path_delay max -to $clk -sort_by_slack]
    set setup [get_property [lindex $setup 0] slack]
    set hold [find_timing_paths -path_delay min -to $clk -sort_by_slack]
    set hold [get_property [lindex $hold 0] slack]
    set tns 0.0
    foreach path [find_timing_paths -path_delay max -to $clk -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
      set tns [expr {$tns + [get_property $path slack]}]
    }
    puts $summary "clock $name worst slack max [format %.2f $setup]"
    puts $summary "clock $name tns max [format %.2f $tns]"
    puts $summary "clock $name worst slack min [format %.2f $hold]"
  }
  close $summary
}
