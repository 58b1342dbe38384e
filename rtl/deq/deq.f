rtl/deq/hh_deq_elem.v
rtl/deq/hh_deq_chunk.v
rtl/deq/hh_deq_popcount.v
rtl/deq/hh_deq_tree.v
rtl/deq/hh_deq_logit.v
rtl/deq/hh_deq_qload.v
rtl/deq/hh_deq.v
