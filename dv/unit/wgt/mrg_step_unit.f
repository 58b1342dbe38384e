-f rtl/common/fp.f
rtl/mrg/hh_mrg_step.v
dv/unit/wgt/tb_mrg_step.sv
