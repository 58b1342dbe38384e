rtl/wgt/hh_wgt_row.v
rtl/wgt/hh_wgt.v
