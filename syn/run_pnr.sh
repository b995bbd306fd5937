#!/usr/bin/env bash
# Place and route one build at reduced size
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 se|de unit [flow variable=value ...]" >&2
  exit 1
fi
build=$1
unit=$2
shift 2
if [[ ! $build =~ ^[a-z0-9_]+$ ]] || [[ ! $unit =~ ^[a-z0-9_]+$ ]]; then
  echo "run_pnr: bad build or unit name '$build' '$unit'" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/.." && pwd)
num_conv=${VHC_PNR_NUM_CONV:-16}
work=$root/build/pnr/$build/$unit
design=vhc_$unit

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "run_pnr: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi

# Yosys's ABC step hangs with a long TMPDIR
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  VHC_BUILD="$build" VHC_UNIT="$unit" VHC_NUM_CONV="$num_conv" "$@")

# Start from an empty build folder
echo "run_pnr: cleaning $work"
rm -rf "$work"
mkdir -p "$work"

# Run the whole flow to the final layout
echo "run_pnr: ${flow[*]}"
"${flow[@]}"

# Time each corner and count unrouted nets on the final layout
corner_report=$work/corner_report.txt
echo "run_pnr: ${flow[*]} run RUN_SCRIPT=$root/syn/corner_report.tcl"
VHC_CORNER_REPORT=$corner_report "${flow[@]}" run RUN_SCRIPT="$root/syn/corner_report.tcl"

# Read the flow's reports
python3 "$root/syn/pnr_report.py" \
  --reports "$work/reports/asap7/$design/base" \
  --logs "$work/logs/asap7/$design/base" \
  --corner-report "$corner_report" \
  --design "$design" \
  --build "$build" \
  --num-conv "$num_conv" | tee "$work/pnr_summary.txt"
