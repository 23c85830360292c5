# Sign-off report of one routed Abacus-HCE layout unit (run by syn/pnr/run_unit.sh through the
# flow's "run" target, so the flow's environment is set). Reads 5_route.odb, extracts
# parasitics with OpenRCX and writes REPORTS_DIR/hce_signoff.rpt, one "key value" line per
# figure in sections, read by syn/pnr/report.py, and the worst paths per corner to
# REPORTS_DIR/hce_paths_<corner>.rpt.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/hce_route.spef
read_spef $::env(RESULTS_DIR)/hce_route.spef

set block [ord::get_db_block]
set rpt [open $::env(REPORTS_DIR)/hce_signoff.rpt w]
puts $rpt "section summary"
puts $rpt "design $::env(DESIGN_NAME)"
# Cells: standard cells with a logic function (fill, tap and other physical-only cells apart),
# RAM macros apart; area of both, in um2.
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {[string match CORE* $type] && ![string match *SPACER* $type] &&
            ![string match *WELLTAP* $type] && ![$master isFiller] &&
            ![regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $rpt "cells $cells"
puts $rpt "macros $macros"
puts $rpt "area [format %.1f $area]"

# Unrouted: a signal net with two or more pins and no routed wire.
puts $rpt "section routing"
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $rpt "unrouted_net [$net getName]"
    }
  }
}
puts $rpt "unrouted_nets $unrouted"

proc path_ends {path} {
  set s [get_full_name [get_property $path startpoint]]
  set e [get_full_name [get_property $path endpoint]]
  return "$s -> $e"
}
# Port-to-port paths (an input port straight to an output port) are one part of a path through
# the unit's neighbours, whose budgets the unit's port delays do not split (a unit's share of
# such a path is 100 % less both delays); the assembled timing of the whole top level
# (syn/pnr/assemble_sta.tcl) times them in context. They are reported apart (p2p_*), before
# they are excluded; the unit's setup and hold figures cover every other path.
set p2p [dict create]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -from [all_inputs] -to [all_outputs] -corner $corner \
                 -path_delay $delay -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      dict set p2p $corner $kind "none none"
    } else {
      set worst [lindex $paths 0]
      dict set p2p $corner $kind [list [format %.1f [get_property $worst slack]] \
                                       [path_ends $worst]]
    }
  }
}
set_false_path -from [all_inputs] -to [all_outputs]
write_verilog $::env(RESULTS_DIR)/hce_route.v

foreach corner $::env(CORNERS) {
  puts $rpt "section timing $corner"
  foreach kind {setup hold} {
    lassign [dict get $p2p $corner $kind] wns ends
    puts $rpt "${kind}_p2p_wns $wns"
    puts $rpt "${kind}_p2p_path $ends"
  }
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
                 -group_path_count 1]
    if {[llength $paths] == 0} {
      # No path of this kind besides the port-to-port ones (a unit of wires and gates only).
      puts $rpt "${kind}_wns none"
      puts $rpt "${kind}_tns 0.0"
      puts $rpt "${kind}_path none"
      continue
    }
    # A path end is valid only until the next search: read it first.
    set worst [lindex $paths 0]
    set wns [get_property $worst slack]
    set ends [path_ends $worst]
    set tns 0.0
    foreach path [find_timing_paths -corner $corner -path_delay $delay \
                    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set tns [expr {$tns + [get_property $path slack]}]
    }
    puts $rpt "${kind}_wns [format %.1f $wns]"
    puts $rpt "${kind}_tns [format %.1f $tns]"
    puts $rpt "${kind}_path $ends"
  }
  report_checks -corner $corner -path_delay max -group_path_count 5 -sort_by_slack \
    -fields {slew cap input_pins} -digits 1 > $::env(REPORTS_DIR)/hce_paths_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -sort_by_slack \
    -digits 1 >> $::env(REPORTS_DIR)/hce_paths_$corner.rpt
}
puts $rpt "section checks"
puts $rpt "max_slew_violations [sta::max_slew_violation_count]"
puts $rpt "max_cap_violations [sta::max_capacitance_violation_count]"
puts $rpt "end"
close $rpt
