+incdir+rtl/include
-f rtl/common/fp.f
-f rtl/logit/logit.f
dv/checkers/hh_logit_chk.sv
dv/unit/logit/tb_logit.sv
