+incdir+rtl/include
-f rtl/common/fp.f
-f rtl/wgt/wgt.f
dv/checkers/hh_wgt_chk.sv
dv/checkers/hh_wgt_row_chk.sv
dv/unit/wgt/tb_wgt.sv
