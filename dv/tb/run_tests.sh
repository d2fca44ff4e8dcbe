#!/usr/bin/env bash
# Run a set of top-level tests from the test list
set -uo pipefail

binary=${1:?usage: run_tests.sh BINARY SET LOGDIR [RUN_FLAGS...]}
set_name=${2:?}
logs=${3:?}
shift 3
list=$(dirname "$0")/tests.txt
limit=${TB_TIME_LIMIT:-1800}

if [[ ! -x $binary ]]; then
  echo "run_tests: $binary was not built"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$logs"

passed=0
failed=0
failures=()
while read -r name sets plusargs; do
  [[ -z $name || $name == \#* ]] && continue
  [[ ,$sets, == *,$set_name,* ]] || continue
  log=$logs/$name.log
  # The test's seed also seeds the simulator's own random numbers
  if [[ $plusargs =~ \+seed=([0-9]+) ]]; then
    plusargs="$plusargs +verilator+seed+${BASH_REMATCH[1]}"
  fi
  start=$SECONDS
  # Each test runs alone, bounded in wall time, from random initial state
  timeout "$limit" "$binary" "$@" $plusargs >"$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name (${summary:-no summary}, $((SECONDS - start)) s)"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL $name (exit $status, ${summary:-no summary}, $((SECONDS - start)) s), log $log"
    grep -E 'FAIL|Assertion|%Error|error' "$log" | head -n 8 | sed 's/^/    /'
  fi
  grep -E '^  speed:|^cycles per 8x8|^mean slice fill|^clock-enable duty' "$log" | sed "s/^/    $name: /" || true
done <"$list"

[[ ${#failures[@]} -gt 0 ]] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
