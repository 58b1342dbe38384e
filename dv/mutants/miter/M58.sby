[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_add.v {gate}/rtl/rope/hh_rope_rom.v
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_step.v {gate}/rtl/rope/hh_rope_phase.v
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_lane.v {gate}/rtl/rope/hh_rope_wr.v
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/deq/hh_deq_popcount.v {gate}/rtl/rope/hh_rope_map.v
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_path.v {gate}/rtl/rope/hh_rope.v
hierarchy -top hh_rope
proc
opt_clean
cd hh_rope
select -assert-count 1 w:data_s1 %ci1 t:$adff %i r:ARST_VALUE=1'1 %i
select -assert-count 1 w:data_s2 %ci1 t:$adff %i r:ARST_VALUE=1'0 %i
select -assert-count 2 w:data_s1 %co1 c:* %i
select -assert-count 1 w:data_s2 %co1 c:* %i
cd ..
design -reset
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_add.v {gold}/rtl/rope/hh_rope_phase.v
hierarchy -top hh_rope_phase
proc
flatten
memory_map
opt_clean
cd hh_rope_phase
rename phase_freq_q[0] freq0
rename phase_freq_q[1] freq1
rename phase_freq_q[2] freq2
rename phase_freq_q[3] freq3
rename phase_acc_q[0] acc0
rename phase_acc_q[1] acc1
rename phase_acc_q[2] acc2
rename phase_acc_q[3] acc3
expose w:freq0 w:freq1 w:freq2 w:freq3 w:acc0 w:acc1 w:acc2 w:acc3
cd ..
design -stash phase
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_wr.v
hierarchy -top hh_rope_wr
proc
flatten
opt_clean
cd hh_rope_wr
expose w:valid_s1
cd ..
design -stash wr
design -copy-from phase -as hh_rope_phase hh_rope_phase
design -copy-from wr -as hh_rope_wr hh_rope_wr
read_verilog -sv -formal {gold}/dv/mutants/miter/M58_miter.sv
prep -top M58_miter
async2sync
