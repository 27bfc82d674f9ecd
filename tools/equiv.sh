#!/usr/bin/env bash
# Prove one unit's netlist equal to its RTL with eqcheck, the RAM macros compared at their pins.
# usage: tools/equiv.sh UNIT FILELIST NETLIST OUTDIR [STAGES]
# STAGES is the --stages folder of a synthesis of the same text, used as hints where it exists.
# EQUIV_GOLDEN_X=dont_care lets an x of the RTL match any value of the netlist (free unless given).
# EQUIV_RESET=rst_ni=0 compares both sides from reset on rather than from every power-up state.
# EQUIV_THREADS (2), EQUIV_WALL_S (3600), EQUIV_MEM_GB (6) bound the run; EQUIV_PARAMS holds
# NAME=VALUE words for the unit's parameters, which both sides must share.
# Prints one result line and exits with eqcheck's own code (only 0 is a pass).
set -euo pipefail
unit=$1
filelist=$2
netlist=$3
outdir=$4
stages=${5:-}

: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
[ -f "$netlist" ] || { echo "equiv: $unit: no netlist at $netlist" >&2; exit 5; }
[ -f "$filelist" ] || { echo "equiv: $unit: no file list $filelist" >&2; exit 5; }

libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  [ -f "$libdir/$lib" ] || { echo "equiv: missing library $libdir/$lib" >&2; exit 5; }
  libs+=("$libdir/$lib")
done

# RAM macros stay boxes on both sides, so they are compared at their pins
boxes=()
stubs=()
for stub in rtl/macros/*.v; do
  macro=$(basename "$stub" .v)
  [ -f "$libdir/$macro.lib" ] || { echo "equiv: missing library $libdir/$macro.lib" >&2; exit 5; }
  libs+=("$libdir/$macro.lib")
  stubs+=("$stub")
  boxes+=(--blackbox "$macro")
done

lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

params=()
for word in ${EQUIV_PARAMS:-}; do
  params+=(-G "$word")
done

# the checker refuses inputs in its working folder and paths through links
mkdir -p "$outdir/in"
work=$(cd "$outdir" && pwd -P)
rm -f "$work/in/net.v" "$work/result.txt" "$work/report.json"

# reference
gatesyn ref --top "$unit" "${lib_flags[@]}" "${boxes[@]}" "${params[@]}" -D SYNTHESIS \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" -f "$filelist" "${stubs[@]}" \
  >"$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log" >&2; echo "equiv: $unit: no reference" >&2; exit 4; }

# Fill, tap and decap cells of a routed netlist carry no logic and have no Liberty function, so
# they are left out of the copy that is proved. Tie cells and buffers stay.
awk '
  /^[ \t]*(FILLER|FILLERxp5|TAPCELL|DECAP)[A-Za-z0-9_]*[ \t]/ { skip = 1 }
  skip { if ($0 ~ /\);[ \t]*$/) skip = 0; next }
  { print }
' "$netlist" >"$work/in/net.v"
cells=$(awk '$1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $1 !~ /^(module|endmodule|input|output|inout|wire|assign|reg|supply0|supply1|tri)$/ && NF >= 2 && $2 !~ /^[.[(]/ { n++ } END { print n + 0 }' "$work/in/net.v")
removed=$(grep -cE '^[ \t]*(FILLER|FILLERxp5|TAPCELL|DECAP)[A-Za-z0-9_]*[ \t]' "$netlist" || true)

# the stages of a synthesis of the same text guide the search; without them it runs unguided
hints=""
guide="without hints"
rm -rf "$work/in/stages"
if [ -n "$stages" ] && [ -d "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
  hints="hints: ['in/stages']"
  guide="guided by the stages of synthesis"
fi

liblist=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${liblist%, }]
mode: replace
golden_x: ${EQUIV_GOLDEN_X:-free}
coarse_cells: true
clock: ['clk_i']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: ${EQUIV_THREADS:-2}
budget_wall_s: ${EQUIV_WALL_S:-3600}
budget_rss_gb: ${EQUIV_MEM_GB:-6}
$hints
EOF
if [ -n "${EQUIV_RESET:-}" ]; then
  printf 'reset: {%s: %s}\nreset_cycles: 1\n' "${EQUIV_RESET%%=*}" "${EQUIV_RESET#*=}" >>"$work/job.yaml"
fi

start=$(date +%s)
set +e
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1)
code=$?
set -e
seconds=$(($(date +%s) - start))

case $code in
  0) word=equivalent ;;
  1) word="not equivalent" ;;
  2) word="no answer" ;;
  3) word="netlist refused" ;;
  4) word="job or reference refused" ;;
  *) word="did not run" ;;
esac
echo "$unit $cells cells ($removed fill, tap and decap cells left out), $guide, golden_x ${EQUIV_GOLDEN_X:-free}, ${EQUIV_RESET:+from reset $EQUIV_RESET, }exit $code ($word), ${seconds} s" |
  tee "$work/result.txt"
[ "$code" -eq 0 ] || tail -n 15 "$work/run.log" >&2
exit "$code"
