#!/usr/bin/env bash
# Rossland-VENC whole-design synthesis and timing
#
# Usage: syn/synth/run.sh [PARAM=VALUE ...]

set -euo pipefail

synth_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(cd "$synth_dir/../.." && pwd)
work=${SYNTH_WORK:-$repo_dir/build/syn}
params="$*"
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth: FLOW_HOME is not set" >&2
  exit 1
fi
for tool in yosys sta python3; do
  if ! command -v $tool >/dev/null; then
    echo "synth: FAIL, $tool is not on PATH" >&2
    exit 1
  fi
done

# Modules synthesized once on their own and linked under every instance.
# Each has no parameters, so every instance is the same netlist.
separate=(rsl_code rsl_rcount_counter)
for module in "${separate[@]}"; do
  if ! grep -q -E "^module $module \($" "$repo_dir/rtl/$module.v"; then
    echo "synth: FAIL, $module has parameters or is missing, so it cannot be synthesized once" >&2
    exit 1
  fi
done

# Slow-corner cells and the RAM macros behind rsl_spram
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs $lib_dir/asap7sc7p5t_$group"
done
macro_libs=""
for macro in fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram_512x8; do
  macro_libs="$macro_libs $lib_dir/$macro.lib"
done
for lib in $libs $macro_libs; do
  if [ ! -f "$lib" ]; then
    echo "synth: FAIL, $lib is missing" >&2
    exit 1
  fi
done
export REPO_DIR=$repo_dir SYNTH_LIBS=$libs SYNTH_MACRO_LIBS=$macro_libs SYNTH_PERIOD=2780
export SYNTH_DONT_USE='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

# Start from a clean work area so no stale netlist is timed
rm -rf "$work"
mkdir -p "$work"

# Synthesize one part in the background
synth_part() {
  local name=$1 top=$2 blackboxes=$3 part_params=$4
  mkdir -p "$work/$name"
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$work/$name/abc.constr"
  SYNTH_OUT=$work/$name SYNTH_TOP=$top SYNTH_BLACKBOXES=$blackboxes SYNTH_PARAMS=$part_params \
    /usr/bin/time -v -o "$work/$name/time.txt" \
    yosys -q -c "$synth_dir/synth.tcl" -l "$work/$name/yosys.log" >"$work/$name/stdout.log" 2>&1 &
  pids+=($!)
  names+=("$name")
}

# Synthesize the separate modules and the rest of the design at once
echo "synth: synthesizing rsl_venc ${params:+($params) }in $work"
start=$SECONDS
pids=()
names=()
for module in "${separate[@]}"; do
  synth_part "$module" "$module" "${separate[*]}" ""
done
synth_part rsl_venc rsl_venc "${separate[*]}" "$params"
status=0
for index in "${!pids[@]}"; do
  name=${names[$index]}
  if wait "${pids[$index]}"; then
    echo "synth: $name done, $(grep -E 'Elapsed|Maximum resident' "$work/$name/time.txt" | sed -E 's/^\s+//' | paste -sd ' ')"
  else
    tail -n 20 "$work/$name/yosys.log"
    echo "synth: FAIL, synthesis of $name stopped (see $work/$name/yosys.log)"
    status=1
  fi
done
[ $status -eq 0 ] || exit 1
echo "synth: synthesis done in $((SECONDS - start)) s"

# Time the linked netlists
echo "synth: timing at the WC corner against syn/constraint.sdc"
netlists=""
for name in "${names[@]}"; do
  netlists="$netlists $work/$name/netlist.v"
done
start=$SECONDS
if ! SYNTH_WORK=$work SYNTH_TOP=rsl_venc SYNTH_NETLISTS=$netlists \
  SYNTH_SDC=$repo_dir/syn/constraint.sdc \
  /usr/bin/time -v -o "$work/sta_time.txt" sta -no_splash -exit "$synth_dir/timing.tcl" \
  >"$work/timing.log" 2>&1; then
  tail -n 20 "$work/timing.log"
  echo "synth: FAIL, timing stopped (see $work/timing.log)"
  exit 1
fi
# Refuse a netlist that links with a module or cell missing
if grep -i -E 'not found|black ?box|error' "$work/timing.log"; then
  echo "synth: FAIL, the netlist did not link whole (see $work/timing.log)"
  exit 1
fi
echo "synth: timing done in $((SECONDS - start)) s"

# Write the report
"$synth_dir/report.py" "$work/timing.txt" "rsl_venc ${params:-default build}" "$work/report.md"
