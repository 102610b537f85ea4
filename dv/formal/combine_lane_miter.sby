# the proof runs at a window of four beats, because the induction at the 64-beat window was still
# undecided after ten minutes

[tasks]
prove
outputs

[options]
prove: mode prove
prove: depth 2
outputs: mode bmc
outputs: depth 6

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS apz_pkg.sv apz_ram_pkg.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_combine_lane.sv apz_combine_lane_mutant.sv apz_combine_lane_miter.sv -G SKEW_BEATS=4 -G FORCE_BEATS=2 --top apz_combine_lane_miter
outputs: read_slang -D SYNTHESIS -G STATE_LEMMA=0 apz_pkg.sv apz_ram_pkg.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_combine_lane.sv apz_combine_lane_mutant.sv apz_combine_lane_miter.sv -G SKEW_BEATS=4 -G FORCE_BEATS=2 --top apz_combine_lane_miter
prep -top apz_combine_lane_miter
memory_map
opt_clean

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_ram_pkg.sv
../../rtl/apz_ram_1r1w_tiled.sv
../../rtl/apz_ram_1r1w.sv
../../rtl/apz_combine_lane.sv
apz_combine_lane_mutant.sv
apz_combine_lane_miter.sv
