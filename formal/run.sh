#!/usr/bin/env bash
# Rossland-VENC formal proofs

set -uo pipefail

build="${1:-build}/formal"
limit="${FORMAL_TIMEOUT:-300}"
jobs="${FORMAL_JOBS:-2}"
shift || true
filter=("$@")

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

if ! command -v sby >/dev/null; then
  echo "formal: FAIL, sby is not on PATH"
  exit 1
fi

mkdir -p "$build"
rm -f "$build"/*.result

# Run one task under a wall-clock limit and report it with its depth
run_task() {
  local sby_file="$1" name="$2" task="$3"
  local task_args=() config mode depth engine start rc seconds status result
  if [ -n "$task" ]; then
    task_args=("$task")
  fi
  config=$(sby --dumpcfg "$sby_file" "${task_args[@]}")
  mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
  depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' <<<"$config")
  echo "formal: $name ($mode, $engine) running"

  # Give the chain proofs four times the limit, because their induction steps alone take
  # about ten and fourteen minutes while every other task ends within two
  local task_limit=$limit
  if [ "$name" = chain_lanes16 ] || [ "$name" = chain_lanes24 ]; then
    task_limit=$((limit * 4))
  fi

  start=$SECONDS
  timeout --kill-after=10 "$task_limit" sby -f -d "$build/$name" "$sby_file" "${task_args[@]}" \
    >"$build/$name.log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))
  status=$(awk '{ print $1; exit }' "$build/$name/status" 2>/dev/null)
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    status="TIMEOUT"
  fi

  case "$mode:$status" in
    prove:PASS) result="PASS, proved (unbounded)" ;;
    bmc:PASS) result="PASS, bounded, no failure within depth ${depth:-20}" ;;
    cover:PASS) result="PASS, every cover reached within depth ${depth:-20}" ;;
    *) result="FAIL (${status:-ERROR})" ;;
  esac
  {
    echo "formal: $name $result, ${seconds} s, $engine"
    if [[ "$result" != PASS* ]]; then
      grep -E "failed assertion|unreached cover|counterexample trace|ERROR" "$build/$name.log" |
        sed 's/^/formal:   /' | head -n 8
    fi
  } | tee "$build/$name.result"
}

# Start every selected task, at most $jobs at a time
started=$SECONDS
count=0
# A filter word names a proof (every task of it) or one task
selected() {
  [ "${#filter[@]}" -eq 0 ] || [[ " ${filter[*]} " =~ " $1 " ]] || [[ " ${filter[*]} " =~ " $2 " ]]
}

for sby_file in formal/*/*.sby; do
  proof=$(basename "$sby_file" .sby)
  tasks=$(sby --dumptasks "$sby_file")
  for task in $tasks; do
    name="$proof${task:+_$task}"
    selected "$proof" "$name" || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_task "$sby_file" "$name" "$task" &
    count=$((count + 1))
  done
  if [ -z "$tasks" ] && selected "$proof" "$proof"; then
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_task "$sby_file" "$proof" "" &
    count=$((count + 1))
  fi
done
wait

# Count the results
passed=$(cat "$build"/*.result 2>/dev/null | grep -c "^formal: [^ ]* PASS")
failed=$(cat "$build"/*.result 2>/dev/null | grep -c "^formal: [^ ]* FAIL")
failures=$(cat "$build"/*.result 2>/dev/null | awk '$3 == "FAIL" { printf " %s", $2 }')
missing=$((count - passed - failed))
if [ "$missing" -ne 0 ]; then
  echo "formal: $missing tasks gave no result"
  failed=$((failed + missing))
fi
if [ -n "$failures" ]; then
  echo "formal: failed:$failures"
fi
echo "formal: $passed passed, $failed failed, $((SECONDS - started)) s with $jobs jobs"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
