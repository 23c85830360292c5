# Abacus-HCE timing constraints (ASAP7 units: picoseconds).
# eclk 400 MHz (2500 ps), aclk 500 MHz (2000 ps). The top level has ports aclk and eclk; a
# unit has clk_i, whose domain is named by HCE_UNIT_CLOCK (eclk by default).
# Port delays (maximum): an input arrives HCE_IN_DELAY_PCT % of its period after the edge and an
# output is needed HCE_OUT_DELAY_PCT % of the period before the next edge (defaults 30 and 70,
# the values of the top level and of every unit that syn/pnr/units.txt gives no other). A path
# that crosses a unit boundary uses (100 - out) % of the period in the driving unit and
# (100 - in) % in the receiving one, so the budgets of one flop-to-flop path add up to at most
# one period wherever out + in >= 100 at the boundary; a path from an input port straight to an
# output port has (100 - in - out) % of the period. Port delays (minimum): an input arrives
# 30 ps after the edge, the smallest clock-to-Q of an ASAP7 flop at BC (DFFHQNx1, 32.2 ps at the
# smallest slew and load of its table), for a neighbour flop with no logic or wire after it; an
# output's minimum is 0 (its receiving flop with no logic or wire before it). So hold is
# checked at every port, and a wire from an input straight to an output meets the 20 ps hold
# uncertainty through the driving flop's clock-to-Q.
# The two clocks are asynchronous: every crossing goes through the synchronizing common cells
# and is bounded by a max delay of one destination period (see below), not cut as a false path.

set eclk_period 2500
set aclk_period 2000
proc hce_env_pct {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    set pct $::env($name)
  } else {
    set pct $default
  }
  if {![string is double -strict $pct] || $pct < 0 || $pct > 100} {
    error "hce.sdc: $name = $pct is not a percentage"
  }
  return [expr {$pct / 100.0}]
}
set in_fraction [hce_env_pct HCE_IN_DELAY_PCT 30]
set in_min_ps 30
set out_fraction [hce_env_pct HCE_OUT_DELAY_PCT 70]
# Ports that differ: "glob=percent ..." (HCE_PORT_DELAY_PCT), the glob on the port's name
# without its bit index, the percent its input or output delay by its direction.
set port_fractions [list]
if {[info exists ::env(HCE_PORT_DELAY_PCT)]} {
  foreach item $::env(HCE_PORT_DELAY_PCT) {
    if {![regexp {^([^=]+)=([0-9.]+)$} $item -> glob pct] || $pct > 100} {
      error "hce.sdc: port delay $item is not glob=percent"
    }
    lappend port_fractions $glob [expr {$pct / 100.0}]
  }
}

# The port delays are taken from the clock's arrival at the clock pin of one register of that
# clock in the design (-reference_pin), so after clock-tree synthesis the neighbour's flop is
# clocked as the unit's own flops are (a balanced clock tree of the top level): an input's
# minimum is that flop's clock-to-Q, not that less the unit's clock insertion delay. With ideal
# clocks, or without a register of the clock, the delays are from the clock edge.
set ref_pins [dict create]
proc hce_ref_pin {clk} {
  if {![dict exists $::ref_pins $clk]} {
    set pins [all_registers -clock [get_clocks $clk] -clock_pins]
    dict set ::ref_pins $clk [expr {[llength $pins] > 0 ? [lindex $pins 0] : ""}]
  }
  return [dict get $::ref_pins $clk]
}

# Maximum and minimum delays of one port (or port list) in a clock domain.
proc hce_port_delay {ports clk period} {
  set ref [hce_ref_pin $clk]
  set ref_arg [expr {$ref eq "" ? [list] : [list -reference_pin $ref]}]
  foreach p $ports {
    set input [expr {[get_property $p direction] eq "input"}]
    set fraction [expr {$input ? $::in_fraction : $::out_fraction}]
    regsub {\[[0-9]+\]$} [get_full_name $p] "" base
    foreach {glob f} $::port_fractions {
      if {[string match $glob $base]} {
        set fraction $f
      }
    }
    if {$input} {
      set_input_delay -max [expr {$fraction * $period}] -clock $clk {*}$ref_arg $p
      set_input_delay -min $::in_min_ps -clock $clk {*}$ref_arg $p
    } else {
      set_output_delay -max [expr {$fraction * $period}] -clock $clk {*}$ref_arg $p
      set_output_delay -min 0 -clock $clk {*}$ref_arg $p
    }
  }
}
# Clock uncertainty: setup 2 % of the period (jitter and skew margin before the clock tree is
# built; kept after clock-tree synthesis as jitter and extraction margin). Hold 20 ps: a
# same-edge hold check sees no period jitter, and after clock-tree synthesis the skew is in the
# propagated clocks, so the hold margin covers extraction and on-chip variation only. The
# periods and port delays are not changed by this split.
proc hce_clock_uncertainty {name period} {
  set_clock_uncertainty -setup [expr {0.02 * $period}] [get_clocks $name]
  set_clock_uncertainty -hold 20 [get_clocks $name]
}

# A unit without a clock port (a combinational layout unit, such as the Keccak round) is timed
# against a virtual clock of its domain with the same port delays.
proc hce_constrain_clock {name port period} {
  set clk_port [get_ports -quiet $port]
  if {[llength $clk_port] > 0} {
    create_clock -name $name -period $period $clk_port
  } else {
    create_clock -name $name -period $period
  }
  hce_clock_uncertainty $name $period
  # A gated clock output (clk_o, the cluster's clock gate) is the clock of the flops it drives,
  # not data: a generated clock of the same period, no port delay.
  set gated_port [get_ports -quiet clk_o]
  if {[llength $clk_port] > 0 && [llength $gated_port] > 0} {
    create_generated_clock -name ${name}_gated -source $clk_port -divide_by 1 $gated_port
  }
  foreach p [concat [all_inputs] [all_outputs]] {
    set n [get_full_name $p]
    if {([llength $clk_port] == 0 || $n ne [get_full_name $clk_port]) && $n ne "clk_o"} {
      hce_port_delay $p $name $period
    }
  }
}

if {[llength [get_ports -quiet eclk]] > 0} {
  create_clock -name eclk -period $eclk_period [get_ports eclk]
  create_clock -name aclk -period $aclk_period [get_ports aclk]
  # Crossings: every path between the clocks starts at a flop of the source domain and ends
  # at a synchronizer's first flop, at a FIFO storage read or at a request/acknowledge data
  # register, each of which is used only after its Gray pointer or request has been
  # synchronized. Each must arrive within one period of the destination clock (which also
  # bounds the skew between the bits of a Gray pointer); hold is not checked across clocks.
  set_max_delay -ignore_clock_latency -from [get_clocks aclk] -to [get_clocks eclk] $eclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks eclk] -to [get_clocks aclk] $aclk_period
  set_false_path -hold -from [get_clocks aclk] -to [get_clocks eclk]
  set_false_path -hold -from [get_clocks eclk] -to [get_clocks aclk]
  hce_clock_uncertainty eclk $eclk_period
  hce_clock_uncertainty aclk $aclk_period
  # Top-level AXI, AXI4-Lite, key and interrupt ports are in the aclk domain.
  foreach p [concat [all_inputs] [all_outputs]] {
    set n [get_full_name $p]
    if {$n ne "eclk" && $n ne "aclk"} {
      hce_port_delay $p aclk $aclk_period
    }
  }
  # The life-cycle injection enable is asynchronous to both clocks: it enters only through the
  # two-flop synchronizers of hce_cdc (one per domain), so its hold is not checked (its setup
  # stays bounded by the port delay, so the synchronizers' first flops remain constrained).
  set async_ports [get_ports -quiet inj_en_i]
  if {[llength $async_ports] > 0} {
    set_false_path -hold -from $async_ports
  }
} elseif {[llength [get_ports -quiet eclk_i]] > 0 && [llength [get_ports -quiet aclk_i]] > 0} {
  # A layout unit with both clocks (the crossings, the reset block): crossings as at the top
  # level. Each port belongs to the domain its name gives: a_*, arst*, aresetn*, port_* to
  # aclk, e_*, erst*, eresetn* to eclk; a port of neither kind is an error, not left untimed.
  create_clock -name eclk -period $eclk_period [get_ports eclk_i]
  create_clock -name aclk -period $aclk_period [get_ports aclk_i]
  set_max_delay -ignore_clock_latency -from [get_clocks aclk] -to [get_clocks eclk] $eclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks eclk] -to [get_clocks aclk] $aclk_period
  set_false_path -hold -from [get_clocks aclk] -to [get_clocks eclk]
  set_false_path -hold -from [get_clocks eclk] -to [get_clocks aclk]
  hce_clock_uncertainty eclk $eclk_period
  hce_clock_uncertainty aclk $aclk_period
  foreach p [concat [all_inputs] [all_outputs]] {
    set n [get_full_name $p]
    if {$n eq "eclk_i" || $n eq "aclk_i"} {
      continue
    }
    if {[regexp {^(a_|arst|aresetn|port_)} $n]} {
      set clk aclk
      set period $aclk_period
    } elseif {[regexp {^(e_|erst|eresetn)} $n]} {
      set clk eclk
      set period $eclk_period
    } else {
      error "hce.sdc: port $n belongs to no clock domain"
    }
    hce_port_delay $p $clk $period
  }
} elseif {[llength [get_ports -quiet {wr_clk_i src_clk_i}]] > 0} {
  # A crossing cell laid out on its own (an asynchronous FIFO, a request/acknowledge
  # synchronizer): the write or source side runs on the clock HCE_UNIT_CLOCK names first
  # (a2e: aclk to eclk, e2a: eclk to aclk); wr_* and src_* ports belong to it, rd_* and dst_*
  # ports to the other clock. The crossing is bounded as at the top level.
  set a2e [expr {[info exists ::env(HCE_UNIT_CLOCK)] && $::env(HCE_UNIT_CLOCK) eq "a2e"}]
  if {[llength [get_ports -quiet wr_clk_i]] > 0} {
    set src_port wr_clk_i
    set dst_port rd_clk_i
  } else {
    set src_port src_clk_i
    set dst_port dst_clk_i
  }
  if {$a2e} {
    create_clock -name aclk -period $aclk_period [get_ports $src_port]
    create_clock -name eclk -period $eclk_period [get_ports $dst_port]
  } else {
    create_clock -name eclk -period $eclk_period [get_ports $src_port]
    create_clock -name aclk -period $aclk_period [get_ports $dst_port]
  }
  set_max_delay -ignore_clock_latency -from [get_clocks aclk] -to [get_clocks eclk] $eclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks eclk] -to [get_clocks aclk] $aclk_period
  set_false_path -hold -from [get_clocks aclk] -to [get_clocks eclk]
  set_false_path -hold -from [get_clocks eclk] -to [get_clocks aclk]
  hce_clock_uncertainty eclk $eclk_period
  hce_clock_uncertainty aclk $aclk_period
  foreach p [concat [all_inputs] [all_outputs]] {
    set n [get_full_name $p]
    if {$n eq $src_port || $n eq $dst_port} {
      continue
    }
    if {[regexp {^(wr_|src_)} $n]} {
      set src 1
    } elseif {[regexp {^(rd_|dst_)} $n]} {
      set src 0
    } else {
      error "hce.sdc: port $n belongs to neither side of the crossing"
    }
    if {$src == $a2e} {
      set clk aclk
      set period $aclk_period
    } else {
      set clk eclk
      set period $eclk_period
    }
    hce_port_delay $p $clk $period
  }
} else {
  if {[info exists ::env(HCE_UNIT_CLOCK)] && $::env(HCE_UNIT_CLOCK) eq "aclk"} {
    hce_constrain_clock aclk clk_i $aclk_period
  } else {
    hce_constrain_clock eclk clk_i $eclk_period
  }
}
