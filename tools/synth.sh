#!/usr/bin/env bash
# Synthesize one module at the slow ASAP7 corner and print its slack line.
# usage: tools/synth.sh TOP FILELIST OUTDIR
# SYNTH_THREADS sets the thread count (default 2), SYNTH_PARAMS the top's parameters (NAME=VALUE ...)
# SYNTH_REQUIRE_CLOCK=1 fails the run on a missed clock or on an SDC line that was not applied
set -euo pipefail
top=$1
filelist=$2
outdir=$3

# an earlier run's results go first, so that none of them is read as this run's
rm -f "$outdir/$top".{v,log,stat,estimate,result}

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

# cells, registers and slack of the FLOW-040 note
note=$(grep -F "[FLOW-040]" "$outdir/$top.log" | tail -n 1)
cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers, .*/\1/p' <<<"$note")
registers=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers, .*/\2/p' <<<"$note")
if [[ $note =~ "is met with "([0-9.]+)" ps to spare" ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $note =~ "is missed by "([0-9.]+)" ps" ]]; then
  slack=-${BASH_REMATCH[1]}
else
  slack=""
fi
[ -n "$cells" ] && [ -n "$registers" ] && [ -n "$slack" ] ||
  { echo "synth: cannot read cells, registers and slack from: $note" >&2; exit 1; }

# RAM macros, from the totals of a kept hierarchy where there is one
macros=$(awk -v top="$top" '
  /^=== / { section = $2; seen[section] = 1; next }
  $3 ~ /^fake/ { count[section] += $1 }
  END { print ("design" in seen) ? count["design"] + 0 : count[top] + 0 }' "$outdir/$top.stat")

# The SDC gives its port delays -reference_pin, which synthesis reads as the clock at that pin and
# warns about. With one clock that is the same edge, and a run with the option taken out gave the
# same netlist byte for byte, so these four warnings are expected. Any other SDC warning fails.
expected="(set_input_delay|set_output_delay): -reference_pin is read as the clock at that pin$"
grep -E "^Warning: \[SDC-002\] .*$expected" "$outdir/$top.log" | sed 's/^/synth: expected: /' || true
unexpected=$(grep -E "^Warning: \[SDC-[0-9]+\]" "$outdir/$top.log" | grep -Ecv "\[SDC-002\] .*$expected" || true)

verdict=pass
reasons=()
[ "${slack#-}" = "$slack" ] || reasons+=("clock missed by ${slack#-} ps")
[ "$unexpected" -eq 0 ] || reasons+=("$unexpected SDC warnings")
if [ ${#reasons[@]} -gt 0 ]; then
  verdict="FAIL ($(IFS=,; echo "${reasons[*]}" | sed 's/,/, /g'))"
  grep -E "^Warning: \[SDC-[0-9]+\]" "$outdir/$top.log" | grep -Ev "\[SDC-002\] .*$expected" >&2 || true
fi

# one line of the table of make synth: unit, cells, registers, macros, slack (ps), verdict
printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$top" "$cells" "$registers" "$macros" "$slack" "$verdict" >"$outdir/$top.result"
echo "synth: $top: $cells cells, $registers registers, $macros RAM macros, slack $slack ps: $verdict"
if [ "${SYNTH_REQUIRE_CLOCK:-0}" = 1 ] && [ "$verdict" != pass ]; then
  exit 1
fi
