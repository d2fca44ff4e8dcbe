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
build=${TB_BUILD:-default}
known=" ${TB_KNOWN_FAIL:-} "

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
  local log=$logs/$name.log start=$SECONDS status summary listed=0
  [[ $known == *" $build:$name "* ]] && listed=1
  # The test's seed also seeds the simulator's own random numbers
  if [[ $plusargs =~ \+seed=([0-9]+) ]]; then
    plusargs="$plusargs +verilator+seed+${BASH_REMATCH[1]}"
  fi
  timeout "$limit" "$binary" "$@" $plusargs +verilator+coverage+file+"$logs/$name.dat" \
    >"$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log"; then
    if [[ $listed -eq 1 ]]; then
      # Fail a listed test that passes, so that the list and Known issues are brought up to date
      echo fail >"$log.result"
      echo "FAIL $name (${summary:-no summary}, $((SECONDS - start)) s): passed, but listed in TB_KNOWN_FAIL as $build:$name"
    else
      echo pass >"$log.result"
      echo "PASS $name (${summary:-no summary}, $((SECONDS - start)) s)"
    fi
  else
    if [[ $listed -eq 1 ]]; then
      echo known >"$log.result"
      echo "KNOWN FAIL $name (exit $status, ${summary:-no summary}, $((SECONDS - start)) s): known failure listed in Known issues, log $log"
    else
      echo fail >"$log.result"
      echo "FAIL $name (exit $status, ${summary:-no summary}, $((SECONDS - start)) s), log $log"
    fi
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
listed=0
failures=()
known_failures=()
for name in "${names[@]}"; do
  case $(cat "$logs/$name.log.result" 2>/dev/null) in
    pass) passed=$((passed + 1)) ;;
    known)
      listed=$((listed + 1))
      known_failures+=("$name")
      ;;
    *)
      failed=$((failed + 1))
      failures+=("$name")
      ;;
  esac
done
[[ ${#known_failures[@]} -gt 0 ]] && echo "known failures: ${known_failures[*]}"
[[ ${#failures[@]} -gt 0 ]] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed$([[ $listed -gt 0 ]] && echo ", $listed listed as known failures")"
[[ $failed -eq 0 && $((passed + listed)) -gt 0 ]]
