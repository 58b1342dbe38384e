+incdir+rtl/include
rtl/deq/hh_deq_popcount.v
-f rtl/rope/rope.f
dv/checkers/hh_rope_chk.sv
dv/unit/rope/tb_rope.sv
