#!/usr/bin/env bash
# Synthesize and time one unit: syn/synth_unit.sh TOP FILELIST [CLOCK]
#   TOP      : module name, e.g. hce_core
#   FILELIST : the unit's .f file, e.g. rtl/core/core.f, or several separated by commas
#              (package and common cells are added, except for CLOCK top)
#   CLOCK    : eclk (default) or aclk, the domain of the unit's clk_i; top for hce_top with
#              both clocks: RAM wrappers kept as macros, each unit kept as its own module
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
if [ "$clock" = eclk ]; then period=2500; else period=2000; fi
export SYN_TOP=$top SYN_OUT_DIR=$out SYN_LIBS="${libs# }" SYN_PERIOD_PS=$period
if [ "$clock" = top ]; then
  # Units kept as hierarchy (one cell count each; boundaries are not optimized across); those
  # of the engine domain are mapped by ABC for the eclk period, the rest for aclk.
  eclk_mods='hce_cluster$* hce_dispatcher$* hce_ctx_store$* hce_key_store$* hce_eng_regs$*
    hce_out_arb$* hce_rdcmd_arb$* hce_ras_evt_arb$*'
  aclk_mods='hce_qm$* hce_rdma$* hce_wdma$* hce_cplw$* hce_axi_mux$* hce_csr$*
    hce_eng_cmd_mux$* hce_cdc$* hce_reset$*'
  export SYN_RAM_MACROS=1 SYN_ECLK_PERIOD_PS=2500
  set -f
  SYN_KEEP_MODULES=$(echo $eclk_mods $aclk_mods)
  # ABC maps in two processes: (a) every cluster but cluster 3, (b) cluster 3 and the other
  # engine units for eclk, everything else (aclk units, crossings, top glue) for aclk.
  abc_a_eclk='hce_cluster$* hce_cluster$*gen_cluster?3?* %d'
  abc_b_eclk="hce_cluster\$*gen_cluster?3?* $(echo $eclk_mods | sed 's/hce_cluster[$][*] //')"
  abc_b_aclk="* $(for m in $eclk_mods; do printf '%s %%d ' "$m"; done)"
  set +f
  export SYN_KEEP_MODULES
fi
export SYN_DFF_LIB=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib HCE_UNIT_CLOCK=$clock
unit_f=""
IFS=, read -ra unit_lists <<< "$filelist"
for f in "${unit_lists[@]}"; do
  case $f in
    /*) unit_f="$unit_f $f" ;;
    *) unit_f="$unit_f $root/$f" ;;
  esac
done
# The technology cells: the ASAP7 clock gate (the library's integrated clock-gating cell) and
# the generic RAM wrappers (flops, or black-box macros with SYN_RAM_MACROS=1).
tech_f=$root/rtl/tech/asap7/synth.f
if [ "$clock" = top ]; then
  # rtl/hce.f with its generic technology list replaced (absolute paths, in the build folder).
  unit_f=${unit_f//$root\/rtl\/hce.f/$out\/hce.f}
  sed -e "s#^-F tech/tech.f#-F $tech_f#" -e "s#^-F \([a-z]\)#-F $root/rtl/\1#" \
    "$root/rtl/hce.f" > "$out/hce.f"
  export SYN_FILELISTS="${unit_f# }"
else
  export SYN_FILELISTS="$root/rtl/pkg/pkg.f $tech_f $root/rtl/common/common.f$unit_f"
fi
reports="$top.v check.rpt stat.rpt summary.rpt timing_max.rpt timing_endpoints.rpt timing_min.rpt"
if [ "$clock" = top ]; then
  for c in aclk eclk; do
    reports="$reports timing_max_$c.rpt timing_endpoints_$c.rpt timing_min_$c.rpt"
  done
  reports="$reports ram/macros.rpt check_sta.rpt"
fi
# Reports of an earlier run must not stand in for a failed one. SYN_STA_ONLY=1 times the
# netlist of the previous run again (after a constraint change) without synthesizing it.
if [ "${SYN_STA_ONLY:-0}" = 1 ]; then
  [ -s "$out/$top.v" ] || { echo "synth_unit.sh: no netlist $out/$top.v" >&2; exit 1; }
  for r in $reports; do
    case $r in summary.rpt | timing_* | check_sta.rpt) rm -f "$out/$r" ;; esac
  done
else
  for r in $reports front.il abc_a.il abc_b.il; do rm -f "$out/$r"; done
fi
if [ "${SYN_STA_ONLY:-0}" = 1 ]; then
  :
elif [ "$clock" = top ]; then
  SYN_STAGE=front yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl"
  SYN_STAGE=abc SYN_ABC_ECLK=$abc_a_eclk SYN_ABC_OUT=$out/abc_a.il \
    yosys -q -l "$out/yosys_abc_a.log" -c "$root/syn/synth.tcl" &
  pid_a=$!
  if ! SYN_STAGE=abc SYN_ABC_ECLK=$abc_b_eclk SYN_ABC_ACLK=$abc_b_aclk \
    SYN_ABC_OUT=$out/abc_b.il yosys -q -l "$out/yosys_abc_b.log" -c "$root/syn/synth.tcl"; then
    kill "$pid_a" 2> /dev/null || true
    exit 1
  fi
  wait "$pid_a"
  SYN_STAGE=back SYN_ABC_PARTS="$out/abc_a.il $out/abc_b.il" \
    yosys -q -l "$out/yosys_back.log" -c "$root/syn/synth.tcl"
else
  yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl"
fi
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
# Top level: an unclocked flop, an unconstrained endpoint or a port without a delay fails,
# except the first flop of a synchronizer (its input is asynchronous, as eresetn into the
# reset request synchronizer: its only path starts at a reset port, which is not timed).
if [ "$clock" = top ] && awk 'NR > 1 && /^ / && !/u_sync_cell\.sync_meta_q[^ ]*\/D$/ { bad = 1 }
    END { exit !bad }' "$out/check_sta.rpt"; then
  fail "constraint check found problems (see $out/check_sta.rpt)"
fi
value() { awk -v k="$1" 'index($0, k) == 1 { print $NF; exit }' "$out/summary.rpt"; }
tns=$(value "tns max")
wns=$(value "wns max")
setup=$(value "worst slack max")
hold=$(value "worst slack min")
# Totals: the design-hierarchy section of a hierarchical stat, else the only one. Cells are
# standard cells (RAM macros and kept-module instances counted apart).
totals() {
  awk '/^=== design hierarchy ===/ { n = 0; h = 1 } { line[++n] = $0 }
       END { for (i = 1; i <= n; i++) print line[i] }' "$out/stat.rpt"
}
cells=$(totals | awk '$NF ~ /_ASAP7_/ { n += $1 } END { if (n) print n }')
flops=$(totals | awk '$NF ~ /^(DFF|DHL|DLL|SDF|ICG)/ { n += $1 } END { print n + 0 }')
macros=$(totals | awk '$NF ~ /^hce_tech_ram_/ { n += $1 } END { print n + 0 }')
area=$(awk '/Chip area for (top )?module/ { a = $NF } END { print a }' "$out/stat.rpt")
# First path of timing_max.rpt: the worst setup path (cell-type suffixes dropped from names).
path_field() {
  awk -v k="$1" 'index($0, k) == 1 { print $2; exit }' "$out/${2:-timing_max.rpt}" |
    sed -E 's/(\\\\[A-Za-z0-9_]+|\$_[A-Z0-9_]+_)$//'
}
start=$(path_field "Startpoint:")
end=$(path_field "Endpoint:")
path_slack=$(awk '/slack \((MET|VIOLATED)\)/ { print $1; exit }' "$out/timing_max.rpt")
for v in tns wns setup hold cells area start end path_slack; do
  [ -n "${!v}" ] || fail "no $v in the reports of $out"
done
if [ "$clock" = top ]; then
  echo "synth_unit.sh: $top, aclk 2000 ps and eclk 2500 ps, ASAP7 RVT slow corner, before placement"
else
  echo "synth_unit.sh: $top, $clock $period ps, ASAP7 RVT slow corner, before placement"
fi
if [ "$macros" -gt 0 ]; then
  echo "  cells      : $cells ($flops flops), $macros RAM macros, area $area um2 (macros included)"
else
  echo "  cells      : $cells ($flops flops), area $area um2"
fi
echo "  setup      : WNS $wns ps, TNS $tns ps, worst slack $setup ps"
echo "  worst path : $start -> $end, slack $path_slack ps"
echo "  hold       : worst slack $hold ps"
if [ "$clock" = top ]; then
  while read -r n name; do
    echo "  RAM macro  : $n x $name"
  done < "$out/ram/macros.rpt"
  # Per kept module: cells including its submodules, as stat counts them (an instance of a
  # macro or kept module counts as one cell); the top's own cells are the glue between units.
  awk -v top="$top" '
    $0 == "=== " top " ===" { t = 1 } t && $NF == "cells" { glue = $1; t = 0 }
    /^=== design hierarchy ===/ { h = 1; next }
    h && /^ *[0-9]+ +[-0-9.E+]+ +hce_/ {
      n = split($3, p, "$"); u = (n > 1) ? p[2] : "total"; sub(/^[a-z_]+\./, "", u)
      printf "  unit       : %-8s %s (%s)\n", $1, p[1], u; seen = 1; next }
    h && seen { printf "  unit       : %-8s top-level glue (%s)\n", glue, top; exit }' \
    "$out/stat.rpt"
  for c in aclk eclk; do
    cs=$(value "clock $c worst slack max")
    ct=$(value "clock $c tns max")
    ch=$(value "clock $c worst slack min")
    cst=$(path_field "Startpoint:" "timing_max_$c.rpt")
    cen=$(path_field "Endpoint:" "timing_max_$c.rpt")
    for v in cs ct ch cst cen; do
      [ -n "${!v}" ] || fail "no $v for clock $c in the reports of $out"
    done
    echo "  $c       : worst setup slack $cs ps, TNS $ct ps, worst hold slack $ch ps"
    echo "  $c path  : $cst -> $cen"
  done
fi
echo "  reports    : $out"
# Negative setup or hold slack fails the run.
if grep -E "^(clock [a-z]+ )?worst slack (max|min) -" "$out/summary.rpt" > /dev/null; then
  fail "misses timing (see $out/timing_max.rpt)"
fi
