rtl/apz_pkg.sv
rtl/apz_maxstar.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
rtl/apz_outer_pkg.sv
rtl/apz_outer_acs.sv
rtl/apz_outer_recursion.sv
rtl/apz_outer_engine.sv
rtl/apz_outer_bound.sv
rtl/apz_outer_ctrl.sv
rtl/apz_outer_siso.sv
