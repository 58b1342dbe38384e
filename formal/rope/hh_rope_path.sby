[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hh_rope_path.v hh_rope_path_prove.sv --top hh_rope_path_prove
prep -top hh_rope_path_prove
async2sync
memory -nomap
memory_map

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_pipe.vh
../../rtl/rope/hh_rope_path.v
hh_rope_path_prove.sv
