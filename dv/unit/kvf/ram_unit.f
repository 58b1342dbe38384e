-f rtl/common/ram.f
dv/models/fakeram7_64x256.v
dv/unit/kvf/tb_ram_sp.sv
