[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I ../../rtl/include hh_fifo.v hh_fifo_prove.sv --top hh_fifo_prove
prep -top hh_fifo_prove
async2sync

[files]
../../rtl/common/hh_fifo.v
hh_fifo_prove.sv
