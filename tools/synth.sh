#!/usr/bin/env bash
# Synthesize one module at the slow ASAP7 corner and print its slack line.
# usage: tools/synth.sh TOP FILELIST OUTDIR
# SYNTH_THREADS sets the thread count (default 2), SYNTH_PARAMS the top's parameters (NAME=VALUE ...)
set -euo pipefail
top=$1
filelist=$2
outdir=$3

: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  [ -f "$libdir/$lib" ] || { echo "synth: missing library $libdir/$lib" >&2; exit 1; }
  libs+=("$libdir/$lib")
done

# RAM macros: the Liberty files go last, as the first library sets the units, and each port
# stub stands for its library cell
macrolibdir=$FLOW_HOME/platforms/asap7/lib/NLDM
stubs=()
for stub in rtl/macros/*.v; do
  macro=$(basename "$stub" .v)
  [ -f "$macrolibdir/$macro.lib" ] || { echo "synth: missing library $macrolibdir/$macro.lib" >&2; exit 1; }
  libs+=("$macrolibdir/$macro.lib")
  stubs+=("$stub")
done

# the whole design keeps its units as modules, for figures by unit
if [ "$top" = fk_top ]; then
  export SYNTH_KEEP="${SYNTH_KEEP-fk_csr fk_cmdq fk_pgm fk_lru fk_rtree fk_sched fk_btc fk_kvdma fk_qk fk_smx fk_pv}"
fi

mkdir -p "$outdir"
export TMPDIR=/tmp
export SYNTH_LIBS="${libs[*]}"
export SYNTH_STUBS="${stubs[*]}"
gatesyn tools/synth.tcl "$top" "$filelist" "$outdir" "${SYNTH_THREADS:-2}" \
  >"$outdir/$top.log" 2>&1 || { tail -n 30 "$outdir/$top.log" >&2; exit 1; }

grep -E "FLOW-04[0-2]" "$outdir/$top.log" || { echo "synth: no slack note in $outdir/$top.log" >&2; exit 1; }
grep -q "^Path from" "$outdir/$top.estimate" || { echo "synth: no paths in $outdir/$top.estimate" >&2; exit 1; }
