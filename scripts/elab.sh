#!/usr/bin/env bash
# yosys reads each lint top through read_slang and fails on latches, loops, undriven or multiply driven nets
set -u
status=0
count=0
mkdir -p build/elab
for entry in $1; do
  top=${entry%%:*}
  flist=${entry#*:}
  count=$((count + 1))
  log=build/elab/$top.log
  il=build/elab/$top.il
  if ! yosys -q -l "$log" -p "read_slang -D SYNTHESIS -f $flist --top $top; hierarchy -check -top $top; proc; flatten; opt_clean; check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; write_rtlil $il" >/dev/null 2>&1; then
    echo "ELAB FAIL $top (see $log)"
    grep -E "ERROR|Warning|warning|error" "$log" | head -20
    status=1
    continue
  fi
  # the frontend ties every undriven bit to x, so any x constant marks an undriven net
  undriven=$(grep -E "^  connect .*[0-9]+'[01]*x" "$il" | head -20)
  if [[ -n $undriven ]]; then
    echo "ELAB FAIL $top: undriven nets"
    echo "$undriven"
    status=1
    continue
  fi
  echo "elab clean: $top"
done
if [[ $count -eq 0 ]]; then
  echo "ELAB FAIL no tops"
  exit 1
fi
exit $status
