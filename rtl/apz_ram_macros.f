rtl/apz_ram_pkg.sv
rtl/apz_ram_1p_tiled.sv
rtl/apz_ram_1r1w_tiled.sv
