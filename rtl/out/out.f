rtl/out/hh_out_fma.v
rtl/out/hh_out_lane.v
rtl/out/hh_out_row.v
rtl/out/hh_out.v
