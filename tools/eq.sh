#!/usr/bin/env bash
# usage: tools/eq.sh TOP OUT_DIR SYNTH_DIR [ROUTED_NETLIST]
# SYNTH_DIR is a synthesis run made with KB_SYNTH_EQ=1 (reference, stages and libraries).
set -euo pipefail

top=$1
out=$2
synth=$3
routed=${4:-}

if ! command -v eqcheck > /dev/null; then
  echo "eq: eqcheck is not on PATH" >&2
  exit 1
fi
for file in "$synth/ref.v" "$synth/ref.v.boxes" "$synth/ref.found" "$synth/libs.txt" \
  "$synth/stages/hints.lec" "$synth/netlist.v" ${routed:+"$routed"}; do
  [[ -f $file ]] || { echo "eq: missing $file" >&2; exit 1; }
done

# The checker refuses inputs in its working folder and paths through links, so each job runs
# in a resolved folder with its inputs one level below.
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
rm -rf "$out/rtl" "$out/routed" "$out/verdict.txt" "$out/seconds.txt"
libs=$(sed -e "s/.*/'&'/" "$synth/libs.txt" | paste -sd, - | sed -e 's/,/, /g')

# $1 job folder, $2 golden file, $3 mode, $4 golden_x, then extra job lines
run_job() {
  local dir=$1
  local golden=$2
  local mode=$3
  local golden_x=$4
  shift 4
  mkdir -p "$dir/in"
  cp "$synth/ref.v.boxes" "$dir/in/"
  {
    echo "input_paths:"
    echo "  - ['in/$golden', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$libs]"
    echo "mode: $mode"
    echo "golden_x: $golden_x"
    echo "clock: ['clk_i']"
    echo "report_json: 'report.json'"
    echo "log_file: 'eq.log'"
    echo "budget_wall_s: ${EQ_WALL_SECONDS:-3600}"
    echo "threads: ${EQ_THREADS:-4}"
    printf '%s\n' "$@"
  } > "$dir/job.yaml"
  local status=0
  local start=$SECONDS
  (cd "$dir" && eqcheck --config job.yaml > run.txt 2>&1) || status=$?
  echo "$(basename "$dir") $((SECONDS - start))" >> "$out/seconds.txt"
  local verdict
  verdict=$(grep -o 'Verdict: .*' "$dir/run.txt" | tail -n 1 || true)
  echo "$(basename "$dir"): ${verdict:-Verdict: none (exit $status)}" >> "$out/verdict.txt"
  return $status
}

# RTL against the synthesis netlist, guided by the inner stages of synthesis
mkdir -p "$out/rtl/in"
cp "$synth/ref.v" "$out/rtl/in/"
cp -r "$synth/stages" "$out/rtl/in/stages"
cp "$synth/netlist.v" "$out/rtl/in/net.v"

# Where the reference holds x (a read past the end of an array, say), the netlist may take
# any value there, as the reference findings ask. The pass line then names dont_care.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth/ref.found"; then
  golden_x=dont_care
fi
status=0
run_job "$out/rtl" ref.v replace $golden_x "coarse_cells: true" "hints: ['in/stages']" ||
  status=$?

# The synthesis netlist against the routed one, register by register, since layout only
# sizes, buffers and rebuilds logic between registers. Both steps together prove the routed
# netlist equal to the RTL.
if [[ -n $routed && $status -eq 0 ]]; then
  mkdir -p "$out/routed/in"
  cp "$synth/netlist.v" "$out/routed/in/synth.v"
  cp "$routed" "$out/routed/in/net.v"
  run_job "$out/routed" synth.v strict free || status=$?
fi

sed -e "s/^/eq $top /" "$out/verdict.txt" | cut -c1-150
exit $status
