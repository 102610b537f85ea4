[tasks]
unstalled
fair

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
unstalled: read_slang -U SYNTHESIS -D FORMAL apz_pkg.sv apz_regs_pkg.sv apz_fifo.sv apz_dma_resp.sv apz_dma_wr.sv apz_dma.sv apz_jobmgr.sv apz_soft_bound_pkg.sv apz_dma_env.sv apz_drain_formal.sv --top apz_drain_formal
fair: read_slang -U SYNTHESIS -D FORMAL -D SLAVE_FAIR apz_pkg.sv apz_regs_pkg.sv apz_fifo.sv apz_dma_resp.sv apz_dma_wr.sv apz_dma.sv apz_jobmgr.sv apz_soft_bound_pkg.sv apz_dma_env.sv apz_drain_formal.sv --top apz_drain_formal
prep -top apz_drain_formal
chformal -remove apz_drain_formal/u_dma.u_wr.a_aw_4k apz_drain_formal/u_dma.u_wr.a_aw_shape

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_regs_pkg.sv
../../rtl/apz_fifo.sv
../../rtl/apz_dma_resp.sv
../../rtl/apz_dma_wr.sv
../../rtl/apz_dma.sv
../../rtl/apz_jobmgr.sv
../tb/top/apz_soft_bound_pkg.sv
apz_dma_env.sv
apz_drain_formal.sv
