# the crossbar with its conflict tree, against the text before it, at the
# parameters of the extrinsic memory's data crossbars, run from the top of the tree:
# eqy -f -j 4 -d build/eqy/xbar_conflict dv/formal/xbar_conflict.eqy
[gold]
!mkdir -p build/eqy && git show 0d1bbd8fb76f:rtl/apz_ileave_xbar.sv >build/eqy/apz_ileave_xbar_before.sv
read_slang -G DATA_W=22 build/eqy/apz_ileave_xbar_before.sv --top apz_ileave_xbar
prep -top apz_ileave_xbar

[gate]
read_slang -G DATA_W=22 rtl/apz_ileave_xbar.sv --top apz_ileave_xbar
prep -top apz_ileave_xbar

[strategy sby]
use sby
depth 1
engine smtbmc yices
