[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL -D RECORD_RESPONSE -D APZ_N_OUTER=4 --blackboxed-module apz_decbuf apz_pkg.sv apz_regs_pkg.sv apz_ram_pkg.sv apz_crc32_step.sv apz_ram_1r1w_tiled.sv apz_ram_1r1w.sv apz_decbuf.sv apz_iterctl.sv apz_fifo.sv apz_dma_resp.sv apz_dma_wr.sv apz_dma.sv apz_jobmgr.sv apz_siso_env.sv apz_dma_env.sv apz_live_bound_pkg.sv apz_records_formal.sv --top apz_records_formal
cutpoint -blackbox
prep -top apz_records_formal
memory_map
opt_clean
chformal -remove apz_records_formal/u_dma.u_wr.a_aw_4k apz_records_formal/u_dma.u_wr.a_aw_shape apz_records_formal/u_dma.a_drain_bound
chformal -remove apz_records_formal/u_ctl.a_in_stop_ends apz_records_formal/u_ctl.a_out_stop_ends apz_records_formal/u_ctl.a_in_cancel_held apz_records_formal/u_ctl.a_out_cancel_held apz_records_formal/u_ctl.a_read_owned
chformal -assert2assume apz_records_formal/* apz_records_formal/l_* apz_records_formal/f_sizes %u %d

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_regs_pkg.sv
../../rtl/apz_ram_pkg.sv
../../rtl/apz_crc32_step.sv
../../rtl/apz_ram_1r1w_tiled.sv
../../rtl/apz_ram_1r1w.sv
../../rtl/apz_decbuf.sv
../../rtl/apz_iterctl.sv
../../rtl/apz_fifo.sv
../../rtl/apz_dma_resp.sv
../../rtl/apz_dma_wr.sv
../../rtl/apz_dma.sv
../../rtl/apz_jobmgr.sv
apz_siso_env.sv
apz_dma_env.sv
../tb/top/apz_live_bound_pkg.sv
apz_records_formal.sv
