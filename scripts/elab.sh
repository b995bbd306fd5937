#!/usr/bin/env bash
# Elaborate the shipped builds with Yosys
set -euo pipefail

cd "$(dirname "$0")/.."

# ABC inside Yosys hangs with a long TMPDIR
export TMPDIR=/tmp

log_dir=build/elab
mkdir -p "$log_dir"

# Fail on a missing list or listed file
check_list() {
  local list=$1
  local missing=0
  if [[ ! -f $list ]]; then
    echo "elab: file list $list not found" >&2
    return 1
  fi
  while read -r path; do
    if [[ ! -f $path ]]; then
      echo "elab: $list names $path, which does not exist" >&2
      missing=1
    fi
  done < <(sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "$list" | grep -v '^$')
  return $missing
}

# Elaborate one configuration and scan the log
elab_one() {
  local list=$1
  local top=$2
  shift 2
  local params="$*"
  local name
  name="${top}${params:+_${params//[ =]/_}}"
  local log="$log_dir/$name.log"

  echo "elab: $top $params (log $log)"
  check_list "$list" || return 1
  local start=$SECONDS
  if ! VHC_ELAB_FILELIST=$list VHC_ELAB_TOP=$top VHC_ELAB_PARAMS=$params VHC_ELAB_NETLIST="$log_dir/$name.il" \
    timeout "${VHC_ELAB_TIMEOUT:-600}" yosys -q -l "$log" -c scripts/elab.tcl > /dev/null; then
    grep -E -i "error|assert|warning|latch|loop|driver|undriven" "$log" | head -40 >&2 || true
    echo "elab: $top $params FAILED" >&2
    return 1
  fi
  if grep -q -i "^warning:" "$log"; then
    grep -i "^warning:" "$log" >&2
    echo "elab: $top $params FAILED on warnings" >&2
    return 1
  fi
  grep -E "^elab:" "$log" | sed 's/^/  /'
  echo "  no latch, combinational loop, undriven or multiply driven net ($((SECONDS - start)) s)"
}

if ! command -v yosys > /dev/null; then
  echo "elab: yosys not found on PATH" >&2
  exit 1
fi

# Elaborate a list given as FILELIST TOP [NAME=VALUE...], or every build at each NUM_CONV, the
# compressor at each MAX_ROW_LEN, and the photon-counting engine at its default and smallest sizes
failures=()
if [[ $# -ge 2 ]]; then
  elab_one "$@" || failures+=("$*")
else
  for build in ${VHC_BUILDS:-se de pc pcd}; do
    if [[ $build == pcd ]]; then
      for sizes in "MAX_ROW_LEN=512 MAX_PIXELS=16384" "MAX_ROW_LEN=16 MAX_PIXELS=256"; do
        # shellcheck disable=SC2086
        elab_one rtl/vhc_pcd.f vhc_pcd_top $sizes || failures+=("vhc_pcd_top $sizes")
      done
      continue
    fi
    if [[ $build == pc ]]; then
      for max_row_len in ${VHC_ELAB_MAX_ROW_LEN:-256 4095}; do
        elab_one rtl/vhc_pc.f vhc_pc_top "MAX_ROW_LEN=$max_row_len" ||
          failures+=("vhc_pc_top MAX_ROW_LEN=$max_row_len")
      done
      continue
    fi
    for num_conv in ${VHC_ELAB_NUM_CONV:-4 512}; do
      elab_one "rtl/vhc_$build.f" "vhc_$build" "NUM_CONV=$num_conv" || failures+=("vhc_$build NUM_CONV=$num_conv")
    done
  done
fi

if [[ ${#failures[@]} -gt 0 ]]; then
  for failure in "${failures[@]}"; do
    echo "elab: FAILED $failure" >&2
  done
  exit 1
fi
echo "elab: passed"
