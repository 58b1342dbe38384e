rtl/bt/hh_bt_plan.v
rtl/bt/hh_bt_unpack.v
rtl/bt/hh_bt.v
