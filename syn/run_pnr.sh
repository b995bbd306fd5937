#!/usr/bin/env bash
# Lay out one build: the calibration and photon-counting engines from hardened units, the
# projection compressor whole
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 se|de|pc|pcd [unit ... | top ...] [flow variable=value ...]" >&2
  exit 1
fi
build=$1
shift
if [[ ! $build =~ ^(se|de|pc|pcd)$ ]]; then
  echo "run_pnr: unknown build '$build'" >&2
  exit 1
fi

# Units, largest first, then the top level; badchan and egress have no set parameter, so DE
# takes them from SE
se_units=(capture correct table_mgr ingest tracker ctrl badchan egress)
shared_units=(badchan egress)
pcd_units=(matrix_row pileup stencil egress table ctrl repair ingest)
units=("${se_units[@]}")
if [ "$build" = pcd ]; then
  units=("${pcd_units[@]}")
fi

steps=()
flow_args=()
for arg in "$@"; do
  if [[ $arg == *=* ]]; then
    flow_args+=("$arg")
  elif [[ $arg =~ ^[a-z_]+$ ]]; then
    steps+=("$arg")
  else
    echo "run_pnr: bad argument '$arg'" >&2
    exit 1
  fi
done
if [ ${#steps[@]} -eq 0 ]; then
  steps=("${units[@]}" top)
  # The compressor is small enough to lay out in one flat run
  if [ "$build" = pc ]; then
    steps=(top)
  fi
fi

root=$(cd "$(dirname "$0")/.." && pwd)
num_conv=${VHC_PNR_NUM_CONV:-16}
# Reduce the photon-counting engine to 64-pixel rows and 512 pixels, the smallest table whose
# pixel banks are still macros
max_row_len=${VHC_PNR_MAX_ROW_LEN:-64}
max_pixels=${VHC_PNR_MAX_PIXELS:-512}
# With VHC_PNR_RESUME=1 an interrupted design continues from its last finished stage
resume=${VHC_PNR_RESUME:-0}
work=$root/build/pnr/$build
top=vhc_$build
unit_prefix=vhc_
size_args=(VHC_NUM_CONV="$num_conv")
sizes="NUM_CONV $num_conv"
if [ "$build" = pc ]; then
  top=vhc_pc_top
  size_args=()
  sizes=none
fi
# Size the photon-counting engine by its row and pixel limits
if [ "$build" = pcd ]; then
  top=vhc_pcd_top
  unit_prefix=vhc_pcd_
  size_args=(VHC_MAX_ROW_LEN="$max_row_len" VHC_MAX_PIXELS="$max_pixels")
  sizes="MAX_ROW_LEN $max_row_len, MAX_PIXELS $max_pixels"
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "run_pnr: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi

# Yosys's ABC step hangs with a long TMPDIR
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  VHC_BUILD="$build" "${size_args[@]}" VHC_HARDEN=1 "${flow_args[@]}")

# Run a report script of this project on a finished design
run_script() {
  local design=$1 nickname=$2 script=$3
  if [ "$design" = "$top" ]; then
    "${flow[@]}" run RUN_SCRIPT="$root/syn/$script" RUN_LOG_NAME_STEM="${script%.tcl}"
  else
    "${flow[@]}" DESIGN_CONFIG="$root/syn/block.mk" DESIGN_NAME="$design" DESIGN_NICKNAME="$nickname" \
      run RUN_SCRIPT="$root/syn/$script" RUN_LOG_NAME_STEM="${script%.tcl}"
  fi
}

# Time the corners, measure the clock tree and summarize one design
report() {
  local design=$1 nickname=$2
  local summary=$work/summary
  mkdir -p "$summary"
  echo "run_pnr: reporting $nickname"
  VHC_CORNER_REPORT=$summary/$nickname.corners.txt run_script "$design" "$nickname" corner_report.tcl
  # Time the reset paths of a top level of hardened units from the units' reset models
  if [ "$design" = "$top" ] && [ "$build" != pc ]; then
    VHC_CORNER_REPORT=$summary/$nickname.corners.txt run_script "$design" "$nickname" reset_report.tcl
  fi
  VHC_CLOCK_REPORT=$summary/$nickname.clock.txt run_script "$design" "$nickname" clock_report.tcl
  python3 "$root/syn/pnr_report.py" \
    --reports "$work/reports/asap7/$nickname/base" \
    --logs "$work/logs/asap7/$nickname/base" \
    --corner-report "$summary/$nickname.corners.txt" \
    --clock-report "$summary/$nickname.clock.txt" \
    --design "$design" \
    --build "$build" \
    --sizes "$sizes" | tee "$summary/$nickname.txt"
}

# Start a design from nothing, unless it resumes
clean() {
  local nickname=$1
  if [ "$resume" != 1 ]; then
    echo "run_pnr: cleaning $nickname"
    for kind in results logs reports objects; do
      rm -rf "${work:?}/$kind/asap7/$nickname"
    done
  fi
}

status=0
for step in "${steps[@]}"; do
  # Assemble the top level from the hardened units
  if [ "$step" = top ]; then
    clean "$top"
    echo "run_pnr: ${flow[*]}"
    if ! "${flow[@]}"; then
      echo "run_pnr: $build: layout of $top failed" >&2
      status=1
      continue
    fi
    report "$top" "$top" || status=1
    continue
  fi

  design=$unit_prefix$step
  nickname=${top}_$design
  if [ "$build" = pc ] || [[ ! " ${units[*]} " =~ " $step " ]]; then
    echo "run_pnr: unknown unit '$step'" >&2
    exit 1
  fi

  # Take a unit without a set parameter from the SE layout
  if [ "$build" = de ] && [[ " ${shared_units[*]} " =~ " $step " ]]; then
    source_nickname=vhc_se_$design
    lef=$root/build/pnr/se/results/asap7/$source_nickname/base/$design.lef
    if [ ! -f "$lef" ]; then
      echo "run_pnr: de: $design is taken from SE, but $lef does not exist" >&2
      status=1
      continue
    fi
    echo "run_pnr: de: taking $design from SE"
    for kind in results logs reports objects; do
      mkdir -p "$work/$kind/asap7"
      rm -rf "${work:?}/$kind/asap7/$nickname"
      ln -s "$root/build/pnr/se/$kind/asap7/$source_nickname" "$work/$kind/asap7/$nickname"
    done
    mkdir -p "$work/summary"
    cp "$root/build/pnr/se/summary/$source_nickname.txt" "$work/summary/$nickname.txt"
    continue
  fi

  # Harden the unit through the flow's block rule, which runs it to generate_abstract
  clean "$nickname"
  lef=$work/results/asap7/$nickname/base/$design.lef
  echo "run_pnr: ${flow[*]} $lef"
  if ! "${flow[@]}" "$lef"; then
    echo "run_pnr: $build: layout of $design failed" >&2
    status=1
    continue
  fi
  report "$design" "$nickname" || status=1
done
exit $status
