#!/usr/bin/env bash
# Run a set of top-level tests from the test list
set -uo pipefail

binary=${1:?usage: run_tests.sh BINARY SET LOGDIR [RUN_FLAGS...]}
set_name=${2:?}
logs=${3:?}
shift 3
list=$(dirname "$0")/tests.txt
limit=${TB_TIME_LIMIT:-1800}
jobs=${TB_TEST_JOBS:-1}

if [[ ! -x $binary ]]; then
  echo "run_tests: $binary was not built"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$logs"

# Run one test alone, bounded in wall time, from random initial state, and
# print its outcome when it ends
run_one() {
  local name=$1 plusargs=$2
  shift 2
  local log=$logs/$name.log start=$SECONDS status summary
  # The test's seed also seeds the simulator's own random numbers
  if [[ $plusargs =~ \+seed=([0-9]+) ]]; then
    plusargs="$plusargs +verilator+seed+${BASH_REMATCH[1]}"
  fi
  timeout "$limit" "$binary" "$@" $plusargs +verilator+coverage+file+"$logs/$name.dat" \
    >"$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log"; then
    echo pass >"$log.result"
    echo "PASS $name (${summary:-no summary}, $((SECONDS - start)) s)"
  else
    echo fail >"$log.result"
    echo "FAIL $name (exit $status, ${summary:-no summary}, $((SECONDS - start)) s), log $log"
    grep -E 'FAIL|Assertion|%Error|error' "$log" | head -n 8 | sed 's/^/    /'
  fi
  grep -E '^  speed:|^cycles per 8x8|^mean slice fill|^clock-enable duty' "$log" | sed "s/^/    $name: /" || true
}

# Start the set's tests, at most $jobs at a time
names=()
running=0
while read -r name sets plusargs; do
  [[ -z $name || $name == \#* ]] && continue
  [[ ,$sets, == *,$set_name,* ]] || continue
  names+=("$name")
  rm -f "$logs/$name.log.result"
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" "$plusargs" "$@" &
  running=$((running + 1))
done <"$list"
wait

# Count outcomes in list order
passed=0
failed=0
failures=()
for name in "${names[@]}"; do
  if [[ $(cat "$logs/$name.log.result" 2>/dev/null) == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
done
[[ ${#failures[@]} -gt 0 ]] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
