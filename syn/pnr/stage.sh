#!/usr/bin/env bash
# Timing and clock trees of a layout at the last step it finished
#
# Usage: syn/pnr/stage.sh OUTDIR NAME[:PARAM=VALUE,...]

set -uo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 OUTDIR NAME[:PARAM=VALUE,...]" >&2
  exit 2
fi
entry=$2
pnr_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(cd "$pnr_dir/../.." && pwd)
export TMPDIR=/tmp
unit=${entry%%:*}
params=""
if [[ $entry == *:* ]]; then
  params=${entry#*:}
  params=${params//,/ }
fi
variant=$(echo "$entry" | tr ':,=' '___')
if [ ! -d "$1/$variant" ]; then
  echo "stage: FAIL, $entry has no layout in $1"
  exit 1
fi
work=$(cd "$1/$variant" && pwd)
results=$work/results/asap7/$unit/base

# Take the last of global routing, the clock tree and placement that finished
stage=""
for candidate in 5_1_grt 4_cts 3_place; do
  if [ -f "$results/$candidate.odb" ] && [ -f "$results/$candidate.sdc" ]; then
    stage=$candidate
    break
  fi
done
if [ -z "$stage" ]; then
  echo "stage: FAIL, $entry has not finished placement"
  exit 1
fi

echo "stage: $entry after $stage"
if ! make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo_dir/syn/config.mk" \
  WORK_HOME="$work" UNIT="$unit" UNIT_PARAMS="$params" UNIT_RTL_DIR="$work/rtl" \
  run RUN_SCRIPT="$pnr_dir/stage.tcl" RUN_LOG_NAME_STEM=stage \
  PNR_STAGE="$stage" PNR_REPORT="$work/stage.txt" >"$work/stage.log" 2>&1; then
  tail -n 20 "$work/stage.log"
  echo "stage: FAIL, $entry (see $work/stage.log)"
  exit 1
fi
cat "$work/stage.txt"
