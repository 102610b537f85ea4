rtl/apz_pkg.sv
rtl/apz_crc32_step.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
rtl/apz_decbuf.sv
rtl/apz_iterctl.sv
