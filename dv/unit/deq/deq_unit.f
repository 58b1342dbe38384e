+incdir+rtl/include
rtl/deq/hh_deq_elem.v
rtl/deq/hh_deq_chunk.v
dv/unit/deq/tb_deq.sv
