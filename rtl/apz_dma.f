rtl/apz_pkg.sv
rtl/apz_fifo.sv
rtl/apz_dma_resp.sv
rtl/apz_dma_wr.sv
rtl/apz_dma.sv
