#!/usr/bin/env bash
# usage: tools/pnr.sh BLOCK OUT_DIR FILE_LIST...
set -euo pipefail

block=$1
out=$2
shift 2

for tool in gatesyn laypnr eqcheck; do
  command -v $tool > /dev/null || { echo "pnr: $tool is not on PATH" >&2; exit 1; }
done
if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
threads=${PNR_THREADS:-4}
rm -rf "$out/flow" "$out/eq" "$out/pnr.rpt"

# synthesis, with the stages and reference for the proof
echo "pnr $block: synthesis"
KB_SYNTH_EQ=1 SYNTH_THREADS=$threads "$root/tools/synth.sh" "$block" syn/kb_top.sdc "$out/synth" \
  "$@" > "$out/synth.txt" 2>&1 || { cat "$out/synth.txt" >&2; exit 1; }

# stock flow on the synthesis netlist
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$block" SYNTH_NETLIST_FILES="$out/synth/netlist.v" WORK_HOME="$out/flow"
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads")
echo "pnr $block: layout"
start=$SECONDS
logs=$out/flow/logs/asap7/$block/base
if ! "${flow[@]}" finish > "$out/flow.log" 2>&1; then
  tail -n 40 "$out/flow.log" >&2
  step=$(grep -o 'do-[0-9a-z_]*' "$out/flow.log" | tail -n 1)
  drc=$(grep -o '"detailedroute__route__drc_errors": [0-9]*' "$logs/5_2_route.json" 2>/dev/null |
    grep -o '[0-9]*$' || echo unknown)
  {
    echo "block $block"
    echo "FAIL layout flow           stopped in ${step#do-}, router DRC violations $drc"
    echo "$block: 0 passed, 1 failed"
  } > "$out/pnr.rpt"
  echo "pnr $block: the layout flow failed, see $out/flow.log" >&2
  exit 1
fi
echo "$((SECONDS - start))" > "$out/flow_seconds.txt"
"${flow[@]}" run RUN_SCRIPT="$root/syn/signoff.tcl" > "$out/signoff.log" 2>&1 || {
  tail -n 40 "$out/signoff.log" >&2
  exit 1
}

# proof of the routed netlist against the RTL
results=$out/flow/results/asap7/$block/base
eq_status=0
"$root/tools/eq.sh" "$block" "$out/eq" "$out/synth" "$results/6_final.v" || eq_status=$?

python3 "$root/syn/pnr_report.py" block --block "$block" --signoff "$out/signoff.log" \
  --route "$logs/5_2_route.json" --final "$logs/6_report.json" \
  --drc "$out/flow/reports/asap7/$block/base/5_route_drc.rpt" --eq "$out/eq/verdict.txt" \
  --eq-status "$eq_status" --seconds "$out/flow_seconds.txt" --out "$out/pnr.rpt"
