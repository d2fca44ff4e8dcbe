#!/usr/bin/env bash
# Layout of one block through the stock flow
#
# Usage: syn/pnr/layout.sh OUTDIR NAME[:PARAM=VALUE,...] [FLOW_TARGET]

set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 OUTDIR NAME[:PARAM=VALUE,...] [FLOW_TARGET]" >&2
  exit 2
fi
out=$1
entry=$2
target=${3:-finish}

pnr_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(cd "$pnr_dir/../.." && pwd)
unit=${entry%%:*}
params=""
if [[ $entry == *:* ]]; then
  params=${entry#*:}
  params=${params//,/ }
fi
variant=$(echo "$entry" | tr ':,=' '___')
work=$(mkdir -p "$out/$variant" && cd "$out/$variant" && pwd)
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ]; then
  echo "layout: FLOW_HOME is not set" >&2
  exit 1
fi

# Copy the RTL with its times so that a rerun continues where the last one stopped
mkdir -p "$work/rtl"
cp -p "$repo_dir"/rtl/*.v "$repo_dir"/rtl/*.vh "$work/rtl/"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo_dir/syn/config.mk"
  WORK_HOME="$work" UNIT="$unit" UNIT_PARAMS="$params" UNIT_RTL_DIR="$work/rtl"
  NUM_CORES="${NUM_CORES:-3}")

# Synthesize first and stop a block too large to lay out here
echo "layout: $unit ${params:+($params) }to $target in $work on ${NUM_CORES:-3} cores"
start=$SECONDS
if ! "${flow[@]}" synth >>"$work/flow.log" 2>&1; then
  tail -n 20 "$work/flow.log"
  echo "layout: FAIL, synthesis of $unit stopped (see $work/flow.log)"
  exit 1
fi
cells=$(awk '$NF == "cells" { count = $1 } END { print count }' \
  "$work/reports/asap7/$unit/base/synth_stat.txt")
if [ -z "$cells" ]; then
  echo "layout: FAIL, no cell count in the synthesis report of $unit"
  exit 1
fi
echo "layout: $unit has $cells cells after synthesis"
if [ "$cells" -gt "${PNR_MAX_CELLS:-70000}" ]; then
  echo "layout: FAIL, $unit is past ${PNR_MAX_CELLS:-70000} cells, so take it by its sub-modules"
  exit 1
fi

# Place, build the clock tree, route and report
if ! "${flow[@]}" "$target" >>"$work/flow.log" 2>&1; then
  tail -n 20 "$work/flow.log"
  echo "layout: FAIL, $unit stopped after $((SECONDS - start)) s (see $work/flow.log)"
  exit 1
fi
echo "layout: $unit reached $target in $((SECONDS - start)) s"
