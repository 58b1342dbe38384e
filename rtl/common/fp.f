rtl/common/hh_fp32_mul.v
rtl/common/hh_fp32_add.v
rtl/common/hh_fp32_to_x.v
rtl/common/hh_fix_to_fp32.v
rtl/common/hh_sig_rom.v
rtl/common/hh_exp2_rom.v
rtl/common/hh_wfunc.v
