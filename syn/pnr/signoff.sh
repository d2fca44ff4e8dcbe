#!/usr/bin/env bash
# Timing, routing and power figures of laid-out blocks
#
# Usage: syn/pnr/signoff.sh OUTDIR VCD ACTIVITY NAME[:PARAM=VALUE,...]@SCOPE ...

set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 OUTDIR VCD ACTIVITY NAME[:PARAM=VALUE,...]@SCOPE ..." >&2
  exit 2
fi
out=$1
vcd=$2
activity=$3
shift 3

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
  work=$out/$variant
  report=$work/signoff.txt
  rm -f "$report"

  if [ ! -f "$work/results/asap7/$unit/base/6_final.odb" ]; then
    echo "signoff: $entry has no final layout, skipped"
    status=1
    continue
  fi

  # The testbench instance is the VCD scope, with / between levels
  echo "signoff: $entry, activity from ${scope:-nowhere}"
  if ! make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo_dir/syn/config.mk" \
    WORK_HOME="$(cd "$work" && pwd)" UNIT="$unit" UNIT_PARAMS="$params" UNIT_RTL_DIR="$(cd "$work" && pwd)/rtl" \
    run RUN_SCRIPT="$pnr_dir/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
    PNR_REPORT="$(cd "$work" && pwd)/signoff.txt" PNR_VCD="${scope:+$vcd}" PNR_ACTIVITY="$activity" \
    PNR_SCOPE="tb_rsl_venc/${scope//.//}" >"$work/signoff.log" 2>&1; then
    tail -n 20 "$work/signoff.log"
    echo "signoff: FAIL, $entry (see $work/signoff.log)"
    status=1
  fi
done
exit $status
