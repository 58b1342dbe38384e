[tasks]
key
start

[options]
mode prove

[engines]
abc pdr

[script]
key: read_slang -DPROVE_KEY -I . hh_kvf_gate.v hh_kvf_gate_prove.sv --top hh_kvf_gate_prove
start: read_slang -DPROVE_START -I . hh_kvf_gate.v hh_kvf_gate_prove.sv --top hh_kvf_gate_prove
prep -top hh_kvf_gate_prove
async2sync

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_stream.vh
../../rtl/include/hh_kvf_item.vh
../../rtl/include/hh_kvf_cmd.vh
../../rtl/include/hh_pipe.vh
../../rtl/kvf/hh_kvf_gate.v
hh_kvf_gate_prove.sv
