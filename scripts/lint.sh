#!/usr/bin/env bash
# Lint the shipped builds
set -euo pipefail

cd "$(dirname "$0")/.."

waivers=scripts/verilator.vlt

# Pick the checker list that goes with a file list
checkers_for() {
  if [[ -n ${VHC_LINT_CHECKERS:-} ]]; then
    echo "$VHC_LINT_CHECKERS"
  elif [[ $1 == rtl/vhc_pc.f ]]; then
    echo rtl/chk_pc.f
  elif [[ $1 == rtl/vhc_pcd.f ]]; then
    echo rtl/chk_pcd.f
  else
    echo rtl/chk.f
  fi
}

# Fail on a missing list or listed file
check_list() {
  local list=$1
  local missing=0
  if [[ ! -f $list ]]; then
    echo "lint: file list $list not found" >&2
    return 1
  fi
  while read -r path; do
    if [[ ! -f $path ]]; then
      echo "lint: $list names $path, which does not exist" >&2
      missing=1
    fi
  done < <(sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "$list" | grep -v '^$')
  return $missing
}

# Run one step, keeping count of failures
failures=()
step() {
  local label=$1
  shift
  echo "lint: $label"
  if ! "$@"; then
    failures+=("$label")
  fi
}

# Run every linter on one list
lint_list() {
  local list=$1
  local top=$2
  shift 2
  local params=("$@")
  local name="$top${params[*]:+ ${params[*]}}"
  local checkers
  checkers=$(checkers_for "$list")

  echo "lint: $list top $name"
  if ! check_list "$list" || ! check_list "$checkers"; then
    failures+=("$name: file list")
    return 0
  fi

  step "$name: verilator -Wall" \
    verilator --lint-only -Wall --quiet-stats "${params[@]}" "$waivers" -f "$list" --top-module "$top"
  step "$name: verilator -Wall --assert with checkers" \
    verilator --lint-only -Wall --quiet-stats --assert "${params[@]}" "$waivers" -f "$list" -f "$checkers" \
    --top-module "$top"
  step "$name: slang" \
    slang -q -Wextra -Werror "${params[@]}" -f "$list" --top "$top"
  step "$name: slang with checkers" \
    slang -q -Wextra -Werror "${params[@]}" -f "$list" -f "$checkers" --top "$top"

  # The macros are black boxes here, so only the wrapper code around them is checked
  step "$name: slang with VHC_SYNTH_MACROS" \
    slang -q -Wextra -Werror -DVHC_SYNTH_MACROS --ignore-unknown-modules "${params[@]}" -f "$list" \
    --top "$top"
}

for tool in verilator slang; do
  if ! command -v "$tool" > /dev/null; then
    echo "lint: $tool not found on PATH" >&2
    exit 1
  fi
done

# Lint a list given as FILELIST TOP [-GNAME=VALUE...], or every build
if [[ $# -ge 2 ]]; then
  lint_list "$@"
else
  for build in ${VHC_BUILDS:-se de pc pcd}; do
    if [[ $build == pc ]]; then
      lint_list rtl/vhc_pc.f vhc_pc_top
    elif [[ $build == pcd ]]; then
      lint_list rtl/vhc_pcd.f vhc_pcd_top
      lint_list rtl/vhc_pcd.f vhc_pcd_top -GMAX_ROW_LEN=16 -GMAX_PIXELS=256
    else
      lint_list "rtl/vhc_$build.f" "vhc_$build"
    fi
  done
fi

if [[ ${#failures[@]} -gt 0 ]]; then
  for failure in "${failures[@]}"; do
    echo "lint: FAILED $failure" >&2
  done
  exit 1
fi
echo "lint: passed"
