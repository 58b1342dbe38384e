[tasks]
route
ar
w
progress

[options]
mode prove
route: depth 8
ar: depth 16
w: depth 16
progress: depth 16

[engines]
abc pdr

[script]
route: read_slang -DPROVE_ROUTE -I . hh_fifo.v hh_skid.v hh_mport.v hh_mport_prove.sv --top hh_mport_prove
ar: read_slang -DPROVE_AR -I . hh_fifo.v hh_skid.v hh_mport.v hh_mport_prove.sv --top hh_mport_prove
w: read_slang -DPROVE_W -I . hh_fifo.v hh_skid.v hh_mport.v hh_mport_prove.sv --top hh_mport_prove
progress: read_slang -DPROVE_PROGRESS -I . hh_fifo.v hh_skid.v hh_mport.v hh_mport_prove.sv --top hh_mport_prove
prep -top hh_mport_prove
async2sync
memory -nomap
memory_map

[files]
../../rtl/include/hh_defs.vh
../../rtl/common/hh_fifo.v
../../rtl/common/hh_skid.v
../../rtl/common/hh_mport.v
hh_mport_prove.sv
