#!/usr/bin/env bash
# Synthesize and time one unit: syn/synth_unit.sh TOP FILELIST [CLOCK]
#   TOP      : module name, e.g. hce_core
#   FILELIST : the unit's .f file, e.g. rtl/core/core.f, or several separated by commas
#              (package and common cells are added)
#   CLOCK    : eclk (default) or aclk, the domain of the unit's clk_i
# Needs FLOW_HOME (the OpenROAD flow with the ASAP7 platform), yosys and sta on PATH.
# Writes the netlist and reports to BUILD_DIR (default build/syn/TOP) and prints the cell
# count, WNS, TNS, the worst setup path (startpoint, endpoint, slack) and the worst hold slack.
# Exits non-zero when a report is missing or empty, or on negative setup or hold slack.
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
reports="$top.v check.rpt stat.rpt summary.rpt timing_max.rpt timing_endpoints.rpt timing_min.rpt"
# Reports of an earlier run must not stand in for a failed one.
for r in $reports; do rm -f "$out/$r"; done
yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl"
sta -no_init -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1
fail() {
  echo "synth_unit.sh: $top: $*" >&2
  exit 1
}
for r in $reports; do
  [ -s "$out/$r" ] || fail "report $out/$r missing or empty"
done
if grep -E "^Error" "$out/sta.log" > /dev/null; then
  fail "OpenSTA reported an error (see $out/sta.log)"
fi
value() { awk -v k="$1" 'index($0, k) == 1 { print $NF; exit }' "$out/summary.rpt"; }
tns=$(value "tns max")
wns=$(value "wns max")
setup=$(value "worst slack max")
hold=$(value "worst slack min")
cells=$(awk '$NF == "cells" { print $1; exit }' "$out/stat.rpt")
flops=$(awk '$NF ~ /^(DFF|DHL|DLL|SDF|ICG)/ { n += $1 } END { print n + 0 }' "$out/stat.rpt")
area=$(awk '/Chip area/ { print $NF; exit }' "$out/stat.rpt")
# First path of timing_max.rpt: the worst setup path (cell-type suffixes dropped from names).
path_field() {
  awk -v k="$1" 'index($0, k) == 1 { print $2; exit }' "$out/timing_max.rpt" |
    sed -E 's/(\\\\[A-Za-z0-9_]+|\$_[A-Z0-9_]+_)$//'
}
start=$(path_field "Startpoint:")
end=$(path_field "Endpoint:")
path_slack=$(awk '/slack \((MET|VIOLATED)\)/ { print $1; exit }' "$out/timing_max.rpt")
for v in tns wns setup hold cells area start end path_slack; do
  [ -n "${!v}" ] || fail "no $v in the reports of $out"
done
echo "synth_unit.sh: $top, $clock $period ps, ASAP7 RVT slow corner, before placement"
echo "  cells      : $cells ($flops flops), area $area um2"
echo "  setup      : WNS $wns ps, TNS $tns ps, worst slack $setup ps"
echo "  worst path : $start -> $end, slack $path_slack ps"
echo "  hold       : worst slack $hold ps"
echo "  reports    : $out"
# Negative setup or hold slack fails the run.
if grep -E "^worst slack (max|min) -" "$out/summary.rpt" > /dev/null; then
  fail "misses timing (see $out/timing_max.rpt)"
fi
