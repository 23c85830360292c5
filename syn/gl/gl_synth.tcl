# Gate-level netlist of the whole Secure-boot top level for the gate-level checks (make
# gl-smoke, make gl-xcheck), written by syn/gl/run.sh. Steps as syn/synth.tcl (slang front end,
# coarse synthesis without ABC, Kogge-Stone carry look-ahead, flops from the sequential
# library, ABC mapping for aclk 2,000 ps, tie cells), flattened, with the ASAP7 RAM wrappers
# (rtl/tech/asap7): their fakeregfile and fakeram7 macros stay black boxes (the simulations
# use the macro models of rtl/tech/asap7/model). Inputs (environment): GL_OUT (folder),
# GL_LIBS (standard-cell liberty files), GL_DFF_LIB, GL_MACRO_LIBS, GL_FILES (sources),
# GL_PARAMS (top-level -G arguments).
yosys -import
set out $::env(GL_OUT)
set flow $::env(FLOW_HOME)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
foreach lib [concat $::env(GL_LIBS) $::env(GL_MACRO_LIBS)] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
set slang_args [list -D SYNTHESIS --ignore-assertions --top hce_top]
foreach p $::env(GL_PARAMS) {
  lappend slang_args $p
}
foreach m [list fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x21 \
             fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39] {
  lappend slang_args --blackboxed-module $m
}
read_slang {*}$slang_args {*}$::env(GL_FILES)
setattr -unset init
hierarchy -check -top hce_top
set synth_args [list -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v]
synth -flatten -top hce_top -run :fine {*}$synth_args
synth -top hce_top -run fine: {*}$synth_args
opt -purge
techmap -map $flow/platforms/asap7/yoSys/cells_latch_R.v
yosys rename -wire
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $::env(GL_DFF_LIB) {*}$dont_use_args
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set lib_args [list]
foreach lib $::env(GL_LIBS) {
  lappend lib_args -liberty $lib
}
abc -script $flow/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
  -constr $out/abc.constr -D 2000
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped
tee -o $out/stat.rpt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/hce_top_gl.v
