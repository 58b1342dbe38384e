rtl/seq/hh_seq_recq.v
rtl/seq/hh_seq.v
