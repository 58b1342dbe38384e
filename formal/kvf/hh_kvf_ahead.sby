[tasks]
full
reach

[options]
full: mode prove
reach: mode cover
full: depth 2
reach: depth 10

[engines]
smtbmc yices

[script]
full: read_slang -I . hh_kvf_latency.v hh_kvf_ahead.v hh_kvf_ahead_prove.sv --top hh_kvf_ahead_prove
reach: read_slang -DREACH -I . hh_kvf_latency.v hh_kvf_ahead.v hh_kvf_ahead_prove.sv --top hh_kvf_ahead_prove
prep -top hh_kvf_ahead_prove
flatten
cutpoint w:u_ahead.k_slow w:u_ahead.v_slow
async2sync

[files]
../../rtl/include/hh_defs.vh
../../rtl/kvf/hh_kvf_latency.v
../../rtl/kvf/hh_kvf_ahead.v
hh_kvf_ahead_prove.sv
