#!/usr/bin/env bash
# Synthesize and time one unit: syn/synth_unit.sh TOP FILELIST [CLOCK]
#   TOP      : module name, e.g. hce_core
#   FILELIST : the unit's .f file, e.g. rtl/core/core.f, or several separated by commas
#              (package and common cells are added)
#   CLOCK    : eclk (default) or aclk, the domain of the unit's clk_i
# Needs FLOW_HOME (the OpenROAD flow with the ASAP7 platform), yosys and sta on PATH.
# Writes the netlist and reports to BUILD_DIR (default build/syn/TOP).
set -euo pipefail
top=${1:?usage: synth_unit.sh TOP FILELIST [eclk|aclk]}
filelist=${2:?usage: synth_unit.sh TOP FILELIST [eclk|aclk]}
clock=${3:-eclk}
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build/syn/$top}
mkdir -p "$out/lib"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for l in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
         SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$nldm/asap7sc7p5t_$l.lib
  dst=$out/lib/asap7sc7p5t_$l.lib
  if [ -f "$src.gz" ]; then gunzip -c "$src.gz" > "$dst"; else cp "$src" "$dst"; fi
  libs="$libs $dst"
done
if [ "$clock" = aclk ]; then period=2000; else period=2500; fi
export SYN_TOP=$top SYN_OUT_DIR=$out SYN_LIBS="${libs# }" SYN_PERIOD_PS=$period
export SYN_DFF_LIB=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib HCE_UNIT_CLOCK=$clock
unit_f=""
IFS=, read -ra unit_lists <<< "$filelist"
for f in "${unit_lists[@]}"; do
  case $f in
    /*) unit_f="$unit_f $f" ;;
    *) unit_f="$unit_f $root/$f" ;;
  esac
done
export SYN_FILELISTS="$root/rtl/pkg/pkg.f $root/rtl/tech/tech.f $root/rtl/common/common.f$unit_f"
yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl"
sta -no_init -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1
grep -E "^(tns|wns|worst slack)" "$out/summary.rpt"
# Negative setup or hold slack fails the run.
if grep -E "^worst slack (max|min) -" "$out/summary.rpt" > /dev/null; then
  echo "synth_unit.sh: $top misses timing (see $out/timing_max.rpt)" >&2
  exit 1
fi
