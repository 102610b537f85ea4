[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL apz_pkg.sv apz_regs_pkg.sv apz_fifo.sv apz_dma_resp.sv apz_dma_wr.sv apz_dma.sv apz_dma_env.sv apz_dma_formal.sv --top apz_dma_formal
prep -top apz_dma_formal
chformal -remove apz_dma_formal/u_dma.u_wr.a_aw_4k apz_dma_formal/u_dma.u_wr.a_aw_shape apz_dma_formal/u_dma.a_drain_bound

[files]
../../rtl/apz_pkg.sv
../../rtl/apz_regs_pkg.sv
../../rtl/apz_fifo.sv
../../rtl/apz_dma_resp.sv
../../rtl/apz_dma_wr.sv
../../rtl/apz_dma.sv
apz_dma_env.sv
apz_dma_formal.sv
