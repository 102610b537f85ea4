[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL apz_pkg.sv apz_ram_pkg.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_combine_lane.sv apz_combine.sv apz_combine_formal.sv --top apz_combine_formal
prep -top apz_combine_formal

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_ram_pkg.sv
../../rtl/apz_ram_1r1w_tiled.sv
../../rtl/apz_ram_1r1w.sv
../../rtl/apz_combine_lane.sv
../../rtl/apz_combine.sv
apz_combine_formal.sv
