#!/usr/bin/env bash
# runs the make test targets, JOBS at a time; a known failure is reported but does not fail the run
set -u
tests=$1
known=$2
jobs=${JOBS:-4}
mkdir -p build/logs

run_one() {
  if make --no-print-directory "$1" >"build/logs/$1.log" 2>&1; then
    echo PASS >"build/logs/$1.result"
  else
    echo FAIL >"build/logs/$1.result"
  fi
}
export -f run_one

rm -f build/logs/*.result
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known_failed=0
for t in $tests; do
  result=$(cat "build/logs/$t.result" 2>/dev/null || echo FAIL)
  if [[ " $known " == *" $t "* ]]; then
    if [[ $result == PASS ]]; then
      echo "KNOWN-ISSUE-NOW-PASSES $t"
      passed=$((passed + 1))
    else
      echo "KNOWN-ISSUE $t (listed in the README)"
      known_failed=$((known_failed + 1))
    fi
    continue
  fi
  echo "$result $t"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    tail -n 20 "build/logs/$t.log"
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
