-f rtl/common/fp.f
dv/unit/wgt/tb_wfunc.sv
