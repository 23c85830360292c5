#!/usr/bin/env bash
# Cells and flops per submodule of one core cluster (hce_cluster, default parameters), as
# make synth-core synthesizes it, but with every module kept as its own hierarchy level and every
# RAM wrapper a macro of its size (as in make synth), counted apart:
#   syn/cluster_area.sh [OUT_DIR]
# Prints the table of syn/cluster_area.py (two levels below hce_cluster). Module boundaries
# are not optimized across. make synth-core builds the RAMs of flops (the node stack alone
# about 205,000 cells), so its total is not comparable.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/synth/cluster_area}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$out/lib"
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for l in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
         SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$nldm/asap7sc7p5t_$l.lib
  dst=$out/lib/asap7sc7p5t_$l.lib
  if [ -f "$src.gz" ]; then gunzip -c "$src.gz" > "$dst"; else cp "$src" "$dst"; fi
  libs="$libs $dst"
done
rm -f "$out/hce_cluster.v"
SYN_TOP=hce_cluster SYN_OUT_DIR=$out SYN_LIBS="${libs# }" SYN_PERIOD_PS=2500 SYN_RAM_MACROS=1 \
  SYN_DFF_LIB=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib SYN_KEEP_MODULES='hce_*' \
  SYN_FILELISTS="$root/rtl/pkg/pkg.f $root/rtl/tech/asap7/synth.f $root/rtl/common/common.f \
    $root/rtl/core/core.f $root/rtl/cluster/cluster.f" TMPDIR=/tmp \
  yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl" > /dev/null
[ -s "$out/hce_cluster.v" ] || { echo "cluster_area.sh: no netlist in $out" >&2; exit 1; }
python3 "$root/syn/cluster_area.py" "$out/hce_cluster.v" hce_cluster 2
