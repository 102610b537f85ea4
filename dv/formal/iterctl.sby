[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL -D APZ_N_OUTER=4 --blackboxed-module apz_decbuf apz_pkg.sv apz_ram_pkg.sv apz_crc32_step.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_decbuf.sv apz_iterctl.sv apz_siso_env.sv apz_iterctl_formal.sv --top apz_iterctl_formal
cutpoint -blackbox
prep -top apz_iterctl_formal
memory_map
opt_clean

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_ram_pkg.sv
../../rtl/apz_crc32_step.sv
../../rtl/apz_ram_1r1w_tiled.sv
../../rtl/apz_ram_1r1w.sv
../../rtl/apz_decbuf.sv
../../rtl/apz_iterctl.sv
apz_siso_env.sv
apz_iterctl_formal.sv
