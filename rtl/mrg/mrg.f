rtl/mrg/hh_mrg_bf16.v
rtl/mrg/hh_mrg_step.v
rtl/mrg/hh_mrg_join.v
rtl/mrg/hh_mrg_wr.v
rtl/mrg/hh_mrg.v
