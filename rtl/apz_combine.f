rtl/apz_pkg.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
rtl/apz_combine_lane.sv
rtl/apz_combine.sv
