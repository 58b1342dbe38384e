[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hh_rope_add.v hh_rope_phase.v hh_rope_booth_prove.sv --top hh_rope_booth_prove
prep -top hh_rope_booth_prove
memory -nomap
memory_map

[files]
../../rtl/include/hh_arith.vh
../../rtl/rope/hh_rope_add.v
../../rtl/rope/hh_rope_phase.v
hh_rope_booth_prove.sv
