# OpenSTA timing of the whole Secure-boot top level assembled from its layout units (make
# pnr-sta), at the slow (WC) and fast (BC) corners of the flow's libraries. Reads the netlist
# that syn/pnr/assemble_netlist.py wrote (HCE_STA_DIR/assembly.tcl: the glue netlist, one
# netlist per layout unit instance, the SPEF of each routed instance), the liberty files of
# each corner (WC_LIB_FILES, BC_LIB_FILES: the flow's lists, RAM macros included) and
# syn/hce.sdc (its top-level branch: aclk and eclk on the top ports, every other port in the
# aclk domain). Clocks are propagated: a routed unit carries its own clock tree, glue wires are
# ideal (no parasitics, no top-level clock tree). Writes HCE_STA_DIR/hce_sta.rpt (read by
# syn/pnr/report.py: "key value" lines in sections, "end" last) and the worst paths per corner
# to HCE_STA_DIR/hce_paths_<corner>.rpt. Exits non-zero, with no report, on a missing input,
# a link error, a routed unit instance whose nets are not annotated from its SPEF, a clock that
# does not pass a cluster's clock gate, a constraint problem (unclocked register, unconstrained
# endpoint, port without delay, combinational loop) or any error of a step.
proc hce_fail {msg} {
  puts stderr "assemble_sta.tcl: $msg"
  exit 1
}

proc hce_path_ends {path} {
  set s [get_full_name [get_property $path startpoint]]
  set e [get_full_name [get_property $path endpoint]]
  return "$s -> $e"
}

# Every leaf driver of a routed unit instance must have parasitics, except the drivers of the
# unit's own port nets: in the assembled netlist such a net continues in the glue, whose wires
# are ideal, so it is no longer the net of the unit's SPEF.
proc hce_check_annotation {dir spefs} {
  set file $dir/annotation.rpt
  sta::redirect_file_begin $file
  set failed [catch {report_parasitic_annotation -report_unannotated} msg]
  sta::redirect_file_end
  if {$failed} {
    hce_fail "report_parasitic_annotation: $msg"
  }
  set ports [dict create]
  foreach item $spefs {
    set path [lindex $item 0]
    set inst [sta::find_instance $path]
    if {$inst eq "NULL" || $inst eq ""} {
      hce_fail "no instance $path for its SPEF"
    }
    foreach pin [get_pins -of_objects $inst] {
      dict set ports [get_full_name $pin] 1
    }
  }
  set bad [list]
  set allowed 0
  set unconnected 0
  set fh [open $file r]
  set listing 0
  while {[gets $fh line] >= 0} {
    if {[regexp {^Found \d+ (partially )?unannotated drivers} $line]} {
      set listing 1
      continue
    }
    set name [string trim $line]
    if {!$listing || $name eq ""} {
      continue
    }
    set plain [string map {\\ {}} $name]
    set owner ""
    foreach item $spefs {
      set path [lindex $item 0]
      if {[string first "$path/" $plain] == 0} {
        set owner $path
      }
    }
    if {$owner eq ""} {
      continue
    }
    set pin [get_pins -quiet $name]
    if {[llength $pin] != 1} {
      hce_fail "can't find the unannotated driver $name ($file)"
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq "" || $net eq "NULL"} {
      # An output pin without a net: no wire to annotate.
      incr unconnected
    } elseif {[llength $net] == 1 && [dict exists $ports [get_full_name $net]]} {
      incr allowed
    } else {
      lappend bad $plain
    }
  }
  close $fh
  if {[llength $bad] > 0} {
    hce_fail "[llength $bad] drivers in routed unit instances without parasitics, e.g.\
      [lrange $bad 0 4] (see $file)"
  }
  puts "assemble_sta.tcl: unannotated drivers in routed instances: $allowed on port nets,\
    $unconnected without a net"
  return $allowed
}

if {[catch {
  foreach name {HCE_STA_DIR WC_LIB_FILES BC_LIB_FILES} {
    if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
      hce_fail "$name is not set"
    }
  }
  set dir $::env(HCE_STA_DIR)
  set corners {WC BC}
  set rpt_path $dir/hce_sta.rpt
  file delete -force $rpt_path $rpt_path.tmp
  foreach corner $corners {
    file delete -force $dir/hce_paths_$corner.rpt
  }
  if {![file isfile $dir/assembly.tcl]} {
    hce_fail "$dir/assembly.tcl missing (syn/pnr/assemble_netlist.py writes it)"
  }
  source $dir/assembly.tcl
  foreach var {hce_netlists hce_spef hce_clock_gates hce_units_summary} {
    if {![info exists $var]} {
      hce_fail "$dir/assembly.tcl does not set $var"
    }
  }
  set sdc [file join [file dirname [file normalize [info script]]] .. hce.sdc]

  define_corners {*}$corners
  foreach corner $corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      if {![file isfile $lib]} {
        hce_fail "missing liberty $lib"
      }
      read_liberty -corner $corner $lib
    }
  }
  foreach v $hce_netlists {
    if {![file isfile $v]} {
      hce_fail "missing netlist $v"
    }
    read_verilog $v
  }
  # A cell or module that no library or netlist defines is an error, not a black box.
  if {![link_design -no_black_boxes hce_top]} {
    hce_fail "link_design hce_top failed"
  }
  set leaves [sta::network_leaf_instance_count]
  puts "assemble_sta.tcl: linked, $leaves cells"
  read_sdc $sdc
  set_propagated_clock [all_clocks]
  foreach item $hce_spef {
    lassign $item path spef unit
    if {![file isfile $spef]} {
      hce_fail "missing SPEF $spef of $unit"
    }
    # One extraction (the flow's OpenRCX corner) for both corners, as in the unit's sign-off.
    # Any warning (a net, pin or instance of the SPEF not in the netlist: a SPEF of another
    # layout than the netlist's) fails.
    sta::redirect_string_begin
    set failed [catch {read_spef -path $path $spef} ok]
    set msgs [sta::redirect_string_end]
    puts -nonewline $msgs
    if {$failed || !$ok || [regexp -line {^(Warning|Error)} $msgs]} {
      set first [lindex [split [string trim $msgs] \n] 0]
      hce_fail "read_spef -path $path $spef failed: [expr {$failed ? $ok : $first}]"
    }
  }
  set port_drivers [hce_check_annotation $dir $hce_spef]
  puts "assemble_sta.tcl: parasitics of [llength $hce_spef] routed instances read"

  # The cluster clock passes the clock gate unit (an ICG cell): its gated clock must carry
  # eclk, else every flop behind it would be unclocked.
  foreach gate $hce_clock_gates {
    set icgs [list]
    foreach cell [get_cells -hierarchical -filter "ref_name =~ ICG*"] {
      if {[string first "$gate/" [get_full_name $cell]] == 0} {
        lappend icgs $cell
      }
    }
    if {[llength $icgs] == 0} {
      hce_fail "no ICG cell in the clock gate $gate"
    }
    foreach icg $icgs {
      set names [list]
      foreach pin [get_pins -of_objects $icg] {
        if {[get_property $pin direction] eq "output"} {
          foreach clk [get_property $pin clocks] {
            lappend names [get_name $clk]
          }
        }
      }
      if {[lsearch -exact $names eclk] < 0} {
        hce_fail "the clock gate [get_full_name $icg] passes no eclk (clocks: $names)"
      }
    }
  }

  puts "assemble_sta.tcl: eclk passes the clock gates $hce_clock_gates"
  # Constraint check: unclocked registers, unconstrained endpoints, ports without delays,
  # combinational loops; anything listed fails.
  set check $dir/check_setup.rpt
  sta::redirect_file_begin $check
  set failed [catch {check_setup -verbose -no_input_delay -no_output_delay -multiple_clock \
                       -no_clock -unconstrained_endpoints -loops -generated_clocks} msg]
  sta::redirect_file_end
  if {$failed} {
    hce_fail "check_setup: $msg"
  }
  if {[file size $check] > 0} {
    set fh [open $check r]
    set text [read $fh]
    close $fh
    hce_fail "constraint check found problems (see $check):\n[string range $text 0 2000]"
  }

  set rpt [open $rpt_path.tmp w]
  puts $rpt "section summary"
  puts $rpt "units $hce_units_summary"
  foreach corner $corners {
    puts $rpt "section timing $corner"
    foreach {kind delay} {setup max hold min} {
      set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack \
                   -group_path_count 1]
      if {[llength $paths] == 0} {
        hce_fail "no $kind path at $corner"
      }
      # A path end is valid only until the next search: read it first.
      set worst [lindex $paths 0]
      set wns [get_property $worst slack]
      set ends [hce_path_ends $worst]
      # TNS: the worst slack of every violating endpoint, added up.
      set tns [sta::total_negative_slack -corner $corner -$delay]
      puts $rpt "${kind}_wns [format %.1f $wns]"
      puts $rpt "${kind}_tns [format %.1f $tns]"
      puts $rpt "${kind}_path $ends"
    }
    report_checks -scenes $corner -path_delay max -group_path_count 5 -sort_by_slack \
      -format full_clock_expanded -fields {slew cap input_pins} -digits 1 \
      > $dir/hce_paths_$corner.rpt
    report_checks -scenes $corner -path_delay min -group_path_count 5 -sort_by_slack \
      -format full_clock_expanded -digits 1 >> $dir/hce_paths_$corner.rpt
  }
  puts $rpt "end"
  close $rpt
  file rename -force $rpt_path.tmp $rpt_path
  puts "assemble_sta.tcl: $leaves cells, [llength $hce_spef] routed instances annotated\
    ($port_drivers port-net drivers left to the glue's ideal wires); $rpt_path"
} err]} {
  puts stderr $::errorInfo
  hce_fail "$err"
}
exit 0
