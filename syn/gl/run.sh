#!/usr/bin/env bash
# Gate-level netlist of the Secure-boot top level and its simulation views:
#   syn/gl/run.sh OUT_DIR
# OUT_DIR/hce_top_gl.v  : Yosys netlist of ASAP7 cells and RAM macros (syn/gl/gl_synth.tcl)
# OUT_DIR/hce_top_vl.v  : the same netlist with every cell replaced by its liberty function
#                         and flattened, for Verilator (macros stay instances of their models)
# The netlist is rebuilt only when a source is newer. Needs FLOW_HOME, yosys and slang.
set -euo pipefail
out=${1:?usage: run.sh OUT_DIR}
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$out/lib"
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for l in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
         SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$nldm/asap7sc7p5t_$l.lib
  dst=$out/lib/asap7sc7p5t_$l.lib
  [ -f "$dst" ] || { if [ -f "$src.gz" ]; then gunzip -c "$src.gz" > "$dst"; else cp "$src" "$dst"; fi; }
  libs="$libs $dst"
done
macro_libs=""
for m in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x21 fakeram7_64x25 \
         fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
         fakeram7_256x256 fakeram7_2048x39; do
  macro_libs="$macro_libs $nldm/$m.lib"
done
expand() {
  local f dir a b
  f=$(realpath "$1")
  [ "$f" = "$root/rtl/tech/tech.f" ] && f=$root/rtl/tech/asap7/tech.f
  dir=$(dirname "$f")
  while read -r a b; do
    case $a in
      '' | '#'*) ;;
      -F) expand "$dir/$b" ;;
      -G*) echo "$a" ;;
      *) realpath "$dir/$a" ;;
    esac
  done < "$f"
}
all=$( (expand "$root/rtl/hce.f"; expand "$root/rtl/cfg/secure_boot.f") | awk '!seen[$0]++')
files=$(grep -v '^-G' <<< "$all" | tr '\n' ' ')
params=$(grep '^-G' <<< "$all" | tr '\n' ' ')
if [ ! -s "$out/hce_top_gl.v" ] ||
  [ -n "$(find $files "$root/syn/gl/gl_synth.tcl" -newer "$out/hce_top_gl.v")" ]; then
  rm -f "$out/hce_top_gl.v" "$out/hce_top_vl.v"
  echo "gl: synthesizing the Secure-boot top level (log $out/yosys.log)"
  GL_OUT=$out GL_LIBS="${libs# }" GL_DFF_LIB=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    GL_MACRO_LIBS="${macro_libs# }" GL_FILES="$files" GL_PARAMS="$params" TMPDIR=/tmp \
    yosys -q -l "$out/yosys.log" -c "$root/syn/gl/gl_synth.tcl" > /dev/null
fi
if [ ! -s "$out/hce_top_vl.v" ] || [ "$out/hce_top_gl.v" -nt "$out/hce_top_vl.v" ]; then
  echo "gl: writing the Verilator view (log $out/yosys_vl.log)"
  read_libs=""
  for l in $libs; do read_libs="$read_libs read_liberty -ignore_miss_func $l;"; done
  for l in $macro_libs; do read_libs="$read_libs read_liberty -lib $l;"; done
  # The clock gate's liberty has no function, so its model is read from the simulation models.
  yosys -q -l "$out/yosys_vl.log" -p "$read_libs \
    read_verilog -sv $root/rtl/tech/asap7/model/ICGx1_ASAP7_75t_R.sv; \
    read_verilog $out/hce_top_gl.v; \
    hierarchy -check -top hce_top; flatten; opt_clean; \
    write_verilog -noattr $out/hce_top_vl.v" > /dev/null
fi
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ { n = $1 } END { print n }' "$out/stat.rpt")
echo "gl: $out/hce_top_gl.v, $cells cells"
