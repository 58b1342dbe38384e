+incdir+rtl/include
-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/kvf/kvf.f
dv/models/fakeram7_64x256.v
dv/checkers/hh_skid_chk.sv
dv/checkers/hh_kvf_chk.sv
dv/checkers/hh_kvf_ahead_chk.sv
dv/checkers/hh_kvf_slot_chk.sv
dv/checkers/hh_kvf_scale_chk.sv
dv/checkers/hh_kvf_gate_prop_chk.sv
dv/unit/kvf/tb_kvf.sv
