#!/usr/bin/env bash
# verilator -Wall and slang on every lint top; waivers live in the sources with their reasons
set -u
status=0
count=0
for entry in $1; do
  top=${entry%%:*}
  flist=${entry#*:}
  count=$((count + 1))
  if ! verilator --lint-only --quiet-stats -Wall -f "$flist" --top-module "$top"; then
    echo "LINT FAIL verilator $top"
    status=1
  fi
  if ! slang -f "$flist" --top "$top" --error-limit 20 -Werror -q; then
    echo "LINT FAIL slang $top"
    status=1
  fi
done
if [[ $count -eq 0 ]]; then
  echo "LINT FAIL no lint tops"
  exit 1
fi
[[ $status -eq 0 ]] && echo "lint clean: $count tops"
exit $status
