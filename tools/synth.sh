#!/usr/bin/env bash
# usage: tools/synth.sh TOP SDC OUT_DIR FILE_LIST...
set -euo pipefail

top=$1
sdc=$2
out=$3
shift 3

if ! command -v gatesyn > /dev/null; then
  echo "synth: gatesyn is not on PATH" >&2
  exit 1
fi
if [[ -z ${FLOW_HOME:-} ]]; then
  echo "synth: FLOW_HOME is not set" >&2
  exit 1
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"

cell_libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=("$lib_dir/asap7sc7p5t_$group")
done

files=$("$tools_dir/../mk/expand_list.sh" "$@")

macro_libs=()
for file in $files; do
  name=$(basename "$file" .sv)
  if [[ $file == */macros/* && $name != kb_* ]]; then
    macro_libs+=("$lib_dir/$name.lib")
  fi
done
design_files=$(printf '%s\n' $files | grep -v '/macros/' | tr '\n' ' ')

for file in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [[ -f $file ]] || { echo "synth: missing $file" >&2; exit 1; }
done

export KB_SYNTH_TOP=$top
export KB_SYNTH_SDC=$sdc
export KB_SYNTH_OUT=$out
export KB_SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)}
export KB_SYNTH_CELL_LIBS="${cell_libs[*]}"
export KB_SYNTH_MACRO_LIBS="${macro_libs[*]}"
export KB_SYNTH_FILES=$design_files
export KB_SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"

# reports of an earlier run must not outlive a failed one
rm -f "$out/netlist.v" "$out/area.rpt" "$out/timing.rpt" "$out/rams.rpt"

# the equivalence check reads the same libraries
printf '%s\n' "${cell_libs[@]}" "${macro_libs[@]}" > "$out/libs.txt"

start=$SECONDS
gatesyn "$tools_dir/synth.tcl" > "$out/synth.log" 2>&1 || {
  tail -40 "$out/synth.log" >&2
  echo "synth: synthesis failed, see $out/synth.log" >&2
  exit 1
}
echo "synth: $top took $((SECONDS - start)) s on $KB_SYNTH_THREADS threads"

python3 "$tools_dir/synth_report.py" --log "$out/synth.log" --netlist "$out/netlist.v" \
  --top "$top" --area "$out/area.rpt" --timing "$out/timing.rpt" --rams "$out/rams.rpt"
