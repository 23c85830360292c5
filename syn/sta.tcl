# OpenSTA timing of a synthesized Abacus-HCE netlist at the ASAP7 slow corner (pre-placement:
# ideal clocks, wire load none; data pins only, as resets are unbuffered before placement).
# Inputs (environment): SYN_TOP, SYN_OUT_DIR, SYN_LIBS. Called by syn/synth_unit.sh.
set top $::env(SYN_TOP)
set out_dir $::env(SYN_OUT_DIR)
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc [file join [file dirname [info script]] hce.sdc]
set_propagated_clock [all_clocks]
# Before placement the resets are unbuffered nets: time data pins only (recovery and removal
# of the asynchronous resets are timed after reset-tree buffering in the layout flow).
set reset_ports [get_ports -quiet {rst_ni *rst_ni *resetn*}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 > $out_dir/timing_max.rpt
report_checks -path_delay max -group_path_count 40 -format end > $out_dir/timing_endpoints.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out_dir/timing_min.rpt
report_tns > $out_dir/summary.rpt
report_wns >> $out_dir/summary.rpt
report_worst_slack -max >> $out_dir/summary.rpt
report_worst_slack -min >> $out_dir/summary.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $out_dir/summary.rpt
