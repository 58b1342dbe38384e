[tasks]
reserve
shape

[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
reserve: read_slang -I . hh_fifo.v hh_kvf_mul.v hh_kvf_plan.v hh_kvf_plan_prove.sv --top hh_kvf_plan_prove
shape: read_slang -DSHAPE -I . hh_fifo.v hh_kvf_mul.v hh_kvf_plan.v hh_kvf_plan_prove.sv --top hh_kvf_plan_prove
prep -top hh_kvf_plan_prove
async2sync

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_stream.vh
../../rtl/include/hh_kvf_item.vh
../../rtl/common/hh_fifo.v
../../rtl/kvf/hh_kvf_mul.v
../../rtl/kvf/hh_kvf_plan.v
hh_kvf_plan_prove.sv
