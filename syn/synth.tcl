# Yosys synthesis of one Abacus-HCE unit (or the top) for ASAP7 at the slow corner.
# Steps as in the reference OpenROAD flow with SYNTH_HDL_FRONTEND = slang and
# SYNTH_ARGS = -noabc: slang elaboration, coarse synthesis without ABC and with Kogge-Stone
# carry look-ahead, flop mapping to the sequential library, ABC speed mapping for the clock
# period, tie cells. Inputs (environment): SYN_TOP, SYN_FILELISTS (.f files), SYN_OUT_DIR,
# SYN_LIBS (liberty files), SYN_DFF_LIB, SYN_PERIOD_PS. Called by syn/synth_unit.sh.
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

set slang_args [list -D SYNTHESIS --ignore-assertions --top $top]
foreach f $::env(SYN_FILELISTS) {
  lappend slang_args -F $f
}
read_slang {*}$slang_args
hierarchy -check -top $top

set lib_args [list]
foreach lib $::env(SYN_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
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

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
  -constr $out_dir/abc.constr -D $::env(SYN_PERIOD_PS)

splitnets
opt_clean -purge
# Name each cell after the net it drives, so timing reports show register names.
yosys rename -wire
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -o $out_dir/check.rpt check
tee -o $out_dir/stat.rpt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
