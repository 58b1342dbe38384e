[tasks]
state
math

[options]
mode prove
state: depth 5
math: depth 2

[engines]
smtbmc bitwuzla

[script]
state: read_slang -I . hh_rope_add.v hh_rope_wr.v hh_rope_phase.v hh_rope_phase_prove.sv --top hh_rope_phase_prove
math: read_slang -DPROVE_MATH -I . hh_rope_add.v hh_rope_wr.v hh_rope_phase.v hh_rope_phase_prove.sv --top hh_rope_phase_prove
prep -top hh_rope_phase_prove
async2sync
memory -nomap
memory_map

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_arith.vh
../../rtl/rope/hh_rope_add.v
../../rtl/rope/hh_rope_wr.v
../../rtl/rope/hh_rope_phase.v
hh_rope_phase_prove.sv
