[tasks]
state
math
count

[options]
mode prove
state: depth 3
math: depth 1
count: depth 1

[engines]
state: smtbmc bitwuzla
math: smtbmc yices
count: smtbmc yices

[script]
state: read_slang -I . hh_deq_popcount.v hh_rope_rom.v hh_rope_add.v hh_rope_step.v hh_rope_phase.v hh_rope_lane.v hh_rope_wr.v hh_rope_map.v hh_rope_path.v hh_rope.v hh_rope_tree_prove.sv --top hh_rope_tree_prove
math: read_slang -DPROVE_MATH -I . hh_deq_popcount.v hh_rope_rom.v hh_rope_add.v hh_rope_step.v hh_rope_phase.v hh_rope_lane.v hh_rope_wr.v hh_rope_map.v hh_rope_path.v hh_rope.v hh_rope_tree_prove.sv --top hh_rope_tree_prove
count: read_slang -I . hh_deq_popcount.v hh_rope_count_prove.sv --top hh_rope_count_prove
state: prep -top hh_rope_tree_prove
math: prep -top hh_rope_tree_prove
count: prep -top hh_rope_count_prove
async2sync
memory -nomap -nordff
memory_map
opt_clean

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_arith.vh
../../rtl/include/hh_pipe.vh
../../rtl/deq/hh_deq_popcount.v
../../rtl/rope/hh_rope_rom.v
../../rtl/rope/hh_rope_add.v
../../rtl/rope/hh_rope_step.v
../../rtl/rope/hh_rope_phase.v
../../rtl/rope/hh_rope_lane.v
../../rtl/rope/hh_rope_wr.v
../../rtl/rope/hh_rope_map.v
../../rtl/rope/hh_rope_path.v
../../rtl/rope/hh_rope.v
hh_rope_count.vh
hh_rope_count_prove.sv
hh_rope_tree_prove.sv
