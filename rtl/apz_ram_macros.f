rtl/apz_ram_1p_tiled.sv
