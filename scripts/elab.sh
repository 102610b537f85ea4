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

# the design rules allow no divide on signals, so no divider may outlive constant folding anywhere
# in the whole design; the hierarchy is kept so that each divider names its module, and a missing
# or unparsed count fails
top=apz_scppm
flist=rtl/apz_scppm.f
log=build/elab/dividers.log
list=build/elab/dividers.txt
cells='t:$div t:$mod t:$divfloor t:$modfloor'
rm -f "$log" "$list"
if ! yosys -q -l "$log" -p "read_slang --keep-hierarchy -D SYNTHESIS -f $flist --top $top; hierarchy -check -top $top; proc; opt; wreduce; opt; tee -q -o $list select -list $cells; select -count $cells" >/dev/null 2>&1; then
  echo "ELAB FAIL dividers of $top (see $log)"
  grep -E "ERROR|error" "$log" | head -20
  exit 1
fi
dividers=$(sed -n 's/^\([0-9][0-9]*\) objects\.$/\1/p' "$log")
if [[ ! $dividers =~ ^[0-9]+$ ]] || [[ ! -f $list ]]; then
  echo "ELAB FAIL dividers of $top: no count in $log"
  exit 1
fi
listed=$(grep -c . "$list")
unparsed=$(grep -v -E '^[^/ ]+/[^ ]+$' "$list" | grep -c .)
if [[ $listed -ne $dividers ]] || [[ $unparsed -ne 0 ]]; then
  echo "ELAB FAIL dividers of $top: count $dividers against $listed listed, $unparsed unparsed"
  exit 1
fi
if [[ $dividers -ne 0 ]]; then
  echo "ELAB FAIL $top keeps $dividers dividers (module/cell):"
  cat "$list"
  status=1
else
  echo "no dividers: $top"
fi
exit $status
