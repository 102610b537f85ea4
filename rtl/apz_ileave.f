rtl/apz_pkg.sv
rtl/apz_secded_enc.sv
rtl/apz_secded_dec.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
rtl/apz_ileave_lanes.sv
rtl/apz_ileave_qpp.sv
rtl/apz_ileave_xbar.sv
rtl/apz_ileave_wbuf.sv
rtl/apz_ileave.sv
