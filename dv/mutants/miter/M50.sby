[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_wr.v
chparam -set PHASE_W 12 -set KPOS_W 6 hh_rope_wr
hierarchy -top hh_rope_wr
proc
flatten
opt_clean
cd hh_rope_wr
expose w:valid_s1 w:bank_s1 w:beat_s1 w:freq_s1 w:kfirst_s1 w:low_s2 w:high_s2
cd ..
rename hh_rope_wr hh_rope_wr_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_wr.v
chparam -set PHASE_W 12 -set KPOS_W 6 hh_rope_wr
hierarchy -top hh_rope_wr
proc
flatten
opt_clean
cd hh_rope_wr
expose w:valid_s1 w:bank_s1 w:beat_s1 w:freq_s1 w:kfirst_s1 w:low_s2 w:high_s2
cd ..
rename hh_rope_wr hh_rope_wr_gate
design -stash gate
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_add.v {gold}/rtl/rope/hh_rope_phase.v
chparam -set PHASE_W 12 hh_rope_phase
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
design -copy-from gold -as hh_rope_wr_gold hh_rope_wr_gold
design -copy-from gate -as hh_rope_wr_gate hh_rope_wr_gate
design -copy-from phase -as hh_rope_phase hh_rope_phase
read_verilog -sv -formal {gold}/dv/mutants/miter/M50_miter.sv
prep -top M50_miter
async2sync
