rtl/apz_pkg.sv
rtl/apz_secded_enc.sv
rtl/apz_secded_dec.sv
rtl/apz_ram_pkg.sv
rtl/apz_ram_1p.sv
rtl/apz_ingest_corr.sv
rtl/apz_ingest.sv
rtl/apz_pstat.sv
rtl/apz_chstore.sv
