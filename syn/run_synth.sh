#!/usr/bin/env bash
# Synthesize and time one build
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 se|de|pc|pcd [flow variable=value ...]" >&2
  exit 1
fi
build=$1
shift
if [[ ! $build =~ ^[a-z0-9_]+$ ]]; then
  echo "run_synth: bad build name '$build'" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth/$build
report=$work/synth_report.txt

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "run_synth: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" VHC_BUILD="$build" "$@")

# Start from an empty build folder
echo "run_synth: cleaning $work"
rm -rf "$work"
mkdir -p "$work"

# Synthesize
echo "run_synth: ${flow[*]} synth"
"${flow[@]}" synth

# Time the netlist
echo "run_synth: ${flow[*]} run RUN_SCRIPT=$root/syn/timing.tcl"
VHC_SYNTH_REPORT=$report "${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl"

# Check the report
for section in Cells Macros "Area (um^2)" "Setup at WC" "Hold at BC" "Worst paths at WC"; do
  if ! grep -qxF "$section" "$report"; then
    echo "run_synth: section '$section' missing from $report" >&2
    exit 1
  fi
done
if [ "$(grep -c ' -> ' "$report")" -lt 1 ]; then
  echo "run_synth: no paths listed in $report" >&2
  exit 1
fi

echo
cat "$report"
echo

# Fail on negative slack after the report is out
result=$(awk '$1 == "result" { print $2 }' "$report")
case $result in
  PASS) echo "run_synth: $build meets timing at WC" ;;
  FAIL)
    echo "run_synth: $build fails setup at WC" >&2
    exit 2
    ;;
  *)
    echo "run_synth: no setup result in $report" >&2
    exit 1
    ;;
esac
