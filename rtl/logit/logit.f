rtl/logit/hh_logit_tanh_rom.v
rtl/logit/hh_logit_tanh.v
rtl/logit/hh_logit_bias.v
rtl/logit/hh_logit_row.v
rtl/logit/hh_logit_path.v
rtl/logit/hh_logit.v
