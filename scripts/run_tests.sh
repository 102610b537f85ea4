#!/usr/bin/env bash
# runs each make test target, a known failure is reported but does not fail the run
set -u
tests=$1
known=$2
passed=0
failed=0
known_failed=0
failures=()
mkdir -p build/logs
for t in $tests; do
  log=build/logs/$t.log
  if make --no-print-directory "$t" >"$log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  if [[ " $known " == *" $t "* ]]; then
    if [[ $result == PASS ]]; then
      echo "KNOWN-ISSUE-NOW-PASSES $t"
      passed=$((passed + 1))
    else
      echo "KNOWN-ISSUE $t (see README known issues)"
      known_failed=$((known_failed + 1))
    fi
    continue
  fi
  echo "$result $t"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$t")
    tail -n 20 "$log"
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
