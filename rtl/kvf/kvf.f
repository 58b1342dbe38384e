rtl/kvf/hh_kvf_mul.v
rtl/kvf/hh_kvf_plan.v
rtl/kvf/hh_kvf_port.v
rtl/kvf/hh_kvf_scale.v
rtl/kvf/hh_kvf_gate.v
rtl/kvf/hh_kvf_lane.v
rtl/kvf/hh_kvf_latency.v
rtl/kvf/hh_kvf_ahead.v
rtl/kvf/hh_kvf.v
