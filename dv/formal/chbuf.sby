[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL -D APZ_N_OUTER=4 --blackboxed-module apz_decbuf --blackboxed-module apz_ram_1p --blackboxed-module apz_secded_dec apz_pkg.sv apz_ram_pkg.sv apz_crc32_step.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_decbuf.sv apz_ram_1p.sv apz_secded_enc.sv apz_secded_dec.sv apz_chstore.sv apz_iterctl.sv apz_siso_env.sv apz_chbuf_formal.sv --top apz_chbuf_formal
cutpoint -blackbox
prep -top apz_chbuf_formal
memory_map
opt_clean
chformal -remove apz_chbuf_formal/u_ctl.a_in_stop_ends apz_chbuf_formal/u_ctl.a_out_stop_ends apz_chbuf_formal/u_ctl.a_in_cancel_held apz_chbuf_formal/u_ctl.a_out_cancel_held

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_ram_pkg.sv
../../rtl/apz_crc32_step.sv
../../rtl/apz_ram_1r1w_tiled.sv
../../rtl/apz_ram_1r1w.sv
../../rtl/apz_decbuf.sv
../../rtl/apz_ram_1p.sv
../../rtl/apz_secded_enc.sv
../../rtl/apz_secded_dec.sv
../../rtl/apz_chstore.sv
../../rtl/apz_iterctl.sv
apz_siso_env.sv
apz_chbuf_formal.sv
