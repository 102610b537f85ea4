rtl/apz_pkg.sv
rtl/apz_crc32_step.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1r1w.sv
rtl/apz_ram_1r1w_tiled.sv
rtl/apz_encoder_input.sv
rtl/apz_encoder_coder.sv
rtl/apz_encoder_buffer.sv
rtl/apz_encoder_mapper.sv
rtl/apz_encoder.sv
