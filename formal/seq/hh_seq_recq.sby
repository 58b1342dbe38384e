[options]
mode prove

[engines]
abc pdr

[script]
read_slang hh_seq_recq.v hh_seq_recq_prove.sv --top hh_seq_recq_prove
prep -top hh_seq_recq_prove
memory -nomap
memory_map

[files]
../../rtl/seq/hh_seq_recq.v
hh_seq_recq_prove.sv
