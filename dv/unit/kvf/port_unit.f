+incdir+rtl/include
-f rtl/common/ram.f
rtl/kvf/hh_kvf_port.v
dv/models/fakeram7_64x256.v
dv/unit/kvf/tb_kvf_port.sv
