#!/usr/bin/env bash
# Rossland-VENC unit synthesis and timing
#
# Usage: syn/units/unit.sh UNIT [PARAM=VALUE ...]

set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 UNIT [PARAM=VALUE ...]" >&2
  exit 2
fi
unit=$1
shift
params="$*"

unit_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(cd "$unit_dir/../.." && pwd)
rtl_dir=${UNIT_RTL_DIR:-$repo_dir/rtl}
variant=$(echo "$unit $params" | tr ' =,' '___' | sed 's/_*$//')
work=${SYNTH_WORK:-$repo_dir/build/synth}/$variant
cores=${NUM_CORES:-2}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ]; then
  echo "unit: FLOW_HOME is not set" >&2
  exit 1
fi

# Start from a clean work area so no stale netlist is timed
rm -rf "$work"
mkdir -p "$work"
cat "$unit_dir/../constraint.sdc" "$unit_dir/reset.sdc" >"$work/constraint.sdc"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$unit_dir/config.mk" WORK_HOME="$work"
  UNIT="$unit" UNIT_PARAMS="$params" UNIT_RTL_DIR="$rtl_dir" NUM_CORES="$cores")

# Synthesize
echo "unit: synthesizing $unit ${params:+($params) }from $rtl_dir in $work"
start=$SECONDS
if ! "${flow[@]}" synth >"$work/flow.log" 2>&1; then
  tail -n 30 "$work/flow.log"
  echo "unit: FAIL, synthesis of $unit stopped (see $work/flow.log)"
  exit 1
fi
echo "unit: synthesis done in $((SECONDS - start)) s"

# Time the netlist
echo "unit: timing $unit at the WC corner"
if ! "${flow[@]}" run RUN_SCRIPT="$unit_dir/report.tcl" RUN_LOG_NAME_STEM=unit_timing \
  UNIT_REPORT="$work/report.md" >"$work/timing.log" 2>&1; then
  tail -n 30 "$work/timing.log"
  echo "unit: FAIL, timing of $unit stopped (see $work/timing.log)"
  exit 1
fi

# Collect latch, loop and driver warnings from synthesis and timing
logs=$(find "$work/logs" -name '1_*.log')
{
  echo
  echo "Warnings:"
  grep -h -i -E "latch inferred|logic loop|combinational loop|conflicting driver|no driver|undriven" \
    $logs "$work/timing.log" |
    sed -E 's/^ *//; s/ ?\[[0-9]+\]//g' | sort | uniq -c | sed 's/^ */    /' || echo "    none"
} >>"$work/report.md"

cat "$work/report.md"
