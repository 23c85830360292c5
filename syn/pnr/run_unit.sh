#!/usr/bin/env bash
# Lay out one unit of the Secure-boot top level with the OpenROAD flow for ASAP7:
#   syn/pnr/run_unit.sh UNIT
# UNIT is a line of syn/pnr/units.txt (unit name, instance path in the Secure-boot top level,
# clock domain, core utilization in percent; the die is square, sized for that utilization
# or for the unit's ports, whichever needs more). The module and its parameters are those of that instance;
# the sources are the RTL with the ASAP7 RAM wrappers (rtl/tech/asap7). The flow runs from
# synthesis through detailed routing into build/pnr/UNIT (FLOW_HOME, NUM_CORES default 4),
# then syn/pnr/unit_report.tcl writes the unit's sign-off reports (read by report.py).
# STAGE (default route) stops earlier, e.g. STAGE=synth for the cell count only; STAGE=report
# writes the sign-off report of a routed unit again.
set -euo pipefail
unit=${1:?usage: run_unit.sh UNIT}
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
line=$(awk -v u="$unit" '$1 == u' "$root/syn/pnr/units.txt")
[ -n "$line" ] || { echo "run_unit.sh: no unit $unit in syn/pnr/units.txt" >&2; exit 1; }
read -r _ inst clock util in_pct out_pct extra <<< "$line"
[ -z "${extra:-}" ] || { echo "run_unit.sh: $unit: too many fields in units.txt" >&2; exit 1; }
# Port delays in percent of the period (syn/hce.sdc): the line's, or the SDC's defaults; the
# unit's "ports" lines give the ports that differ.
port_pct=$(awk -v u="$unit" '$1 == "ports" && $2 == u { for (i = 3; i <= NF; i++) print $i }' \
  "$root/syn/pnr/units.txt" | tr '\n' ' ')
work=${PNR_BUILD:-$root/build/pnr}/$unit
mkdir -p "$work"

# Sources: the file lists of rtl/hce.f, the ASAP7 technology list in place of the generic one,
# as absolute paths.
expand() {
  local f dir a b
  f=$(realpath "$1")
  [ "$f" = "$root/rtl/tech/tech.f" ] && f=$root/rtl/tech/asap7/tech.f
  dir=$(dirname "$f")
  while read -r a b; do
    case $a in
      '' | '#'* | -G*) ;;
      -F) expand "$dir/$b" ;;
      *) realpath "$dir/$a" ;;
    esac
  done < "$f"
}
files=$(expand "$root/rtl/hce.f" | awk '!seen[$0]++' | tr '\n' ' ')
for f in $files; do [ -f "$f" ] || { echo "run_unit.sh: missing source $f" >&2; exit 1; }; done

# Module and parameters of the instance in the Secure-boot top level.
slang -q --top hce_top -F "$root/rtl/hce.f" -F "$root/rtl/cfg/secure_boot.f" \
  --ast-json "$work/ast.json" > "$work/slang.log" 2>&1 ||
  { echo "run_unit.sh: slang failed (see $work/slang.log)" >&2; exit 1; }
{ read -r top; read -r params; } < <(python3 "$root/syn/pnr/unit_info.py" "$work/ast.json" "$inst")
rm -f "$work/ast.json"
[ -n "$top" ] || { echo "run_unit.sh: no module for $inst" >&2; exit 1; }
case $clock in
  eclk) period=2500 ;;
  aclk) period=2000 ;;
  both | a2e | e2a) period=2000 ;;
  *) echo "run_unit.sh: clock $clock is not eclk, aclk, both, a2e or e2a" >&2; exit 1 ;;
esac
echo "run_unit.sh: $unit = $top ($inst), $clock, parameters: ${params:-none}"
printf '%s\n%s\n%s\n' "$top" "$inst" "$params" > "$work/unit.txt"

echo "run_unit.sh: $unit port delays: input ${in_pct:-30} %, output ${out_pct:-70} %${port_pct:+, $port_pct}"
export HCE_ROOT=$root HCE_PNR_TOP=$top HCE_PNR_NICK=$unit HCE_PNR_FILES="$files" \
  HCE_PNR_PARAMS="$params" HCE_UNIT_CLOCK=$clock HCE_PNR_PERIOD=$period HCE_PNR_DIE= \
  HCE_IN_DELAY_PCT="${in_pct:-}" HCE_OUT_DELAY_PCT="${out_pct:-}" HCE_PORT_DELAY_PCT="$port_pct"
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}")
run() {
  nice -n 3 "${flow[@]}" "$@" >> "$work/flow.log" 2>&1 ||
    { echo "run_unit.sh: flow failed at $1 (see $work/flow.log)" >&2; exit 1; }
}
report() {
  nice -n 3 "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr/unit_report.tcl" \
    RUN_LOG_NAME_STEM=hce_report > "$work/report.log" 2>&1 ||
    { echo "run_unit.sh: unit report failed (see $work/report.log)" >&2; exit 1; }
}
# STAGE=report: the sign-off report of a unit already routed, again (no layout step runs).
if [ "${STAGE:-route}" = report ]; then
  [ -f "$work/die.txt" ] || { echo "run_unit.sh: $unit was not laid out" >&2; exit 1; }
  HCE_PNR_DIE=$(cat "$work/die.txt")
  export HCE_PNR_DIE
  report
  echo "run_unit.sh: $unit report done ($work)"
  exit 0
fi
: > "$work/flow.log"
run synth
# Square die: the cell, port-buffer and macro area at the unit's core utilization, or, when the
# ports need more edge (about 6 pin positions per um of die edge on M4/M5), the side they need.
res=$work/results/asap7/$unit/base
area=$(awk '/Chip area for/ { a = $NF } END { print a }' "$work/reports/asap7/$unit/base/synth_stat.txt")
pins=$(python3 -c "import re, sys
n = 0
for line in open(sys.argv[1]):
    m = re.match(r'\s*(input|output)\s+(\[(\d+):(\d+)\])?', line)
    if m:
        n += abs(int(m.group(3)) - int(m.group(4))) + 1 if m.group(2) else 1
print(n)" "$res/1_2_yosys.v")
[ -n "$area" ] && [ -n "$pins" ] || { echo "run_unit.sh: no area or port count" >&2; exit 1; }
# The flow buffers every port (about 0.25 um2 of cell area each with its spacing).
HCE_PNR_DIE=$(python3 -c "import math; s = max(math.sqrt(($area + 0.25 * $pins) / ($util / 100.0)) + 2.16, \
  $pins / 24.0, 8.0); print(f'{math.ceil(s / 0.54) * 0.54:.2f}')")
export HCE_PNR_DIE
echo "run_unit.sh: $unit: $area um2 after synthesis, $pins port bits, die $HCE_PNR_DIE um square"
# A new die size (an earlier run sized it otherwise) restarts the layout from the floorplan.
if [ -f "$work/die.txt" ] && [ "$(cat "$work/die.txt")" != "$HCE_PNR_DIE" ]; then
  for d in results logs reports; do rm -f "$work/$d/asap7/$unit/base/"[2-6]_*; done
fi
echo "$HCE_PNR_DIE" > "$work/die.txt"
if [ "${STAGE:-route}" != synth ]; then
  run "${STAGE:-route}"
fi
if [ "${STAGE:-route}" = route ]; then
  report
fi
echo "run_unit.sh: $unit done ($work)"
