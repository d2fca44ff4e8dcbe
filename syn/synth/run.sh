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
cd "$repo_dir"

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

# Modules synthesized on their own, at most three at a time, and linked under
# every instance. Each has no parameters or only NUM_LANES and widths derived from
# it, and takes the build's lane count, so every instance is the same netlist.
# The repeated ones are synthesized once, and rsl_ent only to run beside the others.
separate=(rsl_rcount_counter rsl_chain rsl_qpre rsl_ent rsl_dct_lane rsl_tokenize rsl_qmul rsl_code)
jobs=${SYNTH_JOBS:-3}
lanes=$(echo "$*" | grep -o -E 'NUM_LANES=[0-9]+' || true)
for module in "${separate[@]}"; do
  header=$(awk -v name="$module" '$1 == "module" && $2 == name { on = 1 } on { print } on && /\) \($|^module [a-z_0-9]+ \($/ { exit }' \
    "$repo_dir/rtl/$module.v" 2>/dev/null)
  if [ -z "$header" ]; then
    echo "synth: FAIL, $module is missing" >&2
    exit 1
  fi
  if echo "$header" | grep -E '^\s*parameter' | grep -v -q -E 'parameter (NUM_LANES|[A-Z_]+_W) ='; then
    echo "synth: FAIL, $module has a parameter other than NUM_LANES and its widths, so it cannot be synthesized once" >&2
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
macros=$(printf 'include %s\nprint-macros:\n\t@echo $(RAM_MACROS)\n' "$repo_dir/syn/config.mk" |
  make --no-print-directory -s -f - print-macros)
if [ -z "$macros" ]; then
  echo "synth: FAIL, syn/config.mk lists no RAM macros" >&2
  exit 1
fi
macro_libs=""
for macro in $macros; do
  macro_libs="$macro_libs $lib_dir/$macro.lib"
done
for lib in $libs $macro_libs; do
  if [ ! -f "$lib" ]; then
    echo "synth: FAIL, $lib is missing" >&2
    exit 1
  fi
done
period=$(awk '$1 == "set" && $2 == "clock_period" { print $3 }' "$repo_dir/syn/constraint.sdc")
if ! [[ $period =~ ^[0-9]+$ ]]; then
  echo "synth: FAIL, no clock period in syn/constraint.sdc" >&2
  exit 1
fi
export REPO_DIR=$repo_dir SYNTH_LIBS=$libs SYNTH_MACRO_LIBS=$macro_libs SYNTH_PERIOD=$period
export SYNTH_DONT_USE='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

# Start from a clean work area so no stale netlist is timed, unless only the
# timing of the last synthesis is asked for (SYNTH_TIMING_ONLY=1)
timing_only=${SYNTH_TIMING_ONLY:-0}
if [ "$timing_only" != 1 ]; then
  rm -rf "$work"
fi
mkdir -p "$work"

# Synthesize one part in the background, the others left as black boxes
synth_part() {
  local name=$1 part_params=$2
  mkdir -p "$work/$name"
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$work/$name/abc.constr"
  SYNTH_OUT=$work/$name SYNTH_TOP=$name SYNTH_BLACKBOXES="${separate[*]}" \
    SYNTH_PARAMS=$part_params /usr/bin/time -v -o "$work/$name/time.txt" \
    yosys -q -c "$synth_dir/synth.tcl" -l "$work/$name/yosys.log" >"$work/$name/stdout.log" 2>&1
}

# Report how a part ended
part_done() {
  local name=$1 status=$2
  if [ "$status" -eq 0 ]; then
    echo "synth: $name done, $(grep -E 'Elapsed|Maximum resident' "$work/$name/time.txt" |
      sed -E 's/^\s+//' | paste -sd ' ')"
  else
    tail -n 20 "$work/$name/yosys.log"
    echo "synth: FAIL, synthesis of $name stopped (see $work/$name/yosys.log)"
    failed=1
  fi
}

names=(rsl_venc "${separate[@]}")
if [ "$timing_only" = 1 ]; then
  echo "synth: timing the netlists of the last synthesis in $work"
else
  # Synthesize the rest of the design and the separate modules, largest first
  echo "synth: synthesizing rsl_venc ${params:+($params) }in $work, $jobs parts at a time"
  start=$SECONDS
  declare -A running=()
  failed=0
  for name in "${names[@]}"; do
    while [ ${#running[@]} -ge "$jobs" ]; do
      status=0
      wait -n -p finished || status=$?
      part_done "${running[$finished]}" $status
      unset "running[$finished]"
    done
    part_params=""
    if [ "$name" = rsl_venc ]; then
      part_params=$params
    elif grep -q -E '^\s*parameter NUM_LANES' "$repo_dir/rtl/$name.v"; then
      part_params=$lanes
    fi
    synth_part "$name" "$part_params" &
    running[$!]=$name
  done
  for pid in "${!running[@]}"; do
    status=0
    wait "$pid" || status=$?
    part_done "${running[$pid]}" $status
  done
  [ $failed -eq 0 ] || exit 1
  echo "synth: synthesis done in $((SECONDS - start)) s"
fi

# Drop the parameters that Yosys leaves on every instance of a separate module,
# which OpenSTA cannot read. The modules have none of their own.
for name in "${names[@]}"; do
  awk -v names="${separate[*]}" '
    BEGIN { split(names, list, " "); for (i in list) separate[list[i]] = 1 }
    skipping && /^  \) / { sub(/^  \) /, "  " type " "); print; skipping = 0; next }
    skipping { next }
    /^  [a-z_]+ #\($/ && ($1 in separate) { skipping = 1; type = $1; next }
    { print }
  ' "$work/$name/netlist.v" >"$work/$name/netlist_linked.v"
  cat "$work/$name/netlist_linked.v"
done >"$work/netlist.v"

# Time one netlist in OpenSTA
run_sta() {
  local name=$1 top=$2 netlists=$3 model_libs=$4 model_counts=$5 model_out=$6
  mkdir -p "$work/timing_$name"
  if ! SYNTH_WORK=$work/timing_$name SYNTH_TOP=$top SYNTH_NETLISTS=$netlists \
    SYNTH_SDC=$repo_dir/syn/constraint.sdc SYNTH_MODEL_LIBS=$model_libs \
    SYNTH_MODEL_COUNTS=$model_counts SYNTH_MODEL_OUT=$model_out \
    /usr/bin/time -v -o "$work/timing_$name/time.txt" \
    sta -no_splash -exit "$synth_dir/timing.tcl" >"$work/timing_$name/timing.log" 2>&1; then
    tail -n 20 "$work/timing_$name/timing.log"
    echo "synth: FAIL, timing of $name stopped (see $work/timing_$name/timing.log)"
    exit 1
  fi

  # Refuse a netlist that links with a module or cell missing
  if grep -i -E 'not found|black ?box|error' "$work/timing_$name/timing.log"; then
    echo "synth: FAIL, $name did not link whole (see $work/timing_$name/timing.log)"
    exit 1
  fi
  echo "synth: $name timed, $(grep -E 'Elapsed|Maximum resident' "$work/timing_$name/time.txt" |
    sed -E 's/^\s+//' | paste -sd ' ')"
}

# Time the counter on its own and the rest of the design with the counter as a
# timing model, because the whole netlist at once needs more memory than OpenSTA
# is given here. The counter's own paths are timed against the port budgets.
echo "synth: timing at the WC corner against syn/constraint.sdc"
start=$SECONDS
counter_parts=(rsl_rcount_counter rsl_chain rsl_tokenize rsl_qmul rsl_code)
counter_netlists=""
for name in "${counter_parts[@]}"; do
  counter_netlists="$counter_netlists $work/$name/netlist_linked.v"
done
run_sta rsl_rcount_counter rsl_rcount_counter "$counter_netlists" "" "" \
  "$work/rsl_rcount_counter.lib"
counter_counts=$(awk '$1 == "unit" { cells += $4; flops += $5 } END { print cells, flops }' \
  "$work/timing_rsl_rcount_counter/timing.txt")
top_netlists=""
for name in "${names[@]}"; do
  if [ "$name" != rsl_rcount_counter ]; then
    top_netlists="$top_netlists $work/$name/netlist_linked.v"
  fi
done
run_sta rsl_venc rsl_venc "$top_netlists" "$work/rsl_rcount_counter.lib" \
  "rsl_rcount_counter $counter_counts" ""

# Time the whole netlist in one run as well when asked (SYNTH_FLAT=1). OpenSTA then
# needs about 9 GB, so it is left out by default.
flat=${SYNTH_FLAT:-0}
if [ "$flat" = 1 ]; then
  all_netlists=""
  for name in "${names[@]}"; do
    all_netlists="$all_netlists $work/$name/netlist_linked.v"
  done
  run_sta flat rsl_venc "$all_netlists" "" "" ""
fi
echo "synth: timing done in $((SECONDS - start)) s"

# Write the report
"$synth_dir/report.py" "$work/timing_rsl_venc/timing.txt" \
  "rsl_venc ${params:-default build}, counters as timing models" "$work/report.md"
"$synth_dir/report.py" "$work/timing_rsl_rcount_counter/timing.txt" \
  "rsl_rcount_counter on its own, ports at the constraint budgets" "$work/report_counter.md"
cat "$work/report_counter.md" >>"$work/report.md"
if [ "$flat" = 1 ]; then
  "$synth_dir/report.py" "$work/timing_flat/timing.txt" \
    "rsl_venc ${params:-default build}, whole netlist in one run" "$work/report_flat.md"
  cat "$work/report_flat.md" >>"$work/report.md"
fi
