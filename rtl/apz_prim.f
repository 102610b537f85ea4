rtl/apz_pkg.sv
rtl/apz_maxstar.sv
rtl/apz_secded_enc.sv
rtl/apz_secded_dec.sv
rtl/apz_crc32_step.sv
rtl/apz_fifo.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1p.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
