[tasks]
ids
count
store

[options]
mode prove
store: depth 2

[engines]
ids: abc pdr
count: abc pdr
store: smtbmc

[script]
ids: read_slang -DPROVE_IDS -I . fakeram7_64x256.v hh_ram_sp.v hh_skid.v hh_kvf_port.v hh_kvf_ids_prove.sv --top hh_kvf_ids_prove
count: read_slang -DPROVE_COUNT -I . fakeram7_64x256.v hh_ram_sp.v hh_skid.v hh_kvf_port.v hh_kvf_ids_prove.sv --top hh_kvf_ids_prove
store: read_slang -DPROVE_STORE -I . fakeram7_64x256.v hh_ram_sp.v hh_skid.v hh_kvf_port.v hh_kvf_ids_prove.sv --top hh_kvf_ids_prove
prep -top hh_kvf_ids_prove
flatten
ids: cutpoint t:$mem_v2
ids: cutpoint w:dut.rready w:dut.skip_step
count: cutpoint t:$mem_v2
count: cutpoint w:dut.rready w:dut.skip_step
store: cutpoint t:$mem_v2 n:*u_tile* %i
async2sync

[files]
../../rtl/include/hh_defs.vh
../../dv/models/fakeram7_64x256.v
../../rtl/common/hh_ram_sp.v
../../rtl/common/hh_skid.v
../../rtl/kvf/hh_kvf_port.v
hh_kvf_ids_prove.sv
