# Yosys synthesis of one Abacus-HCE unit (or the top) for ASAP7 at the slow corner.
# Steps as in the reference OpenROAD flow with SYNTH_HDL_FRONTEND = slang and
# SYNTH_ARGS = -noabc: slang elaboration, coarse synthesis without ABC and with Kogge-Stone
# carry look-ahead, flop mapping to the sequential library, ABC speed mapping for the clock
# period, tie cells. Inputs (environment): SYN_TOP, SYN_FILELISTS (.f files), SYN_OUT_DIR,
# SYN_LIBS (liberty files), SYN_DFF_LIB, SYN_PERIOD_PS. Called by syn/synth_unit.sh.
# Optional (top level): SYN_RAM_MACROS=1 keeps every hce_tech_ram_1p/2p instance as a black-box
# macro of its WIDTH and DEPTH (liberty stub written to SYN_OUT_DIR/ram); SYN_KEEP_MODULES lists
# the modules kept as hierarchy (each synthesized on its own, for a per-unit cell count).
# SYN_ABC_ECLK and SYN_ABC_ACLK are the selections ABC maps for SYN_ECLK_PERIOD_PS and
# SYN_PERIOD_PS. SYN_STAGE splits the run so that ABC can map parts of the design in parallel:
# front (up to ABC, writes front.il), abc (maps the two selections of front.il, writes the
# mapped modules to SYN_ABC_OUT), back (front.il with the SYN_ABC_PARTS files, then the rest);
# all (default) runs everything in one process.
yosys -import

set top $::env(SYN_TOP)
set out_dir $::env(SYN_OUT_DIR)
set flow $::env(FLOW_HOME)
set scripts $flow/scripts
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Standard cells as black boxes, so that checks know their port directions.
foreach lib $::env(SYN_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set ram_macros [env_or SYN_RAM_MACROS 0]
set keep_modules [env_or SYN_KEEP_MODULES {}]
set stage [env_or SYN_STAGE all]
set lib_args [list]
foreach lib $::env(SYN_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

if {$stage in {all front}} {

  set slang_args [list -D SYNTHESIS --ignore-assertions --top $top]
  if {$ram_macros || [llength $keep_modules] > 0} {
    lappend slang_args --keep-hierarchy
  }
  if {$ram_macros} {
    lappend slang_args --blackboxed-module hce_tech_ram_1p --blackboxed-module hce_tech_ram_2p
  }
  foreach f $::env(SYN_FILELISTS) {
    lappend slang_args -F $f
  }
  read_slang {*}$slang_args

  # RAM macros: one liberty cell per kind and size, named hce_tech_ram_<kind>_<depth>x<width> as
  # the platform's fakeram macros are. Timing as the ASAP7 fakeram/fakeregfile models: 218 ps
  # clock to read data, 50 ps setup and hold on every input, 5 fF per input, 25 fF clock pin,
  # 157 ps minimum period; area 0.042 um2 per bit (the fakeram7 density).
  proc hce_ram_liberty {path name kind width depth} {
    set aw [expr {$depth > 1 ? int(ceil(log($depth) / log(2))) : 1}]
    if {(1 << $aw) < $depth} { incr aw }
    set f [open $path w]
    puts $f "library ($name) {
    delay_model : table_lookup;
    time_unit : \"1ps\";
    voltage_unit : \"1V\";
    current_unit : \"1mA\";
    leakage_power_unit : \"1nW\";
    capacitive_load_unit (1, ff);
    pulling_resistance_unit : \"1kohm\";
    nom_process : 1;
    nom_temperature : 25;
    nom_voltage : 0.7;
    input_threshold_pct_rise : 50;
    input_threshold_pct_fall : 50;
    output_threshold_pct_rise : 50;
    output_threshold_pct_fall : 50;
    slew_lower_threshold_pct_rise : 20;
    slew_upper_threshold_pct_rise : 80;
    slew_lower_threshold_pct_fall : 20;
    slew_upper_threshold_pct_fall : 80;
    slew_derate_from_library : 1;
    lu_table_template (${name}_slew) {
      variable_1 : total_output_net_capacitance;
      index_1 (\"5, 500\");
    }
    type (${name}_data) {
      base_type : array; data_type : bit; bit_width : $width;
      bit_from : [expr {$width - 1}]; bit_to : 0; downto : true;
    }
    type (${name}_addr) {
      base_type : array; data_type : bit; bit_width : $aw;
      bit_from : [expr {$aw - 1}]; bit_to : 0; downto : true;
    }
    cell ($name) {
      area : [format %.3f [expr {0.042 * $width * $depth}]];
      interface_timing : true;
      dont_use : true;
      pin (clk_i) {
        direction : input; capacitance : 25; clock : true; min_period : 157;
      }"
    set constraint "      timing () {
          related_pin : \"clk_i\"; timing_type : setup_rising;
          rise_constraint (scalar) { values (\"50\"); }
          fall_constraint (scalar) { values (\"50\"); }
        }
        timing () {
          related_pin : \"clk_i\"; timing_type : hold_rising;
          rise_constraint (scalar) { values (\"50\"); }
          fall_constraint (scalar) { values (\"50\"); }
        }"
    if {$kind eq "1p"} {
      set inputs [list req_i {} we_i {} addr_i addr wdata_i data]
      set output rdata_o
    } else {
      set inputs [list wr_en_i {} wr_addr_i addr wr_data_i data rd_en_i {} rd_addr_i addr]
      set output rd_data_o
    }
    foreach {pin type} $inputs {
      if {$type eq ""} {
        puts $f "    pin ($pin) {\n      direction : input; capacitance : 5;\n$constraint\n    }"
      } else {
        puts $f "    bus ($pin) {\n      bus_type : ${name}_$type; direction : input;\
          capacitance : 5;\n$constraint\n    }"
      }
    }
    puts $f "    bus ($output) {
        bus_type : ${name}_data; direction : output; max_capacitance : 500;
        timing () {
          related_pin : \"clk_i\"; timing_type : rising_edge; timing_sense : non_unate;
          cell_rise (scalar) { values (\"218\"); }
          cell_fall (scalar) { values (\"218\"); }
          rise_transition (${name}_slew) { values (\"9, 227\"); }
          fall_transition (${name}_slew) { values (\"9, 227\"); }
        }
      }
    }
  }"
    close $f
  }

  set ram_libs [list]
  if {$ram_macros} {
    file mkdir $out_dir/ram
    foreach old [glob -nocomplain $out_dir/ram/*.lib] {
      file delete $old
    }
    tee -q -o $out_dir/ram/cells.il dump t:hce_tech_ram_1p t:hce_tech_ram_2p
    set fh [open $out_dir/ram/cells.il r]
    set sizes [dict create]
    set kind ""
    set width 0
    while {[gets $fh line] >= 0} {
      if {[regexp {^\s*cell \\hce_tech_ram_(1p|2p) } $line -> k]} {
        set kind $k
      } elseif {$kind ne "" && [regexp {^\s*parameter \\WIDTH (\d+)} $line -> w]} {
        set width $w
      } elseif {$kind ne "" && [regexp {^\s*parameter \\DEPTH (\d+)} $line -> d]} {
        dict incr sizes "$kind $width $d"
      } elseif {[regexp {^\s*end\s*$} $line]} {
        set kind ""
      }
    }
    close $fh
    set ram_rpt [open $out_dir/ram/macros.rpt w]
    dict for {size count} $sizes {
      lassign $size k w d
      set name hce_tech_ram_${k}_${d}x${w}
      set lib $out_dir/ram/$name.lib
      hce_ram_liberty $lib $name $k $w $d
      read_liberty -overwrite -setattr liberty_cell -lib $lib
      lappend ram_libs $lib
      chtype -set $name t:hce_tech_ram_$k r:WIDTH=$w %i r:DEPTH=$d %i
      setparam -unset WIDTH -unset DEPTH -unset ADDR_W t:$name
      puts $ram_rpt "$count $name"
    }
    close $ram_rpt
    select -assert-none t:hce_tech_ram_1p t:hce_tech_ram_2p
  }
  hierarchy -check -top $top
  foreach m $keep_modules {
    setattr -mod -set keep_hierarchy 1 $m
  }

  set synth_args [list -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v]
  synth -flatten -top $top -run :fine {*}$synth_args
  synth -top $top -run fine: {*}$synth_args
  opt -purge
  techmap -map $flow/platforms/asap7/yoSys/cells_latch_R.v
  # Name every flop after its register before mapping: a flop with an inverted output (the
  # asynchronous-reset cells) drives no named net afterwards, and timing reports would show it
  # by number only.
  yosys rename -wire
  dfflibmap -liberty $::env(SYN_DFF_LIB) {*}$dont_use_args
  opt
  setundef -zero
  if {$stage eq "front"} {
    write_rtlil $out_dir/front.il
    exit
  }
}
if {$stage ne "all"} {
  read_rtlil $out_dir/front.il
}

if {$stage in {all abc}} {
  set constr [open $out_dir/abc.constr w]
  puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $constr "set_load 3.898"
  close $constr
  set abc_args [list -script $scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
    -constr $out_dir/abc.constr]
  # Two clock domains: each kept module is mapped for the period of its own clock.
  set abc_eclk [env_or SYN_ABC_ECLK {}]
  set abc_aclk [env_or SYN_ABC_ACLK [expr {[llength $abc_eclk] ? {} : {*}}]]
  if {[llength $abc_eclk] > 0} {
    abc {*}$abc_args -D $::env(SYN_ECLK_PERIOD_PS) {*}$abc_eclk
  }
  if {[llength $abc_aclk] > 0} {
    abc {*}$abc_args -D $::env(SYN_PERIOD_PS) {*}$abc_aclk
  }
  if {$stage eq "abc"} {
    select {*}$abc_eclk {*}$abc_aclk
    write_rtlil -selected $::env(SYN_ABC_OUT)
    exit
  }
}
if {$stage eq "back"} {
  foreach part $::env(SYN_ABC_PARTS) {
    read_rtlil -overwrite $part
  }
  hierarchy -check -top $top
}

splitnets
opt_clean -purge
# Name each cell after the net it drives, so timing reports show register names.
yosys rename -wire
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -o $out_dir/check.rpt check
foreach lib [lsort [glob -nocomplain $out_dir/ram/*.lib]] {
  lappend lib_args -liberty $lib
}
tee -o $out_dir/stat.rpt stat {*}$lib_args -top $top
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
