#!/usr/bin/env bash
# Rossland-VENC formal proofs

set -uo pipefail

build="${1:-build}/formal"
limit="${FORMAL_TIMEOUT:-600}"
shift || true
filter=("$@")

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

if ! command -v sby >/dev/null; then
  echo "formal: FAIL, sby is not on PATH"
  exit 1
fi

mkdir -p "$build"
passed=0
failed=0
failures=""

for sby_file in formal/*/*.sby; do
  proof=$(basename "$sby_file" .sby)
  if [ "${#filter[@]}" -ne 0 ] && [[ ! " ${filter[*]} " =~ " ${proof} " ]]; then
    continue
  fi
  tasks=$(sby --dumptasks "$sby_file")
  for task in ${tasks:-default}; do
    if [ -n "$tasks" ]; then
      name="${proof}_${task}"
      task_args=("$task")
    else
      name="$proof"
      task_args=()
    fi
    config=$(sby --dumpcfg "$sby_file" "${task_args[@]}")
    mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
    depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
    engine=$(awk '/^\[engines\]/ { getline; print; exit }' <<<"$config")
    echo "formal: $name ($mode, $engine) running"

    # Run one task under a wall-clock limit
    start=$SECONDS
    timeout --kill-after=10 "$limit" sby -f -d "$build/$name" "$sby_file" "${task_args[@]}" \
      >"$build/$name.log" 2>&1
    rc=$?
    seconds=$((SECONDS - start))
    status=$(awk '{ print $1; exit }' "$build/$name/status" 2>/dev/null)
    if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
      status="TIMEOUT"
    fi

    # Report the result with its depth
    case "$mode:$status" in
      prove:PASS) result="PASS, proved (unbounded)" ;;
      bmc:PASS) result="PASS, bounded, no failure within depth ${depth:-20}" ;;
      cover:PASS) result="PASS, every cover reached within depth ${depth:-20}" ;;
      *) result="FAIL (${status:-ERROR})" ;;
    esac
    echo "formal: $name $result, ${seconds} s"
    if [[ "$result" == PASS* ]]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      failures="$failures $name"
      grep -E "failed assertion|unreached cover|counterexample trace|ERROR" "$build/$name.log" |
        sed 's/^/formal:   /' | head -n 8
    fi
  done
done

if [ -n "$failures" ]; then
  echo "formal: failed:$failures"
fi
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
