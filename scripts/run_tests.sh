#!/usr/bin/env bash
# reports the results the make test targets left in build/logs; a known failure does not fail the run
set -u
tests=$1
known=$2
logs=${BUILD:-build}/logs

passed=0
failed=0
known_failed=0
for t in $tests; do
  read -r result seconds 2>/dev/null <"$logs/$t.result" || result=FAIL
  seconds=${seconds:-0}
  if [[ " $known " == *" $t "* ]]; then
    if [[ $result == PASS ]]; then
      echo "KNOWN-ISSUE-NOW-PASSES $t (${seconds} s)"
      passed=$((passed + 1))
    else
      echo "KNOWN-ISSUE $t (listed in the README)"
      known_failed=$((known_failed + 1))
    fi
    continue
  fi
  echo "$result $t (${seconds} s)"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    tail -n 20 "$logs/$t.log"
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
