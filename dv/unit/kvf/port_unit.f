+incdir+rtl/include
-f rtl/common/ram.f
rtl/common/hh_skid.v
rtl/kvf/hh_kvf_port.v
dv/models/fakeram7_64x256.v
dv/checkers/hh_skid_chk.sv
dv/unit/kvf/tb_kvf_port.sv
