#!/usr/bin/env bash
# verilator -Wall and slang on every lint top, waivers in the sources with their reasons, and the
# verible layout of every rtl source
set -uo pipefail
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

# layout, compared with the formatter's own output because --verify passes a file it cannot parse
read -r -a format <<<"${3:-}"
sources=0
if ! command -v "${format[0]:-}" >/dev/null 2>&1; then
  echo "LINT FAIL verible formatter ${format[0]:-} is not installed"
  status=1
else
  for file in $2; do
    sources=$((sources + 1))
    if [[ ! -f $file ]]; then
      echo "LINT FAIL $file is missing"
      status=1
    elif ! "${format[@]}" --failsafe_success=false "$file" | cmp -s - "$file"; then
      echo "LINT FAIL verible layout of $file (make format rewrites it)"
      status=1
    fi
  done
  if [[ $sources -eq 0 ]]; then
    echo "LINT FAIL no rtl sources"
    status=1
  fi
fi

[[ $status -eq 0 ]] && echo "lint clean: $count tops, layout of $sources rtl sources"
exit $status
