[tasks]
ring
route
reach

[options]
ring: mode prove
route: mode prove
reach: mode cover
ring: depth 7
route: depth 7
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
ring: read_slang -I . fakeram7_64x256.v hh_ram_sp.v hh_fifo.v hh_kvf_scale.v hh_kvf_ring_prove.sv --top hh_kvf_ring_prove
route: read_slang -DROUTE -I . fakeram7_64x256.v hh_ram_sp.v hh_fifo.v hh_kvf_scale.v hh_kvf_ring_prove.sv --top hh_kvf_ring_prove
reach: read_slang -DREACH -I . fakeram7_64x256.v hh_ram_sp.v hh_fifo.v hh_kvf_scale.v hh_kvf_ring_prove.sv --top hh_kvf_ring_prove
prep -top hh_kvf_ring_prove
flatten
cutpoint t:$mem_v2 n:*u_tile* %i
~route: cutpoint t:$mem_v2 n:*u_route* %i
async2sync

[files]
../../rtl/include/hh_defs.vh
../../dv/models/fakeram7_64x256.v
../../rtl/common/hh_ram_sp.v
../../rtl/common/hh_fifo.v
../../rtl/kvf/hh_kvf_scale.v
hh_kvf_ring_prove.sv
