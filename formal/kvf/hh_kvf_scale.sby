[options]
mode prove
depth 7

[engines]
smtbmc yices

[script]
read_slang -I . fakeram7_64x256.v hh_ram_sp.v hh_fifo.v hh_kvf_scale.v hh_kvf_scale_prove.sv --top hh_kvf_scale_prove
prep -top hh_kvf_scale_prove
flatten
cutpoint t:$mem_v2 n:*u_tile* %i
async2sync

[files]
../../rtl/include/hh_defs.vh
../../dv/models/fakeram7_64x256.v
../../rtl/common/hh_ram_sp.v
../../rtl/common/hh_fifo.v
../../rtl/kvf/hh_kvf_scale.v
hh_kvf_scale_prove.sv
