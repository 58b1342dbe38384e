[tasks]
bank
reach

[options]
bank: mode prove
reach: mode cover
reach: depth 24

[engines]
bank: abc pdr
reach: smtbmc

[script]
bank: read_slang -I . hh_fifo.v hh_fp32_mul.v hh_deq_elem.v hh_deq_chunk.v hh_deq_popcount.v hh_deq_tree.v hh_deq_logit.v hh_deq_qload.v hh_deq.v hh_deq_logit_prove.sv --top hh_deq_logit_prove
reach: read_slang -DREACH -I . hh_fifo.v hh_fp32_mul.v hh_deq_elem.v hh_deq_chunk.v hh_deq_popcount.v hh_deq_tree.v hh_deq_logit.v hh_deq_qload.v hh_deq.v hh_deq_logit_prove.sv --top hh_deq_logit_prove
prep -top hh_deq_logit_prove
async2sync
memory -nomap
memory_map

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_desc.vh
../../rtl/include/hh_stream.vh
../../rtl/include/hh_arith.vh
../../rtl/include/hh_pipe.vh
../../rtl/common/hh_fifo.v
../../rtl/common/hh_fp32_mul.v
../../rtl/deq/hh_deq_elem.v
../../rtl/deq/hh_deq_chunk.v
../../rtl/deq/hh_deq_popcount.v
../../rtl/deq/hh_deq_tree.v
../../rtl/deq/hh_deq_logit.v
../../rtl/deq/hh_deq_qload.v
../../rtl/deq/hh_deq.v
hh_deq_logit_prove.sv
