[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/deq/hh_deq_popcount.v {gold}/rtl/rope/hh_rope_map.v
hierarchy -top hh_rope_map
proc
flatten
memory_map
opt_clean
cd hh_rope_map
expose w:map_valid_s1 w:map_bank_s1 w:map_beat_s1 w:map_data_s1 w:map_below_s1
cd ..
rename hh_rope_map hh_rope_map_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/deq/hh_deq_popcount.v {gate}/rtl/rope/hh_rope_map.v
hierarchy -top hh_rope_map
proc
flatten
memory_map
opt_clean
cd hh_rope_map
expose w:map_valid_s1 w:map_bank_s1 w:map_beat_s1 w:map_data_s1 w:map_below_s1
cd ..
rename hh_rope_map hh_rope_map_gate
design -stash gate
design -copy-from gold -as hh_rope_map_gold hh_rope_map_gold
design -copy-from gate -as hh_rope_map_gate hh_rope_map_gate
read_verilog -sv -formal -I {gold}/rtl/include {gold}/dv/mutants/miter/M48_miter.sv
prep -top M48_miter
async2sync
