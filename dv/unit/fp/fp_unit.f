rtl/common/hh_fp32_mul.v
rtl/common/hh_fp32_add.v
dv/unit/fp/tb_fp32.sv
dv/unit/fp/fp_ref.c
