[tasks]
depth4
depth3

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -U SYNTHESIS -G DEPTH=4 apz_fifo.sv apz_fifo_formal.sv --top apz_fifo_formal
depth3: read_slang -U SYNTHESIS -G DEPTH=3 apz_fifo.sv apz_fifo_formal.sv --top apz_fifo_formal
prep -top apz_fifo_formal

[files]
../../rtl/apz_fifo.sv
apz_fifo_formal.sv
