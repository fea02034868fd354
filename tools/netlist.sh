#!/usr/bin/env bash
# usage: tools/netlist.sh sv OUT_DIR TOP NETLIST SOURCES...
#        tools/netlist.sh harness OUT_DIR TOP NETLIST SOURCES_AND_OPTIONS... -- RUN_ARGUMENTS...
# The macro models come with the sources. A testbench of mode sv runs in four states.
set -euo pipefail

mode=$1
out=$2
top=$3
netlist=$4
shift 4

if ! command -v poppy > /dev/null; then
  echo "netlist: poppy is not on PATH" >&2
  exit 1
fi
if [[ -z ${FLOW_HOME:-} ]]; then
  echo "netlist: FLOW_HOME is not set" >&2
  exit 1
fi
[[ -f $netlist ]] || { echo "netlist: missing $netlist" >&2; exit 1; }

# the cell groups that synthesis maps to, and empty views of the physical cells
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=()
for group in AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SEQ_RVT_TT_220101 \
  SIMPLE_RVT_TT_201020; do
  cells+=("$cell_dir/asap7sc7p5t_$group.v")
done
cells+=("$cell_dir/empty.v")
for file in "${cells[@]}"; do
  [[ -f $file ]] || { echo "netlist: missing $file" >&2; exit 1; }
done

mkdir -p "$out"
threads=${NPROC:-2}

case $mode in
  sv)
    # timing checks and path delays are off, so the netlist runs as zero-delay logic
    poppy sim --top "$top" --timescale 1ns/1ps -nospecify --seed "${SEED:-1}" \
      --cache "$out/cache" --build-threads "$threads" "$netlist" "${cells[@]}" "$@"
    ;;
  harness)
    sources=()
    while (($#)) && [[ $1 != -- ]]; do
      sources+=("$1")
      shift
    done
    [[ ${1:-} == -- ]] && shift
    poppy verilate --cc --exe --build --timing --timescale 1ns/1ps -j "$threads" \
      --top-module "$top" "$netlist" "${cells[@]}" "${sources[@]}" --Mdir "$out/obj" -o sim \
      > "$out/build.log" 2>&1 || {
      tail -n 40 "$out/build.log" >&2
      echo "netlist: the harness did not build, see $out/build.log" >&2
      exit 1
    }
    "$out/obj/sim" "+verilator+seed+${SEED:-1}" +verilator+rand+reset+2 "$@"
    ;;
  *)
    echo "netlist: unknown mode $mode" >&2
    exit 1
    ;;
esac
