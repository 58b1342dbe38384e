[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hh_fp32_mul.v hh_fp32_add.v hh_logit_tanh_rom.v hh_logit_tanh.v hh_logit_path.v hh_logit_bias.v hh_logit_row.v hh_logit.v hh_logit_prove.sv --top hh_logit_prove
prep -top hh_logit_prove
async2sync
memory -nomap
memory_map

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_arith.vh
../../rtl/include/hh_pipe.vh
../../rtl/common/hh_fp32_mul.v
../../rtl/common/hh_fp32_add.v
../../rtl/logit/hh_logit_tanh_rom.v
../../rtl/logit/hh_logit_tanh.v
../../rtl/logit/hh_logit_path.v
../../rtl/logit/hh_logit_bias.v
../../rtl/logit/hh_logit_row.v
../../rtl/logit/hh_logit.v
hh_logit_prove.sv
