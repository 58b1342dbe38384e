[options]
mode prove
depth 14

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_path.v
hierarchy -top hh_rope_path
proc
flatten
memory_map
opt_clean
cd hh_rope_path
expose w:path_long_q
cd ..
rename hh_rope_path hh_rope_path_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_path.v
hierarchy -top hh_rope_path
proc
flatten
memory_map
opt_clean
cd hh_rope_path
expose w:path_long_q
cd ..
rename hh_rope_path hh_rope_path_gate
design -stash gate
design -copy-from gold -as hh_rope_path_gold hh_rope_path_gold
design -copy-from gate -as hh_rope_path_gate hh_rope_path_gate
read_verilog -sv -formal -I {gold}/rtl/include {gold}/dv/mutants/miter/M64_miter.sv
prep -top M64_miter
async2sync
