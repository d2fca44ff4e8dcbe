#!/usr/bin/env bash
# Flops with clip activity in the synthesized netlist of each block
#
# Usage: syn/pnr/flops.sh OUTDIR ACTIVITY NAME[:PARAM=VALUE,...]@SCOPE ...

set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 OUTDIR ACTIVITY NAME[:PARAM=VALUE,...]@SCOPE ..." >&2
  exit 2
fi
out=$1
activity=$2
shift 2

pnr_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(cd "$pnr_dir/../.." && pwd)
export TMPDIR=/tmp
status=0

for item in "$@"; do
  entry=${item%@*}
  scope=${item##*@}
  unit=${entry%%:*}
  params=""
  if [[ $entry == *:* ]]; then
    params=${entry#*:}
    params=${params//,/ }
  fi
  variant=$(echo "$entry" | tr ':,=' '___')
  rm -f "$out/$variant/flops.txt"

  # Synthesize only, keeping a layout that is already there
  if ! "$pnr_dir/layout.sh" "$out" "$entry" synth; then
    echo "flops: FAIL, $entry did not synthesize"
    status=1
    continue
  fi
  work=$(cd "$out/$variant" && pwd)

  echo "flops: $entry, activity from $scope"
  if ! make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo_dir/syn/config.mk" \
    WORK_HOME="$work" UNIT="$unit" UNIT_PARAMS="$params" UNIT_RTL_DIR="$work/rtl" NUM_CORES="${NUM_CORES:-3}" \
    run RUN_SCRIPT="$pnr_dir/flop_share.tcl" RUN_LOG_NAME_STEM=flops \
    PNR_REPORT="$work/flops.txt" PNR_ACTIVITY="$activity" \
    PNR_SCOPE="tb_rsl_venc/${scope//.//}" >"$work/flops.log" 2>&1; then
    tail -n 20 "$work/flops.log"
    echo "flops: FAIL, $entry (see $work/flops.log)"
    status=1
    continue
  fi
  grep '^flop activity:' "$work/flops.log"
done
exit $status
