#!/usr/bin/env bash
# synthesizes inner siso modules alone (default: the recursion step) for ASAP7 RVT at the slow
# corner and times them with OpenSTA
set -euo pipefail
cd "$(dirname "$0")/../.."
out=build/inner/syn
mkdir -p "$out/lib"
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
names="SIMPLE_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120"
rm -f "$out"/lib/*.lib
for cells in $names; do
  zcat "$lib_dir/asap7sc7p5t_$cells.lib.gz" >"$out/lib/$cells.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"

# abc takes one file with every combinational cell
python3 - "$out" $names <<'PY'
import sys
out, names = sys.argv[1], sys.argv[2:]
merged = ""
for number, name in enumerate(names):
    text = open(f"{out}/lib/{name}.lib").read()
    first_cell = text.index("\n  cell (")
    merged += (text[:first_cell] if number == 0 else "") + text[first_cell:text.rindex("}")]
open(f"{out}/combinational.lib", "w").write(merged + "\n}\n")
PY

status=0
for top in ${*:-apz_inner_rec}; do
  TOP=$top OUT=$out yosys -q -l "$out/$top.yosys.log" -c syn/inner/unit.tcl
  TOP=$top OUT=$out sta -no_init -exit syn/inner/timing.tcl | tee "$out/$top.sta.log"
  if grep -q "slack (VIOLATED)" "$out/$top.sta.log" || ! grep -q "slack (MET)" "$out/$top.sta.log"; then
    status=1
  fi
done
exit $status
