#!/usr/bin/env bash
# synthesizes the outer recursion step (forward and backward), and with the argument engine a whole
# window engine, for ASAP7 RVT at the slow corner and times it register to register with OpenSTA
set -euo pipefail
cd "$(dirname "$0")/../.."
out=build/outer/syn
mkdir -p "$out/lib"
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
rm -f "$out"/lib/*.lib
for cells in SIMPLE_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 AO_RVT_SS_nldm_211120 \
  OA_RVT_SS_nldm_211120; do
  zcat "$lib_dir/asap7sc7p5t_$cells.lib.gz" >"$out/lib/$cells.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"

# abc crashes when it merges several libraries itself, so it gets one file with all combinational cells
python3 - "$out" <<'PY'
import sys
out = sys.argv[1]
names = ["SIMPLE_RVT_SS_nldm_211120", "INVBUF_RVT_SS_nldm_220122", "AO_RVT_SS_nldm_211120",
         "OA_RVT_SS_nldm_211120"]
merged = ""
for number, name in enumerate(names):
    text = open(f"{out}/lib/{name}.lib").read()
    first_cell = text.index("\n  cell (")
    cells = text[first_cell:text.rindex("}")]
    merged += (text[:first_cell] if number == 0 else "") + cells
open(f"{out}/combinational.lib", "w").write(merged + "\n}\n")
PY

status=0
run() {
  local name=$1 top=$2 params=$3
  NAME=$name TOP=$top PARAMS=$params OUT=$out yosys -q -l "$out/$name.yosys.log" -c syn/outer/synth.tcl
  NAME=$name TOP=$top OUT=$out sta -no_init -exit syn/outer/timing.tcl 2>&1 | grep -v "^Warning" |
    tee "$out/$name.sta.log"
  grep -q "slack (MET)" "$out/$name.sta.log" || status=1
}
run alpha apz_outer_recursion "-G FORWARD=1"
run beta apz_outer_recursion "-G FORWARD=0"
if [[ ${1:-} == engine ]]; then
  run engine apz_outer_engine ""
fi
exit $status
